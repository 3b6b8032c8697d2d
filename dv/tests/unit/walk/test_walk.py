"""Root stage and tree-bitmap walk with real banks against a longest-prefix match"""

import os
import random
import sys
from collections import Counter, deque
from dataclasses import dataclass
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge  # noqa: E402

import apl_sim  # noqa: E402
import secded  # noqa: E402
import trie_image as trie  # noqa: E402
from walk_bench import (  # noqa: E402
    RESULT_READ_CYCLE,
    TOKEN,
    longest_match,
    lookup_struct,
    random_routes,
    start_clock,
    walk_result_struct,
)

MAINT_READ = 0
MAINT_WRITE = 1
MAINT_STAGE = 2
WALK_TABLES = trie.TABLE_NODE1 + trie.STAGES
TABLE_ADDR_WIDTH = 20
# Tokens for tables past the walk (result, group descriptor, next hop) only pass through
PASSING_TABLES = (trie.TABLE_RESULT, 20, 22)
BUFFERED_TABLES = (trie.TABLE_ROOT, trie.TABLE_SHORT_A, trie.TABLE_SHORT_B)
ROUTES_PER_TABLE = {"small": 60, "scale16": 200}
WATCHDOG_CYCLES = 200000


def read_cycle(table):
    return 0 if table < trie.TABLE_NODE1 else 2 * (table - trie.TABLE_NODE1 + 1)


def prefixes_kept(prefixes, family, path, length, upper):
    """Prefixes left after zeroing the word that holds lengths length to upper - 1 on path"""
    shift = trie.KEY_BITS - length
    kept = {}
    for (prefix, prefix_length), route in prefixes.items():
        on_path = trie.walk_key(family, prefix) >> shift == path >> shift
        if not (on_path and length <= prefix_length < upper):
            kept[(prefix, prefix_length)] = route
    return kept


@dataclass
class Expected:
    cycle: int
    fields: dict
    route: object = None
    ecc: bool = False
    reads: tuple = ()
    checked: bool = True


class WalkBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.log = dut._log
        self.rng = rng
        self.geometry = trie.BUILDS[os.environ["APL_BUILD"]]
        self.lookup = lookup_struct(self.geometry)
        self.result = walk_result_struct(self.geometry)
        self.data_width = self.geometry.width(trie.node_table(1))
        self.cycle = 0
        self.tag = 0
        self.routes = {}
        self.image = None
        self.corrupted = {}
        self.expected = deque()
        self.tokens = deque()
        self.maint = None
        self.offer_rate = 0.83
        self.bad_vrf_rate = 0.03
        self.token_rate = 0.05
        self.stats = Counter()
        self.reads_seen = Counter()
        self.reads_expected = Counter()
        self.errors_seen = 0
        self.errors_expected = 0
        self.window_start = 0

    # Setup

    def drive_idle(self):
        dut = self.dut
        dut.lookup.value = 0
        dut.token.value = 0
        dut.maint_req_valid.value = 0
        dut.maint_req_op.value = 0
        dut.maint_req_addr.value = 0
        dut.maint_req_data.value = 0
        dut.scrub_interval.value = 0

    async def reset(self, cycles=3):
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.dut.rst_n.value = 0
            self.drive_idle()
        self.expected.clear()
        self.tokens.clear()

    async def wait_init(self):
        start = self.cycle
        while True:
            await self.step(offer=False)
            if int(self.dut.init_done.value) == (1 << WALK_TABLES) - 1:
                break
        self.log.info("cycle %d: every bank initialized after %d cycles", self.cycle, self.cycle - start)

    async def load(self, routes, image):
        await FallingEdge(self.dut.clk)
        self.routes = routes
        self.image = image
        self.corrupted = {}
        backdoors = trie.walk_banks(self.dut.u_walk, self.geometry)
        trie.load_image(backdoors, image, clear=False)
        words = sum(len(image.words[table]) for table in range(WALK_TABLES))
        prefixes = sum(len(prefixes) for prefixes in routes.values())
        nodes = [image.used[trie.node_table(stage)] for stage in range(1, trie.STAGES + 1)]
        self.log.info(
            "cycle %d: loaded %d prefixes in %d VRF tables as %d words, nodes per stage %s",
            self.cycle, prefixes, len(routes), words, nodes,
        )

    # Expected values

    def words_read(self, vrf, family, address):
        """Words the lookup reads: the three root words, then nodes up to the first uncorrectable one"""
        _, visited = self.image.walk(vrf, family, address)
        read = visited[:3]
        for word in visited[3:]:
            if any(self.corrupted.get(done) == "double" for done in read):
                break
            read.append(word)
        return read

    def expect(self, fields, vrf, family, address):
        expected = Expected(self.cycle, fields)
        if fields["bad_vrf"]:
            return expected
        reads = self.words_read(vrf, family, address)
        expected.reads = tuple(reads)
        expected.ecc = any(self.corrupted.get(word) == "double" for word in reads)
        expected.route = longest_match(self.routes.get((vrf, family), {}), family, address)
        return expected

    # Stimulus

    def random_lookup(self):
        rng = self.rng
        vrf, family = rng.choice(sorted(self.routes))
        width = trie.ADDRESS_BITS[family]
        prefixes = sorted(self.routes[(vrf, family)])
        if prefixes and rng.random() < 0.75:
            prefix, length = rng.choice(prefixes)
            address = prefix | (rng.getrandbits(width - length) if length < width else 0)
        else:
            address = rng.getrandbits(width)
        bad_vrf = rng.random() < self.bad_vrf_rate
        self.tag = (self.tag + 1) & 0xFFFF
        fields = dict(
            valid=1,
            epoch=rng.getrandbits(2),
            tag=self.tag,
            vrf=rng.getrandbits(trie.width_of(self.geometry.vrf_count)) if bad_vrf else vrf,
            bad_vrf=int(bad_vrf),
            family=family,
            key=trie.walk_key(family, address),
            flow_hash=rng.getrandbits(16),
        )
        return fields, vrf, family, address

    def drive_maint(self):
        valid = op = addr = data = 0
        if self.maint is not None and not self.maint["accepted"]:
            table = self.maint["table"]
            valid = 1 << table
            op = self.maint.get("op", MAINT_STAGE) << (2 * table)
            addr = self.maint["address"] << (TABLE_ADDR_WIDTH * table)
            data = self.maint["data"] << (self.data_width * table)
        dut = self.dut
        dut.maint_req_valid.value = valid
        dut.maint_req_op.value = op
        dut.maint_req_addr.value = addr
        dut.maint_req_data.value = data

    async def step(self, offer=True, token=None, lookup=None):
        """Run one cycle: drive the entry slot, then check what leaves the walk"""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog: walk test ran too long"
        dut.rst_n.value = 1
        self.drive_maint()

        # Fill the entry slot
        dut.lookup.value = 0
        dut.token.value = 0
        if token is not None:
            dut.token.value = TOKEN.pack(valid=1, table_id=token)
            self.tokens.append((self.cycle, token))
            self.stats["tokens"] += 1
        elif lookup is not None or (offer and self.rng.random() < self.offer_rate):
            fields, vrf, family, address = lookup or self.random_lookup()
            dut.lookup.value = self.lookup.pack(**fields)
            self.expected.append(self.expect(fields, vrf, family, address))
        elif offer and self.rng.random() < self.token_rate:
            table = self.rng.choice(PASSING_TABLES)
            dut.token.value = TOKEN.pack(valid=1, table_id=table)
            self.tokens.append((self.cycle, table))

        await ReadOnly()
        self.sample()

    def sample(self):
        dut = self.dut
        if self.maint is not None and not self.maint["accepted"]:
            table = self.maint["table"]
            self.maint["accepted"] = bool((int(dut.maint_req_ready.value) >> table) & 1)

        # Count bank reads and error events
        reads = int(dut.bank_read.value)
        for table in range(WALK_TABLES):
            if (reads >> table) & 1:
                self.reads_seen[table] += 1
        errors = int(dut.error.value)
        error_width = len(dut.error) // WALK_TABLES
        for table in range(WALK_TABLES):
            self.errors_seen += (errors >> (error_width * (table + 1) - 1)) & 1

        # Check the token and the lookup due at the result read
        token = TOKEN.unpack(int(dut.walk_token.value))
        if self.tokens and self.tokens[0][0] == self.cycle - RESULT_READ_CYCLE:
            _, table = self.tokens.popleft()
            assert token["valid"] and token["table_id"] == table, f"cycle {self.cycle}: token lost"
        else:
            assert not token["valid"], f"cycle {self.cycle}: token out of step"

        walk = self.result.unpack(int(dut.walk.value))
        if not walk["valid"]:
            assert not self.expected or self.expected[0].cycle > self.cycle - RESULT_READ_CYCLE, (
                f"cycle {self.cycle}: lookup of cycle {self.expected[0].cycle} missing"
            )
            return
        assert self.expected, f"cycle {self.cycle}: walk result without a lookup"
        expected = self.expected.popleft()
        self.check(walk, expected)

    def check(self, walk, expected):
        fields = expected.fields
        where = f"cycle {self.cycle}, tag {fields['tag']}"
        latency = self.cycle - expected.cycle
        assert latency == RESULT_READ_CYCLE, f"{where}: latency {latency}"
        for name in ("tag", "epoch", "flow_hash", "bad_vrf"):
            assert walk[name] == fields[name], f"{where}: {name} {walk[name]} != {fields[name]}"
        self.stats["lookups"] += 1
        self.stats[f"family{fields['family']}"] += 1
        if fields["bad_vrf"]:
            assert not walk["route_hit"] and not walk["ecc_error"], f"{where}: bad VRF hit"
            self.stats["bad_vrf"] += 1
            return
        if not expected.checked:
            return

        for word in expected.reads:
            self.reads_expected[word[0]] += 1
            self.errors_expected += word in self.corrupted
        self.stats[f"walks{fields['family']}"] += 1
        self.stats[f"node_reads{fields['family']}"] += len(expected.reads) - 3

        assert walk["ecc_error"] == int(expected.ecc), f"{where}: ECC flag {walk['ecc_error']}"
        if expected.ecc:
            self.stats["ecc"] += 1
            return
        if expected.route is None:
            assert not walk["route_hit"], f"{where}: hit where no prefix matches"
            self.stats["miss"] += 1
            return
        assert walk["route_hit"], f"{where}: miss, expected route {expected.route:#x}"
        route = self.image.words[trie.TABLE_RESULT].get(walk["result_ptr"])
        assert route == expected.route, (
            f"{where}: result {walk['result_ptr']} holds {route}, expected route {expected.route:#x}"
        )
        self.stats["hit"] += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()
            if self.cycle % 2000 == 0:
                self.log.info("cycle %d: %s", self.cycle, dict(self.stats))

    async def drain(self):
        while self.expected or self.tokens:
            await self.step(offer=False)
        for _ in range(RESULT_READ_CYCLE):
            await self.step(offer=False)

    def check_reads(self):
        """Every bank read belongs to a checked lookup's walk"""
        assert self.reads_seen == self.reads_expected, (
            f"bank reads {dict(self.reads_seen)}, expected {dict(self.reads_expected)}"
        )
        assert self.errors_seen == self.errors_expected, (
            f"{self.errors_seen} bank error events, expected {self.errors_expected}"
        )

    def report(self, title):
        stats = self.stats
        ipv4 = stats["node_reads0"] / max(1, stats["walks0"])
        ipv6 = stats["node_reads1"] / max(1, stats["walks1"])
        self.log.info(
            "%s: %d lookups (%d IPv4, %d IPv6), %d hits, %d misses, %d bad VRF, %d ECC, "
            "every result at cycle %d; node reads per lookup %.2f IPv4, %.2f IPv6",
            title, stats["lookups"], stats["family0"], stats["family1"], stats["hit"], stats["miss"],
            stats["bad_vrf"], stats["ecc"], RESULT_READ_CYCLE, ipv4, ipv6,
        )
        cycles = max(1, self.cycle - self.window_start)
        busy = ", ".join(
            f"{name} {100 * self.reads_seen[table] / cycles:.0f}%"
            for name, table in (("root", trie.TABLE_ROOT), ("stage 1", trie.node_table(1)),
                                ("stage 6", trie.node_table(6)), ("stage 7", trie.node_table(7)),
                                ("stage 14", trie.node_table(14)))
        )
        self.log.info("%s: lookup reads over %d cycles: %s", title, cycles, busy)

    def reset_counts(self):
        self.window_start = self.cycle
        self.stats.clear()
        self.reads_seen.clear()
        self.reads_expected.clear()
        self.errors_seen = 0
        self.errors_expected = 0


