"""Error injection through two levels of fan-out to banks picked by table id"""

import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[2] / "model")]

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402

import apl_sim  # noqa: E402
import secded  # noqa: E402
from test_table_bank import CLOCK_NS, RamBackdoor, lane_layout  # noqa: E402

TABLE_ROOT, TABLE_SHORT_A, TABLE_NODE14 = 0, 1, 16
TABLE_HOST_WAY0, TABLE_NEXT_HOP = 18, 22

# Table id, depth and data width of each bank in the harness
BANKS = [(TABLE_SHORT_A, 16, 20), (TABLE_NODE14, 64, 66), (TABLE_NEXT_HOP, 32, 140)]
WAIT_LIMIT = 50

# Cycles from the first request cycle to owned, and to done for a request no bank owns, at the
# harness port: a request flop in each of the two fan-outs on the way down, the bank's claim flop,
# and an answer flop in each fan-out on the way up
ANSWER_CYCLES = 5


class TreeBench:
    """Drives one injection at a time and models the flipped bits of every bank"""

    def __init__(self, dut, seed):
        self.dut = dut
        self.log = dut._log
        self.random = random.Random(seed)
        self.cycle = 0
        self.layouts = [lane_layout(width, secded.LANE_WIDTH) for _, _, width in BANKS]
        self.flipped = {}
        self.backdoors = []

    async def start(self):
        dut = self.dut

        dut.rst_n.value = 0
        self.drive(None)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for index, (table, depth, width) in enumerate(BANKS):
            block = dut.gen_bank[index]
            bank = block.gen_first.u_bank if index < 2 else block.gen_second.u_bank
            self.backdoors.append(RamBackdoor(bank.u_ram))
            self.log.info("bank %d: table %d, %d words of %d data bits in %d lane(s)", index, table,
                          depth, width, len(self.layouts[index]))
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.reset_held.value = 0
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        low = 0
        while True:
            await self.step(None)
            if int(dut.init_done.value) == (1 << len(BANKS)) - 1:
                break
            low += 1
        self.log.info("init done after %d cycles", low)

    def drive(self, request):
        dut = self.dut
        dut.inject_valid.value = int(request is not None)
        table, allocator, addr, lane, count = request or (0, 0, 0, 0, 0)
        dut.inject_table.value = table
        dut.inject_allocator.value = allocator
        dut.inject_addr.value = addr
        dut.inject_lane.value = lane
        dut.inject_flip_count.value = count

    async def step(self, request):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.drive(request)
        await ReadOnly()

    def owner(self, table, allocator, addr, lane):
        """Bank that holds the word, or None"""
        for index, (bank_table, depth, _) in enumerate(BANKS):
            if (table == bank_table and not allocator and addr < depth
                    and lane < len(self.layouts[index])):
                return index
        return None

    async def inject(self, table, allocator, addr, lane, count, hold=0):
        """Run one request to done, hold it for hold more cycles, and return (cycles waited, skipped)"""
        dut = self.dut
        request = (table, allocator, addr, lane, count)
        owner = self.owner(table, allocator, addr, lane)
        waited = 0
        while True:
            await self.step(request)
            owned = int(dut.inject_owned.value)
            if waited >= ANSWER_CYCLES:
                assert owned == int(owner is not None), f"owned {owned} for {request}, owner {owner}"
            if int(dut.inject_done.value):
                break
            waited += 1
            assert waited < WAIT_LIMIT, f"watchdog: {request} not done in {WAIT_LIMIT} cycles"
        skipped = int(dut.inject_skipped.value)
        assert skipped == int(owner is None), f"{request} skipped {skipped}, owner {owner}"

        # Keep the request past done if asked, then drop it for a cycle and see done stay low
        for _ in range(hold):
            await self.step(request)
            assert not int(dut.inject_done.value), f"{request} done again while held"
        await self.step(None)
        assert not int(dut.inject_done.value), "done longer than one cycle"
        if owner is not None:
            base = self.layouts[owner][lane].start
            key = (owner, addr)
            self.flipped[key] = self.flipped.get(key, 0) ^ (((1 << count) - 1) << base)
        return waited, bool(skipped)

    def check_words(self, addr):
        """Compare one address of every bank with the model, zero data with the flipped bits"""
        for index, (_, depth, _) in enumerate(BANKS):
            word = addr % depth
            code_width = self.layouts[index][-1].stop
            raw = self.backdoors[index].peek(word, code_width)
            expected = self.flipped.get((index, word), 0)
            assert raw == expected, f"bank {index} word {word} holds {raw:#x}, model {expected:#x}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_inject_tree(dut):
    """Each injection reaches only the bank of its table id; requests no bank owns finish at once"""
    bench = TreeBench(dut, seed=103)
    await bench.start()

    # Random injections into the three banks
    waits = []
    for trial in range(60):
        index = bench.random.randrange(len(BANKS))
        table, depth, _ = BANKS[index]
        addr = bench.random.randrange(depth)
        lane = bench.random.randrange(len(bench.layouts[index]))
        count = bench.random.choice((1, 2))
        waited, _ = await bench.inject(table, 0, addr, lane, count)
        waits.append(waited)
        bench.check_words(addr)
        if trial % 20 == 19:
            bench.log.info("tree: %d injections done, each in %d to %d cycles", trial + 1,
                           min(waits), max(waits))

    # Requests that no bank owns
    unowned = [
        (TABLE_HOST_WAY0, 0, 3, 0, "a table this build lacks"),
        (TABLE_ROOT, 0, 3, 0, "a table no unit here holds"),
        (TABLE_NODE14, 1, 3, 0, "an allocator id"),
        (TABLE_SHORT_A, 0, 20, 0, "an address past the depth of the first bank"),
        (TABLE_SHORT_A, 0, 3, 1, "a second lane of a one-lane bank"),
    ]
    for table, allocator, addr, lane, what in unowned:
        waited, skipped = await bench.inject(table, allocator, addr, lane, 2)
        assert waited == ANSWER_CYCLES and skipped, f"{what}: done after {waited}"
        bench.check_words(addr)
        bench.log.info("tree: %s skipped %d cycles after the request", what, waited)

    # Requests held well past done flip their word once
    for index, (table, depth, _) in enumerate(BANKS):
        addr = bench.random.randrange(depth)
        waited, skipped = await bench.inject(table, 0, addr, 0, 1, hold=20)
        assert not skipped
        for _ in range(8):
            await bench.step(None)
        bench.check_words(addr)
        bench.log.info("tree: bank %d flipped once for a request held 20 cycles past done", index)

    # The last lane of the two-lane bank is owned
    waited, skipped = await bench.inject(TABLE_NEXT_HOP, 0, 3, 1, 2)
    assert not skipped
    bench.check_words(3)
    bench.log.info("tree: %d injections, every word of the three banks matches the model",
                   len(waits) + 1)


def test_inject_fanout():
    apl_sim.run(
        "apl_inject_tree_harness",
        "test_inject_tree",
        sources=["dv/tests/unit/bank/apl_inject_tree_harness.sv"],
        seed=103,
        name="inject_tree",
    )
