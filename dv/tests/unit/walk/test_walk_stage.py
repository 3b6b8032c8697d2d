"""One walk stage against a model of the table step"""

import os
import random
import sys
from collections import deque
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402

import apl_sim  # noqa: E402
import trie_image as trie  # noqa: E402
from walk_bench import OFFSET_BITS, STEP_CYCLES, TOKEN, context_struct, start_clock  # noqa: E402

CYCLES = 6000
WATCHDOG_CYCLES = CYCLES + 100


class StageModel:
    """One table step of stage s, written from the trie layout"""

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
        value = trie.nibble(context["key"] << 64, self.stage + 1)
        below = trie.popcount_below(external, value)
        external_hit = (external >> value) & 1
        last = self.stage >= trie.LAST_STAGE[context["family"]]

        # Longest internal match, beaten by a full-length match at the last stage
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


def random_node(rng, geometry):
    density = rng.choice((0.1, 0.5, 0.9))
    internal = sum(1 << bit for bit in range(trie.INTERNAL_BITS) if rng.random() < density)
    external = sum(1 << bit for bit in range(trie.EXTERNAL_BITS) if rng.random() < density)
    return geometry.node_word(
        internal,
        external,
        rng.getrandbits(geometry.node_ptr_width),
        rng.getrandbits(geometry.result_ptr_width),
    )


