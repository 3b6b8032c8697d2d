"""One extension stage with its own bank, against a model of the table step"""

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "walk"), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge, Timer  # noqa: E402

import anchor_model  # noqa: E402
import apl_sim  # noqa: E402
import trie_image as trie  # noqa: E402
from walk_bench import CLOCK_NS, OFFSET_BITS, STEP_CYCLES, TOKEN, context_struct  # noqa: E402

MAINT_READ, MAINT_WRITE, MAINT_STAGE = 0, 1, 2
ECC_CLEAN, ECC_CORRECTED, ECC_UNCORRECTABLE = 0, 1, 2
LAST_STAGE = 16
LOAD = 0.83


def ext_table(stage):
    return anchor_model.FIRST_EXT_TABLE + stage - 2


class ExtStageModel:
    """Step of extension stage k on nibble k - 1 of the low 64 address bits"""

    def __init__(self, stage, geometry):
        self.stage = stage
        self.geometry = geometry
        self.node_mask = (1 << geometry.node_ptr_width) - 1

    def step(self, context, read, word, double_error):
        """Return (context out, next node valid, next node address)"""
        out = dict(context)
        if not read:
            return out, False, None
        if double_error:
            out["ecc_error"] = 1
            return out, False, None
        internal, external, child_base, result_base = self.geometry.split_node(word)
        value = (context["key"] >> (60 - 4 * (self.stage - 1))) & 0xF
        below = trie.popcount_below(external, value)
        external_hit = (external >> value) & 1
        last = self.stage == LAST_STAGE
        offset = None
        for level in reversed(range(trie.STRIDE)):
            position = trie.internal_position(level, value)
            if (internal >> position) & 1:
                offset = trie.popcount_below(internal, position)
                break
        if last and external_hit:
            offset = bin(internal).count("1") + below
        if offset is not None:
            out["best_valid"] = 1
            out["best_base"] = result_base
            out["best_offset"] = offset
        if external_hit and not last:
            return out, True, (child_base + below) & self.node_mask
        return out, False, None