async def fresh_tables(bench):
    """Reset, wait for the init sweep and load a new random route set"""
    await bench.reset()
    await bench.wait_init()
    vrfs = pick_vrfs(bench.geometry, bench.rng)
    count = ROUTES_PER_TABLE[os.environ["APL_BUILD"]]
    routes, image = random_routes(bench.rng, bench.geometry, vrfs, count)
    await bench.load(routes, image)
    bench.reset_counts()


def pick_vrfs(geometry, rng):
    return sorted(rng.sample(range(geometry.vrf_count), min(geometry.vrf_count, 4)))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_longest_match(dut):
    bench = WalkBench(dut, random.Random(31))
    start_clock(dut)
    totals = Counter()
    for round_index in range(3):
        await fresh_tables(bench)
        await bench.run(3000)
        await bench.drain()
        bench.check_reads()
        bench.report(f"route set {round_index}")
        totals.update(bench.stats)
    assert totals["hit"] > 3000 and totals["miss"] > 50 and totals["bad_vrf"] > 50


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_ecc_errors(dut):
    bench = WalkBench(dut, random.Random(32))
    start_clock(dut)
    await fresh_tables(bench)

    # Flip one or two code bits in random words
    words = [(table, address) for table in range(WALK_TABLES) for address in sorted(bench.image.words[table])]
    backdoors = trie.walk_banks(dut.u_walk, bench.geometry)
    await FallingEdge(dut.clk)
    for word in bench.rng.sample(words, min(len(words), 24)):
        table, address = word
        code_width = secded.code_width(bench.geometry.width(table))
        bits = bench.rng.sample(range(code_width), bench.rng.choice((1, 2)))
        backdoors[table].write(address, bench.image.word(table, address), bits)
        bench.corrupted[word] = "double" if len(bits) == 2 else "single"
    doubles = sum(kind == "double" for kind in bench.corrupted.values())
    bench.log.info("cycle %d: corrupted %d words, %d of them beyond repair",
                   bench.cycle, len(bench.corrupted), doubles)

    await bench.run(4000)
    await bench.drain()
    bench.check_reads()
    bench.report("ECC errors")
    assert bench.stats["ecc"] > 20 and bench.errors_seen > 40


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_commit_under_traffic(dut):
    bench = WalkBench(dut, random.Random(33))
    start_clock(dut)
    await fresh_tables(bench)
    bench.token_rate = 0
    commits = Counter()

    # Visit every table that holds words, then random ones
    order = [table for table in range(WALK_TABLES) if bench.image.words[table]]
    bench.rng.shuffle(order)
    order += [bench.rng.choice(order) for _ in range(24 - len(order))]

    for table in order:
        await bench.run(bench.rng.randint(5, 60))
        if not bench.image.words[table]:
            continue

        # Pick a word and remove the prefixes it holds
        address = bench.rng.choice(sorted(bench.image.words[table]))
        vrf, family, path, length = bench.image.paths[(table, address)]
        upper = {trie.TABLE_SHORT_A: 4, trie.TABLE_SHORT_B: 8}.get(table, trie.KEY_BITS + 1)

        # Stage a zero word and wait for the bank to hold it
        bench.maint = dict(table=table, address=address, data=0, accepted=False)
        while not bench.maint["accepted"]:
            await bench.step()
        while not (int(dut.maint_staged.value) >> table) & 1:
            await bench.step()

        # Send the token in a slot of its own
        await bench.step(token=table)
        token_cycle = bench.cycle
        bench.maint = None
        prefixes = bench.routes[(vrf, family)]
        bench.routes[(vrf, family)] = prefixes_kept(prefixes, family, path, length, upper)
        del bench.image.words[table][address]
        removed = len(prefixes) - len(bench.routes[(vrf, family)])

        # The bank writes in the token's read cycle and reports it in the next
        while bench.cycle < token_cycle + read_cycle(table):
            await bench.step()
        assert not (int(dut.maint_commit_done.value) >> table) & 1, (
            f"table {table}: commit_done in the write cycle"
        )
        await bench.step()
        assert (int(dut.maint_commit_done.value) >> table) & 1, f"table {table}: no commit"
        commits[table] += 1
        bench.log.info("cycle %d: committed table %d word %d, %d prefixes gone",
                       bench.cycle, table, address, removed)

    await bench.run(500)
    await bench.drain()
    bench.check_reads()
    bench.report("commits under traffic")
    bench.log.info("commits by table %s", dict(commits))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_maint_round_trip(dut):
    bench = WalkBench(dut, random.Random(35))
    start_clock(dut)
    await fresh_tables(bench)
    bench.token_rate = 0
    await bench.drain()
    checked = 0

    async def request(table, address, word, op):
        bench.maint = dict(table=table, address=address, data=word, op=op, accepted=False)
        while not bench.maint["accepted"]:
            await bench.step(offer=False)
        accept_cycle = bench.cycle
        bench.maint = None

        # With no lookups a bank answers 2 cycles after the handshake, and a buffered bank 3
        latency = 3 if table in BUFFERED_TABLES else 2
        while bench.cycle < accept_cycle + latency - 1:
            await bench.step(offer=False)
            assert not (int(dut.maint_rsp_valid.value) >> table) & 1, (
                f"table {table}: response {bench.cycle - accept_cycle} cycles after the handshake"
            )
        await bench.step(offer=False)
        assert (int(dut.maint_rsp_valid.value) >> table) & 1, f"table {table}: no response"
        data = int(dut.maint_rsp_data.value) >> (bench.data_width * table)
        return data & ((1 << bench.geometry.width(table)) - 1)

    # Write a word to every bank with no lookup running, read it back and restore the image
    for table in range(WALK_TABLES):
        address = bench.rng.randrange(bench.geometry.depth(table))
        word = bench.rng.getrandbits(bench.geometry.width(table)) | 1
        await request(table, address, word, MAINT_WRITE)
        data = await request(table, address, 0, MAINT_READ)
        assert data == word, f"table {table}: read {data:#x} at {address}, wrote {word:#x}"
        await request(table, address, bench.image.words[table].get(address, 0), MAINT_WRITE)
        checked += 1

    await bench.run(500)
    await bench.drain()
    bench.check_reads()
    bench.log.info("maintenance round trips checked on %d tables", checked)
    assert checked == WALK_TABLES


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    bench = WalkBench(dut, random.Random(34))
    start_clock(dut)
    await fresh_tables(bench)
    await bench.run(200)
    in_flight = len(bench.expected)

    # Drop everything in flight and look up in the first cycle after reset
    await bench.reset(cycles=3)
    bench.reset_counts()
    first = bench.random_lookup()
    await bench.step(lookup=first)
    bench.expected[-1].checked = False
    bench.log.info("cycle %d: reset dropped %d lookups, tag %d entered right after it",
                   bench.cycle, in_flight, first[0]["tag"])
    for _ in range(RESULT_READ_CYCLE + 2):
        await bench.step(offer=False)
    assert bench.stats["lookups"] == 1, "the lookup after reset did not come out alone"

    # Reload the tables the init sweep cleared
    await bench.wait_init()
    await bench.load(bench.routes, bench.image)
    bench.reset_counts()
    await bench.run(2000)
    await bench.drain()
    bench.check_reads()
    bench.report("after reset")


@pytest.mark.parametrize("build", ["small", "scale16"])
def test_walk(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_walk_tb",
        "test_walk",
        build=build,
        sources=["dv/tests/unit/walk/apl_walk_tb.sv"],
        seed=3,
        name=f"walk_{build}",
    )
