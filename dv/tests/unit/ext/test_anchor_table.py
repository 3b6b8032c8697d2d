"""Anchor table probe against the anchor reference, with entries written through its maintenance ports"""

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

import anchor_model as model  # noqa: E402
import apl_sim  # noqa: E402
import trie_image as trie  # noqa: E402

CLOCK_NS = 2.778
# A lookup in the intake register (cycle 0) reaches the first extension step in cycle 3
STEP_DELAY = 3
MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
ADDRESS_FIELD_BITS = 20
LANES = 6
LOAD = 0.83


class AnchorBench:
    """Drives lookups, tokens, maintenance and injection, and checks every step against the reference"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.build = os.environ.get("APL_BUILD", "small")
        self.geometry = trie.BUILDS[self.build]
        self.layout = model.Layout(self.geometry)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.tables = model.AnchorTables(self.build, self.layout)
        self.buckets = self.tables.buckets
        self.bucket_bits = model.SLOTS * self.layout.entry_bits
        self.expected = deque()
        self.requests = [deque() for _ in range(model.WAYS + 1)]
        self.in_flight = [deque() for _ in range(model.WAYS + 1)]
        self.staged = {}
        self.commits = Counter()
        self.errors = []
        self.uncorrectable = set()
        self.injection = None
        self.inject_answers = []
        self.last_inject_done = -10
        self.last_probe = 0
        self.stats = Counter()

    # Setup

    def drive_idle(self):
        dut = self.dut
        for name in (
            "lookup_valid", "lookup_family", "lookup_vrf", "lookup_key", "token_valid", "token_table",
            "way_req_valid", "way_req_op", "way_req_addr", "way_req_data",
            "stash_req_valid", "stash_req_op", "stash_req_addr", "stash_req_data",
            "inject_valid", "inject_flip_count", "inject_lane", "inject_table", "inject_addr",
        ):
            getattr(dut, name).value = 0
        dut.scrub_interval.value = 0

    async def start(self):
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        await self.reset()
        await self.wait_init()

    async def reset(self, cycles=3):
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1
        self.tables = model.AnchorTables(self.build, self.layout)
        self.expected.clear()
        for queue in self.requests + self.in_flight:
            queue.clear()
        self.staged = {}
        self.uncorrectable = set()
        self.injection = None
        self.last_probe = 0

    async def wait_init(self):
        start = self.cycle
        while True:
            await self.step()
            if int(self.dut.init_done.value):
                break
            assert not int(self.dut.way_req_ready.value), "way port ready before init is done"
        self.log.info("cycle %d: init done after %d cycles", self.cycle, self.cycle - start)
        assert self.cycle - start >= self.buckets, "init finished before every bucket was written"

    # Reference

    def expect(self, family, vrf, address):
        """First step the reference gives for a lookup"""
        probed = family == 1 and vrf < self.tables.vrf_count
        result = {
            "probed": probed,
            "bad_vrf": vrf >= self.tables.vrf_count,
            "key": address & ((1 << 64) - 1),
            "ecc": probed and any(home in self.uncorrectable for home in self.tables.homes(family, vrf, address)),
            "best": None,
            "child": None,
            "inline": None,
        }
        if result["ecc"]:
            return result
        entry = self.tables.find(family, vrf, address)
        if entry is None:
            return result
        payload = entry["payload"]
        if entry["form"] == model.INLINE:
            length = payload >> (model.LOW_BITS + model.ROUTE_BITS)
            low = (payload >> model.ROUTE_BITS) & ((1 << model.LOW_BITS) - 1)
            if model.inline_covers(low, length, address):
                result["inline"] = payload & ((1 << model.ROUTE_BITS) - 1)
        else:
            node = payload & ((1 << self.layout.node_bits) - 1)
            result["best"], result["child"] = model.first_step(self.geometry, node, address)
        return result

    # One cycle

    async def step(self, key=None, token=None):
        """Drive one cycle: key is (family, vrf, address), token a table id"""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut

        # Check the way reads of the last cycle's inputs, and the step due in this cycle
        way_read = int(dut.way_read.value)
        assert way_read == (3 if self.last_probe else 0), f"cycle {self.cycle}: way reads {way_read:#b}"
        self.check_step()
        self.collect()

        # Drive the key or the token
        if key is not None and token is not None:
            raise AssertionError("a key and a token in one cycle")
        dut.lookup_valid.value = int(key is not None)
        dut.token_valid.value = int(token is not None)
        dut.token_table.value = token if token is not None else 0
        self.last_probe = 0
        if key is not None:
            family, vrf, address = key
            dut.lookup_family.value = family
            dut.lookup_vrf.value = vrf
            dut.lookup_key.value = address
            expected = self.expect(family, vrf, address)
            self.last_probe = int(expected["probed"])
            described = f"family {family} vrf {vrf} {address:#034x}"
            self.expected.append((self.cycle + STEP_DELAY, described, expected, None))
        if token is not None:
            self.expected.append((self.cycle + STEP_DELAY, f"token {token}", None, token))
            self.apply_token(token)

        # Offer requests once the new key has settled, because a way is not ready in a read cycle
        await Timer(1, "ps")
        self.offer()
        self.drive_injection()

    def check_step(self):
        dut = self.dut
        got = {
            "valid": int(dut.step_valid.value),
            "bad_vrf": int(dut.step_bad_vrf.value),
            "key": int(dut.step_key.value),
            "best_valid": int(dut.step_best_valid.value),
            "best_ptr": int(dut.step_best_ptr.value),
            "ecc": int(dut.step_ecc_error.value),
            "token_valid": int(dut.step_token_valid.value),
            "token_table": int(dut.step_token_table.value),
            "node_valid": int(dut.node_valid.value),
            "node_addr": int(dut.node_addr.value),
            "inline_hit": int(dut.inline_hit.value),
            "inline_route": int(dut.inline_route.value),
        }
        due = self.expected and self.expected[0][0] == self.cycle
        _, described, want, token = self.expected.popleft() if due else (None, "idle slot", None, None)
        where = f"cycle {self.cycle}: {described}"
        if token is not None:
            assert got["token_valid"] and got["token_table"] == token, f"{where}: token lost"
        else:
            assert not got["token_valid"], f"{where}: token out of step"
        if want is None:
            assert not (got["valid"] or got["best_valid"] or got["node_valid"] or got["inline_hit"] or got["ecc"]), (
                f"{where}: step {got} with no lookup"
            )
            return
        assert got["valid"] and got["bad_vrf"] == int(want["bad_vrf"]), f"{where}: lookup fields {got}"
        assert got["key"] == want["key"], f"{where}: key {got['key']:#x}"
        assert got["ecc"] == int(want["ecc"]), f"{where}: ecc_error {got['ecc']}"
        assert got["best_valid"] == int(want["best"] is not None), f"{where}: best_valid {got['best_valid']}"
        if want["best"] is not None:
            assert got["best_ptr"] == want["best"], f"{where}: best {got['best_ptr']}, expected {want['best']}"
        assert got["node_valid"] == int(want["child"] is not None), f"{where}: node_valid {got['node_valid']}"
        if want["child"] is not None:
            assert got["node_addr"] == want["child"], f"{where}: child {got['node_addr']}, expected {want['child']}"
        assert got["inline_hit"] == int(want["inline"] is not None), f"{where}: inline_hit {got['inline_hit']}"
        if want["inline"] is not None:
            assert got["inline_route"] == want["inline"], f"{where}: inline route {got['inline_route']:#x}"
        self.stats["lookups"] += 1
        self.stats["ecc traps"] += got["ecc"]
        self.stats["inline hits"] += got["inline_hit"]
        self.stats["trie matches"] += got["best_valid"]
        self.stats["children"] += got["node_valid"]

    def collect(self):
        """Take maintenance answers in order, commits and error events"""
        dut = self.dut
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
                data = (int(dut.way_rsp_data.value) >> (self.bucket_bits * port)) & ((1 << self.bucket_bits) - 1)
                status = (int(dut.way_rsp_ecc.value) >> (2 * port)) & 3
            else:
                op = int(dut.stash_rsp_op.value)
                data = int(dut.stash_rsp_data.value)
                status = ECC_CLEAN
            assert op == record["op"], f"cycle {self.cycle}: port {port} answered op {op} for {record['op']}"
            record["answer"] = (data, status)
        done = int(dut.way_commit_done.value) | (int(dut.stash_commit_done.value) << model.WAYS)
        for port in range(model.WAYS + 1):
            self.commits[port] += done >> port & 1
        valid = int(dut.error_valid.value)
        for way in range(model.WAYS):
            if valid >> way & 1:
                double = (int(dut.error_double.value) >> way) & 1
                address = (int(dut.error_addr.value) >> (ADDRESS_FIELD_BITS * way)) & ((1 << ADDRESS_FIELD_BITS) - 1)
                self.errors.append((way, double, address))

    def offer(self):
        """Offer the head request of each port while its ready is high"""
        dut = self.dut
        ready = int(dut.way_req_ready.value) | (int(dut.stash_req_ready.value) << model.WAYS)
        way_valid = way_op = way_addr = way_data = 0
        index_bits = max(1, (self.buckets - 1).bit_length())
        dut.stash_req_valid.value = 0
        for port in range(model.WAYS + 1):
            queue = self.requests[port]
            if not queue or not ready >> port & 1:
                continue
            record = queue.popleft()
            self.in_flight[port].append(record)
            if port < model.WAYS:
                way_valid |= 1 << port
                way_op |= record["op"] << (2 * port)
                way_addr |= record["address"] << (index_bits * port)
                way_data |= record["data"] << (self.bucket_bits * port)
            else:
                dut.stash_req_valid.value = 1
                dut.stash_req_op.value = record["op"]
                dut.stash_req_addr.value = record["address"]
                dut.stash_req_data.value = record["data"]
            self.granted(record)
        dut.way_req_valid.value = way_valid
        dut.way_req_op.value = way_op
        dut.way_req_addr.value = way_addr
        dut.way_req_data.value = way_data

    def drive_injection(self):
        """Hold an injection through its done cycle, with valid low in the cycle after"""
        dut = self.dut
        if int(dut.inject_done.value):
            assert self.injection is not None, f"cycle {self.cycle}: injection done with no request"
            self.inject_answers.append(int(dut.inject_skipped.value))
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

    # Requests and their effect on the reference

    def maint(self, port, op, address, data=0):
        record = {"port": port, "op": op, "address": address, "data": data, "answer": None}
        self.requests[port].append(record)
        return record

    def granted(self, record):
        port, op, address, data = record["port"], record["op"], record["address"], record["data"]
        if op == MAINT_WRITE:
            self.store(port, address, data)
        elif op == MAINT_STAGE:
            assert port not in self.staged, f"port {port}: second word staged"
            self.staged[port] = (address, data)

    def store(self, port, address, data):
        if port < model.WAYS:
            mask = (1 << self.layout.entry_bits) - 1
            self.tables.ways[port][address] = [(data >> (self.layout.entry_bits * slot)) & mask for slot in range(model.SLOTS)]
            self.uncorrectable.discard((port, address))
        else:
            self.tables.stash[address] = data

    def apply_token(self, table):
        """Lookups that enter after the token see its commit"""
        port = {model.TABLE_WAY0: 0, model.TABLE_WAY1: 1, model.TABLE_STASH: 2}.get(table)
        if port is not None and port in self.staged:
            self.store(port, *self.staged.pop(port))

    # Sequences

    async def run(self, cycles, keys=None, load=LOAD):
        for _ in range(cycles):
            key = keys() if keys is not None and self.rng.random() < load else None
            await self.step(key=key)

    async def settle(self, keys=None, limit=5000):
        """Run until every request has been answered and every step checked"""
        for _ in range(limit):
            if not any(self.requests) and not any(self.in_flight) and self.injection is None:
                break
            key = keys() if keys is not None and self.rng.random() < LOAD else None
            await self.step(key=key)
        else:
            raise AssertionError(f"cycle {self.cycle}: requests still open after {limit} cycles")
        for _ in range(STEP_DELAY + 2):
            await self.step()

    async def write(self, port, address, data):
        record = self.maint(port, MAINT_WRITE, address, data)
        while record["answer"] is None:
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
        return self.inject_answers[-1]

    # Content

    def random_node(self):
        """First node word: /64 never set, children in extension bank 2"""
        rng = self.rng
        geometry = self.geometry
        internal = rng.getrandbits(trie.INTERNAL_BITS) & ~1
        external = rng.getrandbits(trie.EXTERNAL_BITS)
        child_base = rng.randrange(model.BUILDS[self.build]["ext_depth"] - 16)
        result_base = rng.getrandbits(geometry.result_ptr_width)
        return geometry.node_word(internal, external, child_base, result_base)

    def random_entry(self, vrf, upper, form=None, length=None):
        rng = self.rng
        form = rng.choice((model.INLINE, model.TRIE)) if form is None else form
        if form == model.TRIE:
            return self.layout.trie_entry(vrf, upper, self.random_node()), None
        length = rng.randint(65, 127) if length is None else length
        low = model.inline_low(rng.getrandbits(64), length)
        return self.layout.inline_entry(vrf, upper, length, low, rng.getrandbits(model.ROUTE_BITS)), (length, low)

    def free_key(self):
        """A {vrf, upper} that no entry holds"""
        while True:
            vrf = self.rng.randrange(self.tables.vrf_count)
            upper = self.rng.getrandbits(64)
            if self.tables.find(1, vrf, upper << 64) is None:
                return vrf, upper

    async def place(self, port, slot, form=None, length=None):
        """Write one entry into a free way slot at its home bucket, or into a stash index"""
        while True:
            vrf, upper = self.free_key()
            if port == model.WAYS:
                break
            bucket = model.home(port, vrf, upper, self.buckets)
            if not self.layout.split(self.tables.ways[port][bucket][slot])["valid"]:
                break
        word, inline = self.random_entry(vrf, upper, form, length)
        if port < model.WAYS:
            entries = list(self.tables.ways[port][bucket])
            entries[slot] = word
            await self.write(port, bucket, self.layout.bucket_word(entries))
        else:
            await self.write(port, slot, word)
        return {"vrf": vrf, "upper": upper, "port": port, "slot": slot, "inline": inline}

    def address_in(self, placed):
        """An address under the placed /64 that an inline prefix covers, if it is inline"""
        low = self.rng.getrandbits(64)
        if placed["inline"] is not None:
            length, prefix = placed["inline"]
            kept = length - 64
            low = (prefix << 1) | (low & ((1 << (64 - kept)) - 1))
        return (placed["upper"] << 64) | low

    def key_source(self, placed, miss_share=0.2):
        """Keys under the placed /64s, near misses, IPv4 lookups and bad VRFs"""
        rng = self.rng
        vrf_count = self.tables.vrf_count

        def keys():
            roll = rng.random()
            entry = rng.choice(placed)
            address = self.address_in(entry)
            if roll > miss_share:
                return (1, entry["vrf"], address)
            choice = rng.randrange(5)
            if choice == 0:
                return (0, entry["vrf"], address)
            if choice == 1:
                return (1, rng.randrange(vrf_count, 1 << model.VRF_BITS), address)
            if choice == 2:
                return (1, entry["vrf"] ^ 1, address)
            if choice == 3:
                return (1, entry["vrf"], address ^ (1 << rng.randrange(64)))
            return (1, entry["vrf"], address ^ (1 << rng.randrange(64, 128)))

        return keys


# Tests


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_slots_and_stash(dut):
    """An entry hits in every slot of both ways and in every stash entry, everything else misses"""
    assert model.crc(0, 144, model.CRC32) == 0x4D0C2719
    bench = AnchorBench(dut, 21)
    await bench.start()
    placed = []
    for port in range(model.WAYS):
        for slot in range(model.SLOTS):
            for _ in range(2):
                placed.append(await bench.place(port, slot))
    for index in range(model.STASH_ENTRIES):
        placed.append(await bench.place(model.WAYS, index))
    await bench.settle()

    # Look every entry up by itself, then under random traffic
    for entry in placed:
        for _ in range(3):
            await bench.step(key=(1, entry["vrf"], bench.address_in(entry)))
    hits = Counter()
    for entry in placed:
        found = bench.tables.find(1, entry["vrf"], entry["upper"] << 64)
        assert found is not None
        hits[(entry["port"], entry["slot"])] += 1
    await bench.run(3000, bench.key_source(placed))
    await bench.settle()
    bench.log.info("slots and stash: %s", dict(bench.stats))
    assert len(hits) == model.WAYS * model.SLOTS + model.STASH_ENTRIES
    assert bench.stats["inline hits"] > 500 and bench.stats["trie matches"] > 300
    assert bench.stats["children"] > 300 and bench.stats["lookups"] > 2500


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_inline_lengths(dut):
    """An inline prefix of length 65, 96 or 127 covers exactly the addresses that share its bits"""
    bench = AnchorBench(dut, 22)
    await bench.start()
    for length in (65, 96, 127, 66, 100, 126):
        entry = await bench.place(bench.rng.randrange(model.WAYS + 1), 0, form=model.INLINE, length=length)
        await bench.settle()
        before = bench.stats["inline hits"]
        address = bench.address_in(entry)
        last_bit = 128 - length
        probes = [
            (address, True),
            (address ^ (1 << last_bit), False),
            (address ^ (1 << (last_bit - 1)), True),
            (address ^ (1 << 63), False),
            (address ^ 1, True),
            (address ^ (1 << 64), False),
        ]
        for probe, covered in probes:
            await bench.step(key=(1, entry["vrf"], probe))
            want = bench.expect(1, entry["vrf"], probe)
            assert (want["inline"] is not None) == covered, f"reference disagrees on /{length} probe {probe:#x}"
        await bench.settle()
        assert bench.stats["inline hits"] - before == 3, f"/{length}: inline hits"
        bench.log.info("cycle %d: /%d covers its own bits only", bench.cycle, length)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_trie_step(dut):
    """A trie entry's first node gives the match and the child in extension bank 2 for every nibble"""
    bench = AnchorBench(dut, 23)
    await bench.start()
    placed = [await bench.place(bench.rng.randrange(model.WAYS + 1), bench.rng.randrange(model.SLOTS), form=model.TRIE)
              for _ in range(6)]
    await bench.settle()
    for entry in placed:
        for nibble in range(16):
            address = (entry["upper"] << 64) | (nibble << 60) | bench.rng.getrandbits(60)
            await bench.step(key=(1, entry["vrf"], address))
    await bench.settle()
    bench.log.info("trie step: %s", dict(bench.stats))
    assert bench.stats["trie matches"] > 30 and bench.stats["children"] > 30


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_double_error(dut):
    """A double-bit error in either home bucket traps the lookup, a single-bit error is corrected"""
    bench = AnchorBench(dut, 24)
    await bench.start()
    placed = [await bench.place(port, slot) for port in range(model.WAYS) for slot in range(model.SLOTS)]
    await bench.settle()
    keys = bench.key_source(placed)
    for round_number in range(8):
        entry = bench.rng.choice(placed)
        way = round_number % model.WAYS
        bucket = model.home(way, entry["vrf"], entry["upper"], bench.buckets)
        lane = bench.rng.randrange(LANES)
        count = 2 if round_number % 4 else 1
        bench.inject(model.TABLE_WAY0 + way, bucket, lane, count)
        if count == 2:
            bench.uncorrectable.add((way, bucket))
        skipped = await bench.finish_injection()
        assert not skipped, f"round {round_number}: injection skipped"
        errors_before = len(bench.errors)
        for _ in range(4):
            await bench.step(key=(1, entry["vrf"], bench.address_in(entry)))
        await bench.run(300, keys)
        await bench.settle()
        events = bench.errors[errors_before:]
        assert (way, int(count == 2), bucket) in events, f"round {round_number}: no error event for {way}/{bucket}"

        # Repair the bucket with a write of its own content
        await bench.write(way, bucket, bench.layout.bucket_word(bench.tables.ways[way][bucket]))
        await bench.run(200, keys)
        await bench.settle()
    bench.log.info("double error: %s", dict(bench.stats))
    assert bench.stats["ecc traps"] >= 4 * 6


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_commit_tokens(dut):
    """A staged bucket or stash entry is seen by exactly the lookups behind its token, and reset clears all"""
    bench = AnchorBench(dut, 25)
    await bench.start()
    placed = [await bench.place(port, bench.rng.randrange(model.SLOTS)) for port in range(model.WAYS + 1)]
    await bench.settle()
    for round_number in range(12):
        port = round_number % (model.WAYS + 1)
        vrf, upper = bench.free_key()
        word, inline = bench.random_entry(vrf, upper)
        entry = {"vrf": vrf, "upper": upper, "port": port, "slot": 0, "inline": inline}
        if port < model.WAYS:
            address = model.home(port, vrf, upper, bench.buckets)
            entries = list(bench.tables.ways[port][address])
            entries[bench.rng.randrange(model.SLOTS)] = word
            data = bench.layout.bucket_word(entries)
        else:
            address = bench.rng.randrange(model.STASH_ENTRIES)
            data = word

        def around(entry=entry):
            if bench.rng.random() < 0.6:
                return (1, entry["vrf"], bench.address_in(entry))
            return bench.key_source(placed)()

        await bench.commit(port, address, data, keys=around)
        placed.append(entry)
        await bench.run(100, around)
        await bench.settle()
    bench.log.info("commit tokens: %s, commits %s", dict(bench.stats), dict(bench.commits))

    # Reset in mid-traffic, after which every lookup misses
    keys = bench.key_source(placed)
    await bench.run(20, keys)
    await bench.reset(cycles=2)
    await bench.wait_init()
    before = Counter(bench.stats)
    await bench.run(300, keys)
    await bench.settle()
    assert bench.stats["lookups"] > before["lookups"] + 150
    for name in ("inline hits", "trie matches", "ecc traps"):
        assert bench.stats[name] == before[name], f"{name} after reset"


def test_anchor_table(monkeypatch):
    monkeypatch.setenv("APL_BUILD", "small")
    apl_sim.run(
        "apl_anchor_table_tb",
        "test_anchor_table",
        sources=["dv/tests/unit/ext/apl_anchor_table_tb.sv"],
        seed=19,
        name="ext/anchor_table_small",
    )