class ExtStageBench:
    def __init__(self, dut, stage, seed):
        self.dut = dut
        self.log = dut._log
        self.stage = stage
        self.build = os.environ.get("APL_BUILD", "small")
        self.geometry = trie.BUILDS[self.build]
        self.depth = anchor_model.BUILDS[self.build]["ext_depth"]
        self.rng = random.Random(seed)
        self.model = ExtStageModel(stage, self.geometry)
        self.context = context_struct(self.geometry)
        self.table_id = ext_table(stage)
        self.words = {}
        self.uncorrectable = set()
        self.staged = None
        self.cycle = 0
        self.in_flight = deque()
        self.requests = deque()
        self.answers = deque()
        self.errors = []
        self.injection = None
        self.inject_answers = []
        self.last_inject_done = -10
        self.stats = Counter()
        self.planned = None

    def drive_idle(self):
        dut = self.dut
        for name in (
            "context_in", "node_valid_in", "node_addr_in", "slot_reserve", "req_valid", "req_op",
            "req_addr", "req_data",
            "inject_valid", "inject_flip_count", "inject_table", "inject_addr",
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
        self.planned = None
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1
        self.words = {}
        self.uncorrectable = set()
        self.staged = None
        self.in_flight.clear()
        self.requests.clear()
        self.answers.clear()
        self.injection = None
        start = self.cycle
        while True:
            await self.step()
            if int(self.dut.init_done.value):
                break
        assert self.cycle - start >= self.depth, "init finished before every word was written"

    def random_node(self):
        rng = self.rng
        density = rng.choice((0.2, 0.5, 0.8))
        internal = sum(1 << bit for bit in range(trie.INTERNAL_BITS) if rng.random() < density)
        external = sum(1 << bit for bit in range(trie.EXTERNAL_BITS) if rng.random() < density)
        return self.geometry.node_word(
            internal, external, rng.randrange(self.depth), rng.getrandbits(self.geometry.result_ptr_width)
        )

    def random_slot(self, read_share=0.7):
        """Context, read and address of one slot: a lookup, a token or a bubble"""
        rng = self.rng
        if rng.random() < LOAD:
            return self.lookup_context(), rng.random() < read_share, rng.randrange(self.depth)
        # Send tokens of other tables, because the bank's own token comes only over a staged word
        if rng.random() < 0.3:
            table_id = rng.choice((self.table_id - 1, self.table_id + 1, anchor_model.TABLE_WAY0))
            return self.token_slot(table_id), False, 0
        return {name: 0 for name, _ in self.context.fields}, False, 0

    def lookup_context(self):
        rng = self.rng
        return dict(
            valid=1,
            epoch=0,
            tag=0,
            family=1,
            key=rng.getrandbits(64),
            flow_hash=0,
            bad_vrf=0,
            best_valid=rng.getrandbits(1),
            best_base=rng.getrandbits(self.geometry.result_ptr_width),
            best_offset=rng.getrandbits(OFFSET_BITS),
            ecc_error=int(rng.random() < 0.05),
            token=0,
        )

    def token_slot(self, table_id):
        context = {name: 0 for name, _ in self.context.fields}
        context["token"] = TOKEN.pack(valid=1, table_id=table_id, epoch_advance=0)
        return context

    def uses_slot(self, slot):
        """The slot reads this stage's bank or commits its table"""
        if slot is None:
            return False
        context, read, _ = slot
        token = TOKEN.unpack(context["token"])
        return bool(read or (token["valid"] and token["table_id"] == self.table_id))

    async def step(self, slot=None):
        """Plan the next cycle's slot = (context, read, address) or a bubble, and drive the last one"""
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        dut = self.dut

        # Reserve the planned slot a cycle ahead, as the stage before does
        slot, self.planned = self.planned, slot
        dut.slot_reserve.value = int(self.uses_slot(self.planned))
        if len(self.in_flight) == STEP_CYCLES:
            self.check(*self.in_flight.popleft())
        self.collect()

        context, read, address = slot or ({name: 0 for name, _ in self.context.fields}, False, 0)
        dut.context_in.value = self.context.pack(**context)
        dut.node_valid_in.value = int(read)
        dut.node_addr_in.value = address
        token = TOKEN.unpack(context["token"])
        commit = token["valid"] and token["table_id"] == self.table_id
        word = self.words.get(address, 0) if read else None
        double = read and address in self.uncorrectable
        if commit and self.staged is not None:
            staged_address, staged_word = self.staged
            self.words[staged_address] = staged_word
            self.uncorrectable.discard(staged_address)
            self.staged = None
            self.stats["commits"] += 1
        self.in_flight.append((context, read, word, double))

        # Check the slot once the inputs have settled, then offer a request in a free slot
        await Timer(1, "ps")
        assert int(dut.slot_read.value) == int(read), f"cycle {self.cycle}: slot read"
        assert int(dut.slot_commit.value) == int(commit), f"cycle {self.cycle}: slot commit"
        dut.req_valid.value = 0
        if self.requests and int(dut.req_ready.value):
            record = self.requests.popleft()
            dut.req_valid.value = 1
            dut.req_op.value = record["op"]
            dut.req_addr.value = record["address"]
            dut.req_data.value = record["data"]
            self.answers.append(record)
            if record["op"] == MAINT_WRITE:
                self.words[record["address"]] = record["data"]
                self.uncorrectable.discard(record["address"])
            elif record["op"] == MAINT_STAGE:
                self.staged = (record["address"], record["data"])
        self.drive_injection()

    def check(self, context, read, word, double):
        dut = self.dut
        expected, child_valid, child = self.model.step(context, read, word, double)
        actual = self.context.unpack(int(dut.context_out.value))
        where = f"cycle {self.cycle}"
        assert actual["valid"] == expected["valid"], f"{where}: valid"
        assert actual["token"] == expected["token"], f"{where}: token"
        if expected["valid"]:
            for name in ("key", "best_valid", "ecc_error"):
                assert actual[name] == expected[name], f"{where}: {name} {actual[name]:#x}, expected {expected[name]:#x}"
            if expected["best_valid"]:
                for name in ("best_base", "best_offset"):
                    assert actual[name] == expected[name], f"{where}: {name} {actual[name]}"
            self.stats["checked"] += 1
        assert int(dut.node_valid_out.value) == int(child_valid), f"{where}: node valid"
        if child_valid:
            assert int(dut.node_addr_out.value) == child, f"{where}: child {int(dut.node_addr_out.value)}, expected {child}"
            self.stats["children"] += 1
        self.stats["reads"] += int(read)
        self.stats["ecc"] += int(read and double)
        self.stats["matches"] += int(read and not double and expected["best_valid"] and (expected["best_base"], expected["best_offset"]) != (context["best_base"], context["best_offset"]))

    def collect(self):
        dut = self.dut
        if int(dut.rsp_valid.value):
            assert self.answers, f"cycle {self.cycle}: answer with no request"
            record = self.answers.popleft()
            assert int(dut.rsp_op.value) == record["op"], f"cycle {self.cycle}: answer op"
            record["answer"] = (int(dut.rsp_data.value), int(dut.rsp_ecc.value))
        if int(dut.error_valid.value):
            self.errors.append((int(dut.error_double.value), int(dut.error_addr.value)))

    def drive_injection(self):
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
            dut.inject_table.value = injection["table"]
            dut.inject_addr.value = injection["address"]

    def maint(self, op, address, data=0):
        record = {"op": op, "address": address, "data": data, "answer": None}
        self.requests.append(record)
        return record

    async def run(self, cycles, read_share=0.7):
        for _ in range(cycles):
            await self.step(self.random_slot(read_share))

    async def settle(self, limit=5000):
        for _ in range(limit):
            if not self.requests and not self.answers and self.injection is None:
                break
            await self.step(self.random_slot())
        else:
            raise AssertionError(f"cycle {self.cycle}: requests still open")
        for _ in range(STEP_CYCLES + 1):
            await self.step()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_ext_stage(dut):
    """Node steps on the stage's nibble, token commits, a double-bit error and a reset in mid-traffic"""
    stage = int(os.environ["APL_EXT_STAGE"])
    bench = ExtStageBench(dut, stage, 3000 + stage)
    await bench.start()

    # Fill the bank through the maintenance port under traffic
    for address in range(bench.depth):
        bench.maint(MAINT_WRITE, address, bench.random_node())
    await bench.settle()
    await bench.run(3000)
    bench.log.info("stage %d: %s after the fill", stage, dict(bench.stats))

    # Stage words and commit them with tokens between lookups
    for _ in range(20):
        address = bench.rng.randrange(bench.depth)
        record = bench.maint(MAINT_STAGE, address, bench.random_node())
        while record["answer"] is None:
            await bench.step(bench.random_slot())
        for _ in range(bench.rng.randrange(4)):
            await bench.step((bench.lookup_context(), True, address))
        await bench.step((bench.token_slot(bench.table_id), False, 0))
        for _ in range(12):
            context, read, other = bench.random_slot()
            await bench.step((context, True, address) if context["valid"] else (context, read, other))

    # Break one word with a double-bit error, read it, and repair it
    for count in (2, 1, 2):
        address = bench.rng.randrange(bench.depth)
        bench.injection = {"table": bench.table_id, "address": address, "count": count}
        if count == 2:
            bench.uncorrectable.add(address)
        while bench.injection is not None:
            await bench.step()
        assert not bench.inject_answers[-1], "injection skipped"
        before = len(bench.errors)
        for _ in range(20):
            await bench.step((bench.lookup_context(), True, address))
        await bench.settle()
        assert (int(count == 2), address) in bench.errors[before:], f"no error event at {address}"
        bench.maint(MAINT_WRITE, address, bench.words.get(address, 0))
        await bench.settle()

    # Reset in mid-traffic; the init sweep empties the bank
    await bench.run(50)
    await bench.reset(cycles=2)
    await bench.run(500)
    bench.log.info("stage %d: %s", stage, dict(bench.stats))
    stats = bench.stats
    assert stats["checked"] > 3000 and stats["ecc"] >= 20 and stats["commits"] >= 20
    assert stats["matches"] > 300
    assert stats["children"] > 300 if stage < LAST_STAGE else stats["children"] == 0


@pytest.mark.parametrize("stage", [2, 9, 16])
def test_ext_stage_small(stage, monkeypatch):
    monkeypatch.setenv("APL_BUILD", "small")
    monkeypatch.setenv("APL_EXT_STAGE", str(stage))
    apl_sim.run(
        "apl_ext_stage_tb",
        "test_ext_stage",
        sources=["dv/tests/unit/ext/apl_ext_stage_tb.sv"],
        parameters={"STAGE": stage},
        seed=stage,
        name=f"ext/stage{stage}_small",
    )
