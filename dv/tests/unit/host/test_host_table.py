"""IPv6 host table lookup unit against the host table reference"""

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

import apl_model  # noqa: E402
import apl_sim  # noqa: E402
import host_model as model  # noqa: E402

CLOCK_NS = 2.778
# A key in cycle 2 gives its result at the result read, in cycle 30 plus three more where the
# build has the long-prefix extension
KEY_CYCLE = 2
RESULT_READ_CYCLE = 33 if apl_model.BUILDS[os.environ.get("APL_BUILD", "small")].ext_depth else 30
RESULT_DELAY = RESULT_READ_CYCLE - KEY_CYCLE
MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
SOURCE_LOOKUP, SOURCE_MAINT, SOURCE_SCRUB = 0, 1, 2
TABLE_NONE = 63
BUCKET_BITS = model.SLOTS * model.ENTRY_BITS
TAG_BITS = 8
ADDRESS_FIELD_BITS = 20
LOAD = 0.83


class HostBench:
    """Drives keys, tokens, maintenance and injection, and checks every result against the reference"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.build = os.environ.get("APL_BUILD", "small")
        self.rng = random.Random(seed)
        self.cycle = 0
        self.tables = model.HostTables(self.build)
        self.buckets = self.tables.buckets
        self.expected = deque()
        self.requests = [deque() for _ in range(model.WAYS + 1)]
        self.in_flight = [deque() for _ in range(model.WAYS + 1)]
        self.responses = []
        self.staged = {}
        self.commits = Counter()
        self.errors = []
        self.uncorrectable = set()
        self.injection = None
        self.inject_answers = []
        self.last_inject_done = -10
        self.token = None
        self.stats = Counter()

    # Setup

    def drive_idle(self):
        dut = self.dut
        for name in (
            "key_valid", "key_family", "key_vrf", "key_dst_addr", "token_valid", "token_table",
            "way_req_valid", "way_req_op", "way_req_addr", "way_req_data", "way_req_tag",
            "stash_req_valid", "stash_req_op", "stash_req_addr", "stash_req_data", "stash_req_tag",
            "inject_valid", "inject_flip_count", "inject_lane", "inject_table", "inject_addr",
        ):
            getattr(dut, name).value = 0
        dut.scrub_interval.value = 0

    async def start(self):
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=3):
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1
        self.tables = model.HostTables(self.build)
        self.expected.clear()
        for queue in self.requests + self.in_flight:
            queue.clear()
        self.staged = {}
        self.uncorrectable = set()
        self.injection = None
        self.token = None

    async def wait_init(self):
        start = self.cycle
        while True:
            await self.step()
            if int(self.dut.init_done.value):
                break
            assert not int(self.dut.way_req_ready.value), "way port ready before init is done"
        self.log.info("cycle %d: init done after %d cycles", self.cycle, self.cycle - start)
        assert self.cycle - start >= self.buckets, "init finished before every bucket was written"

    # Requests

    def maint(self, port, op, address, data=0):
        """Queue a maintenance request on a way (0, 1) or the stash (2); returns its record"""
        record = {"port": port, "op": op, "address": address, "data": data, "answer": None}
        self.requests[port].append(record)
        return record

    def lookup_expect(self, family, vrf, address):
        route = self.tables.lookup(family, vrf, address)
        buckets = self.tables.read_buckets(family, vrf, address)
        ecc = any(bucket in self.uncorrectable for bucket in buckets)
        return route, ecc, buckets

    # One cycle

    async def step(self, key=None, token=None):
        """Drive one cycle: key is (family, vrf, address), token a table id"""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut

        # Check the result due in this cycle
        hit = int(dut.host_hit.value)
        route = int(dut.host_route.value)
        ecc = int(dut.host_ecc_error.value)
        if self.expected and self.expected[0][0] == self.cycle:
            _, described, want_route, want_ecc = self.expected.popleft()
            assert ecc == int(want_ecc), f"cycle {self.cycle}: {described}: ecc_error {ecc}, expected {want_ecc}"
            if not want_ecc:
                want_hit = want_route is not None
                assert hit == int(want_hit), f"cycle {self.cycle}: {described}: hit {hit}, expected {want_hit}"
                if want_hit:
                    assert route == want_route, f"cycle {self.cycle}: {described}: route {route:#x}, expected {want_route:#x}"
            self.stats["hits" if hit else "misses"] += 1
            self.stats["ecc traps"] += ecc
        else:
            assert not (hit or ecc), f"cycle {self.cycle}: host result with no lookup"

        # Collect maintenance responses in order
        for port in range(model.WAYS + 1):
            if port < model.WAYS:
                valid = int(dut.way_rsp_valid.value) >> port & 1
            else:
                valid = int(dut.stash_rsp_valid.value)
            if not valid:
                continue
            assert self.in_flight[port], f"cycle {self.cycle}: port {port} answered nothing asked"
            record = self.in_flight[port].popleft()
            if port < model.WAYS:
                op = (int(dut.way_rsp_op.value) >> (2 * port)) & 3
                data = (int(dut.way_rsp_data.value) >> (BUCKET_BITS * port)) & ((1 << BUCKET_BITS) - 1)
                status = (int(dut.way_rsp_ecc.value) >> (2 * port)) & 3
            else:
                op = int(dut.stash_rsp_op.value)
                data = int(dut.stash_rsp_data.value)
                status = int(dut.stash_rsp_ecc.value)
            assert op == record["op"], f"cycle {self.cycle}: port {port} answered op {op} for {record['op']}"
            record["answer"] = (data, status, self.cycle)

        # Note commits and error events
        done = int(dut.way_commit_done.value) | (int(dut.stash_commit_done.value) << model.WAYS)
        for port in range(model.WAYS + 1):
            if done >> port & 1:
                self.commits[port] += 1
        valid = int(dut.error_valid.value)
        for way in range(model.WAYS):
            if valid >> way & 1:
                event = (
                    way,
                    (int(dut.error_double.value) >> way) & 1,
                    (int(dut.error_source.value) >> (2 * way)) & 3,
                    (int(dut.error_addr.value) >> (ADDRESS_FIELD_BITS * way)) & ((1 << ADDRESS_FIELD_BITS) - 1),
                )
                self.errors.append(event)

        # Drive the key or the token
        if key is not None and token is not None:
            raise AssertionError("a key and a token in one cycle")
        dut.key_valid.value = int(key is not None)
        dut.token_valid.value = int(token is not None)
        dut.token_table.value = token if token is not None else 0
        if key is not None:
            family, vrf, address = key
            dut.key_family.value = family
            dut.key_vrf.value = vrf
            dut.key_dst_addr.value = address
            route, ecc, _ = self.lookup_expect(family, vrf, address)
            described = f"family {family} vrf {vrf} {address:#034x}"
            self.expected.append((self.cycle + RESULT_DELAY, described, route, ecc))
        if token is not None:
            self.apply_token(token)

        # Offer the head request of each port while its ready is high
        ready = int(dut.way_req_ready.value) | (int(dut.stash_req_ready.value) << model.WAYS)
        way_valid = way_op = way_addr = way_data = 0
        for port in range(model.WAYS + 1):
            queue = self.requests[port]
            grant = bool(queue) and bool(ready >> port & 1)
            if port == model.WAYS:
                dut.stash_req_valid.value = int(grant)
            elif grant:
                way_valid |= 1 << port
            if not grant:
                continue
            record = queue.popleft()
            self.in_flight[port].append(record)
            if port < model.WAYS:
                way_op |= record["op"] << (2 * port)
                way_addr |= record["address"] << (self.index_bits() * port)
                way_data |= record["data"] << (BUCKET_BITS * port)
            else:
                dut.stash_req_op.value = record["op"]
                dut.stash_req_addr.value = record["address"]
                dut.stash_req_data.value = record["data"]
            self.granted(record)
        dut.way_req_valid.value = way_valid
        if way_valid:
            dut.way_req_op.value = way_op
            dut.way_req_addr.value = way_addr
            dut.way_req_data.value = way_data

        # Hold an injection through its done cycle, with valid low in the cycle after
        if int(dut.inject_done.value):
            assert self.injection is not None, f"cycle {self.cycle}: injection done with no request"
            self.inject_answers.append((int(dut.inject_skipped.value), self.cycle))
            self.injection = None
            self.last_inject_done = self.cycle
            return
        injection = self.injection if self.cycle > self.last_inject_done + 1 else None
        dut.inject_valid.value = int(injection is not None)
        if injection is not None:
            dut.inject_flip_count.value = injection["count"]
            dut.inject_lane.value = injection["lane"]
            dut.inject_table.value = injection["table"]
            dut.inject_addr.value = injection["address"]

    def index_bits(self):
        return max(1, (self.buckets - 1).bit_length())

    def granted(self, record):
        """Model the effect of a granted write or stage"""
        port, op, address, data = record["port"], record["op"], record["address"], record["data"]
        if op == MAINT_WRITE:
            if port < model.WAYS:
                self.tables.ways[port][address] = model.split_bucket(data)
                self.uncorrectable.discard((port, address))
            else:
                self.tables.stash[address] = data
        elif op == MAINT_STAGE:
            assert port not in self.staged, f"port {port}: second word staged"
            self.staged[port] = (address, data)

    def apply_token(self, table):
        """Lookups that enter after the token see its commit"""
        port = {model.TABLE_WAY0: 0, model.TABLE_WAY1: 1, model.TABLE_STASH: 2}.get(table)
        if port is None or port not in self.staged:
            return
        address, data = self.staged.pop(port)
        if port < model.WAYS:
            self.tables.ways[port][address] = model.split_bucket(data)
            self.uncorrectable.discard((port, address))
        else:
            self.tables.stash[address] = data

    # Sequences

    async def run(self, cycles, keys=None, load=LOAD):
        """Run lookups on about load of the cycles, keys drawn from keys()"""
        for _ in range(cycles):
            key = keys() if keys is not None and self.rng.random() < load else None
            await self.step(key=key)

    async def settle(self, keys=None, load=LOAD, limit=5000):
        """Run until every request has been answered and every result checked"""
        for _ in range(limit):
            if not any(self.requests) and not any(self.in_flight) and self.injection is None:
                break
            key = keys() if keys is not None and self.rng.random() < load else None
            await self.step(key=key)
        else:
            raise AssertionError(f"cycle {self.cycle}: requests still open after {limit} cycles")
        for _ in range(RESULT_DELAY + 2):
            await self.step()

    async def commit(self, port, address, data, keys=None):
        """Stage a word, send its token between lookups and wait for the commit write"""
        table = (model.TABLE_WAY0, model.TABLE_WAY1, model.TABLE_STASH)[port]
        record = self.maint(port, MAINT_STAGE, address, data)
        while record["answer"] is None:
            key = keys() if keys is not None and self.rng.random() < LOAD else None
            await self.step(key=key)
        before = self.commits[port]
        await self.step(token=table)
        while self.commits[port] == before:
            key = keys() if keys is not None and self.rng.random() < LOAD else None
            await self.step(key=key)

    def inject(self, table, address, lane, count):
        self.injection = {"table": table, "address": address, "lane": lane, "count": count}

    async def finish_injection(self, keys=None):
        while self.injection is not None:
            key = keys() if keys is not None and self.rng.random() < 0.5 else None
            await self.step(key=key)
        skipped, _ = self.inject_answers[-1]
        return skipped

    # Content

    def random_route(self):
        return self.rng.getrandbits(model.ROUTE_BITS)

    def random_address(self):
        return self.rng.getrandbits(model.ADDRESS_BITS)

    def place(self, vrf, address, route, way=None):
        """Find a free slot in a home bucket or the stash; returns (port, index, slot)"""
        ways = [way] if way is not None else list(range(model.WAYS))
        for candidate in ways:
            bucket = model.home(candidate, vrf, address, self.buckets)
            for slot, entry in enumerate(self.tables.ways[candidate][bucket]):
                if not entry >> (model.ENTRY_BITS - 1):
                    return candidate, bucket, slot
        for index, entry in enumerate(self.tables.stash):
            if not entry >> (model.ENTRY_BITS - 1):
                return model.WAYS, index, 0
        return None

    def bucket_with(self, port, bucket, slot, entry):
        entries = list(self.tables.ways[port][bucket])
        entries[slot] = entry
        return model.bucket_word(entries)

    async def load(self, count, stash_share=0.1):
        """Write entries with plain writes while no lookup runs; returns the loaded keys"""
        loaded = []
        for _ in range(count):
            vrf = self.rng.randrange(self.tables.vrf_count)
            address = self.random_address()
            route = self.random_route()
            if self.rng.random() < stash_share:
                free = [index for index, entry in enumerate(self.tables.stash) if not entry >> (model.ENTRY_BITS - 1)]
                place = (model.WAYS, free[0], 0) if free else None
            else:
                place = self.place(vrf, address, route, way=self.rng.randrange(model.WAYS))
            if place is None:
                continue
            port, index, slot = place
            entry = model.entry_word(vrf, address, route)
            if port < model.WAYS:
                record = self.maint(port, MAINT_WRITE, index, self.bucket_with(port, index, slot, entry))
            else:
                record = self.maint(port, MAINT_WRITE, index, entry)
            while record["answer"] is None:
                await self.step()
            loaded.append((vrf, address, route, port))
        await self.settle()
        return loaded

    def key_source(self, loaded, miss_share=0.25):
        """Keys for the loaded entries, near misses, IPv4 lookups and bad VRFs"""
        rng = self.rng
        vrf_count = self.tables.vrf_count

        def keys():
            roll = rng.random()
            if loaded and roll > miss_share:
                vrf, address, _, _ = rng.choice(loaded)
                return (1, vrf, address)
            if loaded and roll > miss_share / 2:
                vrf, address, _, _ = rng.choice(loaded)
                choice = rng.randrange(3)
                if choice == 0:
                    return (0, vrf, address)
                if choice == 1:
                    return (1, (vrf + 1) % (1 << model.VRF_BITS), address)
                return (1, vrf, address ^ (1 << rng.randrange(model.ADDRESS_BITS)))
            if roll > miss_share / 4:
                return (1, rng.randrange(vrf_count, 1 << model.VRF_BITS), self.random_address())
            return (1, rng.randrange(vrf_count), self.random_address())

        return keys


# Tests


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_hashes_and_ways(dut):
    """Entries in both ways and the stash hit at their hashed buckets, everything else misses"""
    assert model.crc(0, 144, model.CRC32) == 0x4D0C2719
    assert model.crc(0, 144, model.CRC32C) == 0xDB4C5B6C
    bench = HostBench(dut, 11)
    await bench.start()
    await bench.wait_init()
    loaded = await bench.load(6 * bench.buckets // 4)
    ports = Counter(port for *_, port in loaded)
    bench.log.info("cycle %d: loaded %d entries, %s by port", bench.cycle, len(loaded), dict(ports))
    assert len(ports) == model.WAYS + 1, "the load did not reach both ways and the stash"
    await bench.run(3000, bench.key_source(loaded))
    await bench.settle()
    bench.log.info("hashes and ways: %s", dict(bench.stats))
    assert bench.stats["hits"] > 1000 and bench.stats["misses"] > 300


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_commit_visibility(dut):
    """A staged entry becomes visible to exactly the lookups behind its token, in each way and the stash"""
    bench = HostBench(dut, 12)
    await bench.start()
    await bench.wait_init()
    loaded = await bench.load(bench.buckets)
    for round_number in range(30):
        vrf = bench.rng.randrange(bench.tables.vrf_count)
        address = bench.random_address()
        route = bench.random_route()
        port = bench.rng.randrange(model.WAYS + 1)
        entry = model.entry_word(vrf, address, route)
        if port < model.WAYS:
            bucket = model.home(port, vrf, address, bench.buckets)
            slot = bench.rng.randrange(model.SLOTS)
            data, index = bench.bucket_with(port, bucket, slot, entry), bucket
        else:
            index = bench.rng.randrange(model.STASH_ENTRIES)
            data = entry

        # Look the new key up on every cycle around its token
        target = [(vrf, address, route, port)]
        keys_new = bench.key_source(target, miss_share=0.0)
        keys_old = bench.key_source(loaded)

        def keys():
            return keys_new() if bench.rng.random() < 0.5 else keys_old()

        await bench.commit(port, index, data, keys)
        loaded = [item for item in loaded if bench.tables.lookup(1, item[0], item[1]) == item[2]]
        loaded += target
        await bench.run(40, keys, load=1.0)
    await bench.settle()
    bench.log.info("commit visibility: commits %s, %s", dict(bench.commits), dict(bench.stats))
    assert sum(bench.commits.values()) == 30


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_double_error_trap(dut):
    """A double-bit error in a way word traps the lookups that read it and is logged with its bucket"""
    bench = HostBench(dut, 13)
    await bench.start()
    await bench.wait_init()
    loaded = await bench.load(bench.buckets)
    keys = bench.key_source(loaded, miss_share=0.1)
    for way in range(model.WAYS):
        vrf, address, _, _ = next(item for item in loaded if item[3] == way)
        bucket = model.home(way, vrf, address, bench.buckets)
        table = (model.TABLE_WAY0, model.TABLE_WAY1)[way]
        await bench.settle()
        bench.errors.clear()
        traps_before = bench.stats["ecc traps"]
        bench.inject(table, bucket, bench.rng.randrange(5), 2)
        skipped = await bench.finish_injection()
        assert not skipped, f"injection into way {way} bucket {bucket} skipped"
        bench.uncorrectable.add((way, bucket))

        # Every lookup that reads the bucket traps, the others go on
        hot = bench.key_source([(vrf, address, 0, way)], miss_share=0.0)
        await bench.run(400, lambda: hot() if bench.rng.random() < 0.3 else keys())
        await bench.settle()
        logged = [event for event in bench.errors if event[2] == SOURCE_LOOKUP]
        assert logged and all(event[:2] == (way, 1) and event[3] == bucket for event in logged), (
            f"lookup error events {logged}, expected way {way} bucket {bucket}"
        )

        # Read it back as an audit, then repair it with a plain write
        record = bench.maint(way, MAINT_READ, bucket)
        await bench.settle()
        assert record["answer"][1] == ECC_UNCORRECTABLE, f"audit read status {record['answer'][1]}"
        bench.maint(way, MAINT_WRITE, bucket, model.bucket_word(bench.tables.ways[way][bucket]))
        await bench.settle()
        await bench.run(400, keys)
        bench.log.info("cycle %d: way %d bucket %d trapped %d lookups, logged %d events, repaired",
                       bench.cycle, way, bucket, bench.stats["ecc traps"] - traps_before, len(logged))
    await bench.settle()
    assert bench.stats["ecc traps"] > 20


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_scrub_and_audit(dut):
    """The scrubber corrects a single-bit error in free cycles, audit reads return every word"""
    bench = HostBench(dut, 14)
    await bench.start()
    await bench.wait_init()
    loaded = await bench.load(bench.buckets)
    keys = bench.key_source(loaded)

    # Read back every stored word and stash entry
    records = []
    for way in range(model.WAYS):
        for bucket in range(bench.buckets):
            records.append((bench.maint(way, MAINT_READ, bucket), model.bucket_word(bench.tables.ways[way][bucket])))
    for index in range(model.STASH_ENTRIES):
        records.append((bench.maint(model.WAYS, MAINT_READ, index), bench.tables.stash[index]))
    await bench.settle(keys)
    for record, stored in records:
        data, status, _ = record["answer"]
        assert (data, status) == (stored, ECC_CLEAN), (
            f"audit read port {record['port']} address {record['address']}: {data:#x} status {status}"
        )

    # Flip one bit and let the scrubber find it under traffic
    way = 1
    bucket = model.home(way, loaded[0][0], loaded[0][1], bench.buckets)
    bench.inject(model.TABLE_WAY1, bucket, 3, 1)
    assert not await bench.finish_injection(keys)
    bench.errors.clear()
    dut.scrub_interval.value = 4
    limit = bench.cycle + 40 * bench.buckets + 4000
    while not any(event[2] == SOURCE_SCRUB for event in bench.errors):
        assert bench.cycle < limit, "the scrubber did not reach the corrupted bucket"
        await bench.step(key=keys() if bench.rng.random() < LOAD else None)
    scrubbed = [event for event in bench.errors if event[2] == SOURCE_SCRUB]
    assert scrubbed[0] == (way, 0, SOURCE_SCRUB, bucket), f"scrub event {scrubbed[0]}"
    await bench.run(200, keys)
    dut.scrub_interval.value = 0
    await bench.run(50)
    record = bench.maint(way, MAINT_READ, bucket)
    await bench.settle(keys)
    assert record["answer"][1] == ECC_CLEAN, "the scrubber did not write the corrected word back"
    bench.log.info("cycle %d: scrubbed way %d bucket %d, audit reads clean, %s", bench.cycle, way, bucket,
                   dict(bench.stats))

    # The stash has no bank, so an injection there is not taken
    bench.inject(model.TABLE_STASH, 0, 0, 1)
    await bench.run(4)
    assert not int(dut.inject_owned.value), "the host table claimed a stash injection"
    bench.injection = None
    dut.inject_valid.value = 0
    await bench.settle()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_reset_under_traffic(dut):
    """Reset in mid-traffic clears the tables, and a request in the first cycle after init is served"""
    bench = HostBench(dut, 15)
    await bench.start()
    await bench.wait_init()
    loaded = await bench.load(bench.buckets)
    keys = bench.key_source(loaded)
    bench.maint(0, MAINT_STAGE, 1, model.bucket_word([model.entry_word(0, 5, 9)] * model.SLOTS))
    await bench.run(30, keys)
    await bench.reset(cycles=2)
    assert not int(dut.stash_req_ready.value) and not int(dut.way_req_ready.value)
    await bench.wait_init()
    assert not int(dut.way_staged.value) and not int(dut.stash_staged.value), "a staged word survived reset"
    hits_before = bench.stats["hits"]
    record = bench.maint(model.WAYS, MAINT_READ, 0)
    first = bench.maint(0, MAINT_READ, 0)
    await bench.run(200, bench.key_source(loaded))
    await bench.settle()
    assert record["answer"][0] == 0 and first["answer"][:2] == (0, ECC_CLEAN), "tables not empty after reset"
    assert bench.stats["hits"] == hits_before, "a lookup hit after reset"
    bench.log.info("cycle %d: reset cleared the tables, %s", bench.cycle, dict(bench.stats))


def test_host_table(monkeypatch):
    monkeypatch.setenv("APL_BUILD", "small")
    apl_sim.run(
        "apl_host_table_tb",
        "test_host_table",
        sources=["dv/tests/unit/host/apl_host_table_tb.sv"],
        seed=17,
        name="host/table_small",
    )
