"""Anchor probe and extension stages together, against a longest match over each /64's prefixes"""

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
import apl_model  # noqa: E402
import apl_sim  # noqa: E402
import trie_image as trie  # noqa: E402

CLOCK_NS = 2.778
# A lookup in the intake register (cycle 0) hands its match to the result stage at the result read
RESULT_READ_CYCLE = 33
LOAD = 0.83
LOW_MASK = (1 << 64) - 1


class ExtensionBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.build = os.environ.get("APL_BUILD", "small")
        assert apl_model.BUILDS[self.build].lookup_latency == 44
        self.geometry = trie.BUILDS[self.build]
        self.figures = model.BUILDS[self.build]
        self.layout = model.Layout(self.geometry)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.groups = {}
        self.image = None
        self.anchors = {}
        self.broken = set()
        self.expected = deque()
        self.writes = {}
        self.injection = None
        self.last_inject_done = -10
        self.errors = Counter()
        self.stats = Counter()

    async def start(self):
        dut = self.dut
        for name in (
            "lookup_valid", "lookup_family", "lookup_vrf", "lookup_key", "token_valid", "token_table",
            "way_req_valid", "way_req_addr", "way_req_data", "stash_req_valid", "stash_req_addr",
            "stash_req_data", "ext_req_valid", "ext_req_addr", "ext_req_data", "inject_valid",
            "inject_flip_count", "inject_table", "inject_addr", "scrub_interval",
        ):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
            self.cycle += 1
        dut.rst_n.value = 1
        while not int(dut.init_done.value):
            await self.step()
        self.log.info("cycle %d: init done", self.cycle)

    # Long prefixes and their image

    def make_groups(self, count):
        """Long prefixes under count /64s, one alone in about a third of them"""
        rng = self.rng
        while len(self.groups) < count:
            vrf = rng.randrange(self.figures["vrf_count"])
            upper = rng.getrandbits(64)
            base = rng.getrandbits(64)
            size = 1 if rng.random() < 0.35 else rng.randint(2, 6)
            prefixes = {}
            while len(prefixes) < size:
                length = rng.choice((65, 66, 70, 80, 96, 112, 120, 126, 127, rng.randint(65, 127)))
                address = base
                for _ in range(rng.randint(0, 2)):
                    address ^= 1 << rng.randrange(128 - length, 64)
                low = address & (((1 << (length - 64)) - 1) << (128 - length))
                prefixes[(low, length)] = rng.getrandbits(model.ROUTE_BITS)
            self.groups[(vrf, upper)] = [(low, length, route) for (low, length), route in prefixes.items()]

    def build_image(self):
        """Anchor words in their home buckets or the stash, and extension nodes, in the model"""
        self.image = model.LongImage(self.geometry, self.figures["ext_depth"])
        ways = [[[0] * model.SLOTS for _ in range(self.figures["buckets"])] for _ in range(model.WAYS)]
        stash = [0] * model.STASH_ENTRIES
        for (vrf, upper), prefixes in self.groups.items():
            if len(prefixes) == 1:
                low, length, route = prefixes[0]
                word = self.layout.inline_entry(vrf, upper, length, low >> 1, route)
                self.anchors[(vrf, upper)] = None
            else:
                node = self.image.node((vrf, upper), 0, prefixes)
                word = self.layout.trie_entry(vrf, upper, node)
                self.anchors[(vrf, upper)] = node
            placed = False
            for way in range(model.WAYS):
                bucket = model.home(way, vrf, upper, self.figures["buckets"])
                for slot in range(model.SLOTS):
                    if not ways[way][bucket][slot] and not placed:
                        ways[way][bucket][slot] = word
                        placed = True
            if not placed:
                stash[stash.index(0)] = word
        return ways, stash

    async def load(self):
        ways, stash = self.build_image()
        writes = []
        for way in range(model.WAYS):
            for bucket, entries in enumerate(ways[way]):
                if any(entries):
                    writes.append(("way", way, bucket, self.layout.bucket_word(entries)))
        for index, word in enumerate(stash):
            if word:
                writes.append(("stash", 0, index, word))
        for stage, words in self.image.banks.items():
            for address, word in words.items():
                writes.append(("ext", stage - 2, address, word))
        for write in writes:
            await self.write(*write)
        self.log.info(
            "cycle %d: %d /64s, %d anchor words and %d extension nodes written, %d result pointers",
            self.cycle, len(self.groups), len(writes) - sum(len(words) for words in self.image.banks.values()),
            sum(len(words) for words in self.image.banks.values()), self.image.next_result,
        )

    async def write(self, kind, port, address, data):
        """One write, offered until the port takes it"""
        dut = self.dut
        while True:
            await self.step(settle=True)
            if kind == "way" and int(dut.way_req_ready.value) >> port & 1:
                dut.way_req_valid.value = 1 << port
                dut.way_req_addr.value = address << (port * max(1, (self.figures["buckets"] - 1).bit_length()))
                dut.way_req_data.value = data << (port * model.SLOTS * self.layout.entry_bits)
                break
            if kind == "stash" and int(dut.stash_req_ready.value):
                dut.stash_req_valid.value = 1
                dut.stash_req_addr.value = address
                dut.stash_req_data.value = data
                break
            if kind == "ext" and int(dut.ext_req_ready.value) >> port & 1:
                width = max(1, (self.figures["ext_depth"] - 1).bit_length())
                dut.ext_req_valid.value = 1 << port
                dut.ext_req_addr.value = address << (port * width)
                dut.ext_req_data.value = data << (port * self.layout.node_bits)
                break
        await self.step()

    # Lookups

    def expect(self, family, vrf, address):
        """(inline route, result pointer, ecc) that the extension hands over"""
        if family != 1 or vrf >= self.figures["vrf_count"]:
            return None, None, False
        upper = address >> 64
        prefixes = self.groups.get((vrf, upper))
        if prefixes is None:
            return None, None, False
        best = model.longest(prefixes, address & LOW_MASK)
        node = self.anchors[(vrf, upper)]
        if node is None:
            return (best[2] if best else None), None, False
        ecc = any(read in self.broken for read in self.image.path(node, address & LOW_MASK))
        return None, (self.image.pointers[((vrf, upper), *best[:2])] if best else None), ecc

    async def step(self, key=None, settle=False):
        """Check the hand-off due now, then drive one cycle's key"""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut
        dut.way_req_valid.value = 0
        dut.stash_req_valid.value = 0
        dut.ext_req_valid.value = 0
        self.check()
        self.errors["double"] += bin(int(dut.error_double.value)).count("1")

        dut.lookup_valid.value = int(key is not None)
        if key is not None:
            family, vrf, address = key
            dut.lookup_family.value = family
            dut.lookup_vrf.value = vrf
            dut.lookup_key.value = address
            self.expected.append((self.cycle + RESULT_READ_CYCLE, key, self.expect(*key)))
        self.drive_injection()
        if settle:
            await Timer(1, "ps")

    def check(self):
        dut = self.dut
        if not self.expected or self.expected[0][0] != self.cycle:
            return
        _, key, (route, pointer, ecc) = self.expected.popleft()
        where = f"cycle {self.cycle}: lookup {key[0]}/{key[1]}/{key[2]:#034x}"
        got_ecc = int(dut.ext_ecc_error.value)
        assert got_ecc == int(ecc), f"{where}: ecc_error {got_ecc}"
        if ecc:
            self.stats["ecc"] += 1
            return
        inline_hit = int(dut.ext_inline_hit.value)
        trie_hit = int(dut.ext_trie_hit.value)
        assert inline_hit == int(route is not None), f"{where}: inline_hit {inline_hit}"
        assert trie_hit == int(pointer is not None), f"{where}: trie_hit {trie_hit}"
        if route is not None:
            assert int(dut.ext_route.value) == route, f"{where}: route {int(dut.ext_route.value):#x}, expected {route:#x}"
        if pointer is not None:
            got = int(dut.ext_result_ptr.value)
            assert got == pointer, f"{where}: result pointer {got}, expected {pointer}"
        self.stats["inline"] += inline_hit
        self.stats["trie"] += trie_hit
        self.stats["lookups"] += 1

    def drive_injection(self):
        dut = self.dut
        if int(dut.inject_done.value):
            self.injection = None
            self.last_inject_done = self.cycle
            return
        injection = self.injection if self.cycle > self.last_inject_done + 1 else None
        dut.inject_valid.value = int(injection is not None)
        if injection is not None:
            dut.inject_flip_count.value = 2
            dut.inject_table.value = injection["table"]
            dut.inject_addr.value = injection["address"]

    def random_key(self):
        """A key under one of the /64s, mostly inside one of its prefixes"""
        rng = self.rng
        (vrf, upper), prefixes = rng.choice(list(self.groups.items()))
        low, length, _ = rng.choice(prefixes)
        address = (upper << 64) | low | (rng.getrandbits(128 - length) if length < 128 else 0)
        roll = rng.random()
        if roll < 0.15:
            address ^= 1 << rng.randrange(64)
        elif roll < 0.2:
            return (0, vrf, address)
        elif roll < 0.25:
            return (1, rng.randrange(self.figures["vrf_count"], 1 << model.VRF_BITS), address)
        elif roll < 0.3:
            address ^= 1 << rng.randrange(64, 128)
        return (1, vrf, address)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step(self.random_key() if self.rng.random() < LOAD else None)

    async def drain(self):
        while self.expected:
            await self.step()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_long_prefixes(dut):
    """Inline and trie /64s give the longest long prefix at the result read, and a broken node traps"""
    bench = ExtensionBench(dut, 31)
    await bench.start()
    bench.make_groups(14)
    await bench.load()
    await bench.run(4000)
    await bench.drain()
    bench.log.info("long prefixes: %s", dict(bench.stats))
    assert bench.stats["inline"] > 300 and bench.stats["trie"] > 1000

    # Break extension nodes on the paths, one at a time, and repair each with its own word
    nodes = [(stage, address) for stage, words in bench.image.banks.items() for address in words]
    for stage, address in bench.rng.sample(nodes, 4):
        bench.injection = {"table": model.FIRST_EXT_TABLE + stage - 2, "address": address}
        bench.broken.add((stage, address))
        while bench.injection is not None:
            await bench.step()
        await bench.run(600)
        await bench.drain()
        bench.broken.discard((stage, address))
        await bench.write("ext", stage - 2, address, bench.image.banks[stage][address])
        await bench.run(200)
        await bench.drain()
    bench.log.info("long prefixes with broken nodes: %s, error events %s", dict(bench.stats), dict(bench.errors))
    assert bench.stats["ecc"] > 20 and bench.errors["double"] > 0


def test_extension(monkeypatch):
    monkeypatch.setenv("APL_BUILD", "small")
    apl_sim.run(
        "apl_extension_tb",
        "test_extension",
        sources=["dv/tests/unit/ext/apl_extension_tb.sv"],
        seed=29,
        name="ext/extension_small",
    )