class StageBench:
    def __init__(self, dut, stage, geometry, rng):
        self.dut = dut
        self.log = dut._log
        self.stage = stage
        self.geometry = geometry
        self.rng = rng
        self.model = StageModel(stage, geometry)
        self.context = context_struct(geometry)
        self.bank_mask = (1 << trie.width_of(geometry.node_depth[stage - 1])) - 1
        self.table_id = trie.node_table(stage)
        self.cycle = 0
        self.in_flight = deque()
        self.stats = dict(lookups=0, reads=0, best=0, children=0, ecc=0, commits=0, checked=0)

    def random_slot(self):
        """Context, node valid and node address for one cycle 2s"""
        rng = self.rng
        if rng.random() < 0.8:
            context = dict(
                valid=1,
                epoch=rng.getrandbits(2),
                tag=rng.getrandbits(16),
                family=rng.getrandbits(1),
                key=rng.getrandbits(64),
                flow_hash=rng.getrandbits(16),
                bad_vrf=0,
                best_valid=rng.getrandbits(1),
                best_base=rng.getrandbits(self.geometry.result_ptr_width),
                best_offset=rng.getrandbits(OFFSET_BITS),
                ecc_error=int(rng.random() < 0.05),
                token=0,
            )
            read = rng.random() < 0.75
            return context, read, rng.getrandbits(self.geometry.node_ptr_width)

        # Send a token for this bank, a neighbour or the root, or leave a bubble
        context = {name: 0 for name, _ in self.context.fields}
        if rng.random() < 0.5:
            table_id = rng.choice((self.table_id, self.table_id - 1, self.table_id + 1, trie.TABLE_ROOT))
            context["token"] = TOKEN.pack(valid=1, table_id=table_id, epoch_advance=rng.getrandbits(1))
        return context, False, 0

    def drive(self, context, read, address):
        dut = self.dut
        dut.context_in.value = self.context.pack(**context)
        dut.node_valid_in.value = int(read)
        dut.node_addr_in.value = address
        dut.slot_data.value = random_node(self.rng, self.geometry)
        dut.slot_single_error.value = int(self.rng.random() < 0.05)
        dut.slot_double_error.value = int(self.rng.random() < 0.08)

    async def reset(self, cycles=3):
        dut = self.dut
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.rst_n.value = 0
            self.drive({name: 0 for name, _ in self.context.fields}, False, 0)
        self.in_flight.clear()

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog: stage test ran too long"
            dut.rst_n.value = 1
            context, read, address = self.random_slot()
            self.drive(context, read, address)
            await ReadOnly()
            self.check_slot(context, read, address)
            self.in_flight.append((context, read))
            if len(self.in_flight) > STEP_CYCLES:
                self.check_step(*self.in_flight.popleft())
            if self.cycle % 1000 == 0:
                self.log.info("cycle %d: %s", self.cycle, self.stats)

    def check_slot(self, context, read, address):
        dut = self.dut
        token = TOKEN.unpack(context["token"])
        commit = token["valid"] and token["table_id"] == self.table_id
        assert int(dut.slot_read.value) == int(read), f"cycle {self.cycle}: slot read wrong"
        assert int(dut.slot_commit.value) == int(commit), f"cycle {self.cycle}: slot commit wrong"
        if read:
            assert int(dut.slot_addr.value) == address & self.bank_mask, f"cycle {self.cycle}: address"
            self.stats["reads"] += 1
        self.stats["commits"] += commit
        self.stats["lookups"] += context["valid"]

    def check_step(self, context, read):
        """Compare cycle 2s+2 with the model, using the word the bank returns now"""
        dut = self.dut
        word = int(dut.slot_data.value)
        double_error = int(dut.slot_double_error.value)
        expected, child_valid, child = self.model.step(context, read, word, double_error)
        actual = self.context.unpack(int(dut.context_out.value))

        assert actual["valid"] == expected["valid"], f"cycle {self.cycle}: valid"
        assert actual["token"] == expected["token"] or not TOKEN.unpack(expected["token"])["valid"], (
            f"cycle {self.cycle}: token"
        )
        if expected["valid"]:
            for name in ("epoch", "tag", "family", "key", "flow_hash", "bad_vrf", "best_valid", "ecc_error"):
                assert actual[name] == expected[name], (
                    f"cycle {self.cycle}: {name} {actual[name]:#x}, expected {expected[name]:#x}"
                )
            if expected["best_valid"]:
                for name in ("best_base", "best_offset"):
                    assert actual[name] == expected[name], (
                        f"cycle {self.cycle}: {name} {actual[name]}, expected {expected[name]}"
                    )
            self.stats["checked"] += 1
        assert int(dut.node_valid_out.value) == int(child_valid), f"cycle {self.cycle}: node valid"
        if child_valid:
            assert int(dut.node_addr_out.value) == child, f"cycle {self.cycle}: child address"
            self.stats["children"] += 1
        best = ("best_base", "best_offset")
        changed = any(expected[name] != context[name] for name in best)
        self.stats["best"] += int(changed and expected["best_valid"])
        self.stats["ecc"] += int(read and double_error)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_stage_step(dut):
    stage = int(os.environ["APL_WALK_STAGE"])
    geometry = trie.BUILDS[os.environ["APL_BUILD"]]
    bench = StageBench(dut, stage, geometry, random.Random(1000 + stage))
    start_clock(dut)

    await bench.reset()
    await bench.run(CYCLES // 2)

    # Reset in mid-traffic and go on from the first cycle after it
    await bench.reset(cycles=2)
    await bench.run(CYCLES // 2)

    stats = bench.stats
    assert stats["checked"] > CYCLES // 2 and stats["ecc"] > 10
    assert stats["children"] > 100 if stage < trie.STAGES else stats["children"] == 0
    assert stats["commits"] > 50
    bench.log.info("stage %d: %s", stage, stats)


@pytest.mark.parametrize(
    "build, stage",
    [("default", 1), ("default", 6), ("default", 14), ("small", 6), ("scale16", 9)],
)
def test_walk_stage(build, stage, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    monkeypatch.setenv("APL_WALK_STAGE", str(stage))
    apl_sim.run(
        "apl_walk_stage_tb",
        "test_walk_stage",
        build=build,
        sources=["dv/tests/unit/walk/apl_walk_stage_tb.sv"],
        parameters={"STAGE": stage},
        seed=stage,
        name=f"walk_stage{stage}_{build}",
    )
