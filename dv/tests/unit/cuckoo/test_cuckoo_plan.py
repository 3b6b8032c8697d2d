"""Cuckoo placement planner against the placement model"""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path[:0] = [str(HERE), str(REPO / "dv")]

import apl_sim  # noqa: E402
from cuckoo_model import MAX_MOVES, SLOTS, CuckooTables, execute, plan  # noqa: E402

BUCKET_W = 4
BUCKETS = 1 << BUCKET_W
PLAN_CYCLES = 400


class PlanBench:
    """Serves the planner's bucket reads from a model table with random stalls and latency"""

    def __init__(self, dut, tables, seed):
        self.dut = dut
        self.tables = tables
        self.rng = random.Random(seed)
        self.reads = []

    async def reset(self):
        dut = self.dut
        dut.start_valid.value = 0
        dut.start_chain.value = 0
        dut.start_home0.value = 0
        dut.start_home1.value = 0
        dut.read_ready.value = 0
        dut.rsp_valid.value = 0
        dut.rsp_error.value = 0
        dut.rsp_used.value = 0
        dut.rsp_other_home.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def answer(self, table, bucket):
        used, other = self.tables.contents(table, bucket)
        used_bits = sum(1 << slot for slot, flag in enumerate(used) if flag)
        other_bits = sum(home << (BUCKET_W * slot) for slot, home in enumerate(other))
        return used_bits, other_bits, (table, bucket) in self.tables.broken

    async def run(self, home0, home1, chain):
        """Start one plan and serve its reads until it reports"""
        dut = self.dut
        self.reads = []
        pending = []
        await FallingEdge(dut.clk)
        dut.start_valid.value = 1
        dut.start_chain.value = int(chain)
        dut.start_home0.value = home0
        dut.start_home1.value = home1
        await RisingEdge(dut.clk)
        assert dut.start_ready.value == 1
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0

        for cycle in range(PLAN_CYCLES):
            # Drive this cycle's read stall and response
            dut.read_ready.value = int(self.rng.random() < 0.6)
            dut.rsp_valid.value = 0
            if pending and pending[0][0] <= cycle:
                _, used, other, error = pending.pop(0)
                dut.rsp_valid.value = 1
                dut.rsp_used.value = used
                dut.rsp_other_home.value = other
                dut.rsp_error.value = int(error)
            await RisingEdge(dut.clk)

            # Queue the answer to an accepted read
            if dut.read_valid.value == 1 and dut.read_ready.value == 1:
                table = int(dut.read_table.value)
                bucket = int(dut.read_bucket.value)
                self.reads.append((table, bucket))
                due = max(cycle + self.rng.randint(1, 4), pending[-1][0] + 1 if pending else 0)
                pending.append((due, *self.answer(table, bucket)))
            if dut.done.value == 1:
                assert not pending, "plan reported with reads unanswered"
                await FallingEdge(dut.clk)
                dut.rsp_valid.value = 0
                return self.outcome()
            await FallingEdge(dut.clk)
        raise AssertionError(f"no plan within {PLAN_CYCLES} cycles")

    def outcome(self):
        dut = self.dut
        if dut.plan_error.value == 1:
            return ("error",)
        if dut.plan_found.value == 0:
            return ("fail",)
        moves = int(dut.plan_moves.value)
        tables = int(dut.plan_table.value)
        buckets = int(dut.plan_bucket.value)
        slots = int(dut.plan_slot.value)
        positions = []
        for index in range(moves + 1):
            positions.append(
                (
                    tables >> index & 1,
                    buckets >> (BUCKET_W * index) & (BUCKETS - 1),
                    slots >> (2 * index) & (SLOTS - 1),
                )
            )
        return ("found", moves, positions)


async def start(dut, tables, seed=1):
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    bench = PlanBench(dut, tables, seed)
    await bench.reset()
    return bench


async def check(bench, home0, home1, chain, expect_kind=None, expect_moves=None):
    expected = plan(bench.tables, home0, home1, chain)
    seen = await bench.run(home0, home1, chain)
    assert seen == expected, f"h0 {home0} h1 {home1} chain {chain}: expected {expected}, seen {seen}"
    if expect_kind is not None:
        assert seen[0] == expect_kind, f"expected a {expect_kind} outcome, seen {seen}"
    if expect_moves is not None:
        assert seen[1] == expect_moves, f"expected {expect_moves} moves, seen {seen}"
    return seen


def full_chain(tables, length, start_table=0, start_bucket=0, free_end=True):
    """Fill buckets so that a chain from start_bucket has exactly length moves"""
    table, bucket = start_table, start_bucket
    path = []
    for moves in range(1, length + 1):
        other = (bucket + moves) % BUCKETS if table == 0 else (bucket + 2 * moves + 1) % BUCKETS
        homes = [other] * SLOTS
        tables.fill(table, bucket, homes)
        path.append((table, bucket))
        table, bucket = 1 - table, other
    if not free_end:
        tables.fill(table, bucket, [bucket] * SLOTS)
    return path


@cocotb.test()
async def plan_free_slots(dut):
    tables = CuckooTables(BUCKETS)
    bench = await start(dut, tables)

    # Take the lowest free slot of an empty h0
    await check(bench, 3, 5, chain=False, expect_kind="found", expect_moves=0)

    # Skip used slots of h0
    tables.place("a", (3, 5), 0, 0)
    tables.place("b", (3, 6), 0, 2)
    seen = await check(bench, 3, 5, chain=True, expect_kind="found")
    assert seen[2] == [(0, 3, 1)]

    # Fall back to h1 when h0 is full
    tables.place("c", (3, 7), 0, 1)
    tables.place("d", (3, 8), 0, 3)
    tables.place("e", (9, 5), 1, 0)
    seen = await check(bench, 3, 5, chain=False, expect_kind="found")
    assert seen[2] == [(1, 5, 1)]
    bench.dut._log.info("free slots in h0 and h1 match the model")


@cocotb.test()
async def plan_free_only_fails(dut):
    tables = CuckooTables(BUCKETS)
    tables.fill(0, 2, [4, 4, 4, 4])
    tables.fill(1, 6, [1, 1, 1, 1])
    bench = await start(dut, tables)

    # Report failure without a chain read in free-slot mode
    await check(bench, 2, 6, chain=False, expect_kind="fail")
    assert bench.reads == [(0, 2), (1, 6)], f"reads {bench.reads}"

    # Find a one-move chain in chain mode
    await check(bench, 2, 6, chain=True, expect_kind="found", expect_moves=1)
    bench.dut._log.info("free-slot mode stops after the probe, chain mode moves one victim")


@cocotb.test()
async def plan_chain_lengths(dut):
    for length in range(1, MAX_MOVES + 1):
        tables = CuckooTables(BUCKETS)
        full_chain(tables, length)
        tables.fill(1, 15, [15] * SLOTS)
        if length == 1:
            bench = await start(dut, tables, seed=length)
        else:
            bench.tables = tables
        seen = await check(bench, 0, 15, chain=True, expect_kind="found", expect_moves=length)
        execute(tables, "new", (0, 15), seen[2])
        bench.dut._log.info(f"chain of {length} moves matches the model and executes")


@cocotb.test()
async def plan_chain_bound(dut):
    tables = CuckooTables(BUCKETS)

    # Need nine moves from h0, and send the chain from h1 into the same path
    full_chain(tables, MAX_MOVES + 1, free_end=False)
    tables.fill(1, 15, [0] * SLOTS)
    bench = await start(dut, tables)
    await check(bench, 0, 15, chain=True, expect_kind="fail")
    assert len(bench.reads) == 2 + 2 * MAX_MOVES, f"reads {bench.reads}"
    bench.dut._log.info(f"chain past {MAX_MOVES} moves fails after {len(bench.reads)} reads")


@cocotb.test()
async def plan_repeated_victim(dut):
    tables = CuckooTables(BUCKETS)

    # Bounce between h0 of table 0 and bucket 4 of table 1 until slot 0 of h0 comes round again
    tables.fill(0, 1, [4] * SLOTS)
    tables.fill(1, 4, [1] * SLOTS)
    tables.fill(1, 9, [1] * SLOTS)
    bench = await start(dut, tables)
    await check(bench, 1, 9, chain=True, expect_kind="fail")
    bench.dut._log.info(f"repeated victim slot ends the search after {len(bench.reads)} reads")


@cocotb.test()
async def plan_second_direction(dut):
    tables = CuckooTables(BUCKETS)

    # Close the chain from h0 on itself, leave a free slot one move from h1
    tables.fill(0, 1, [4] * SLOTS)
    tables.fill(1, 4, [1] * SLOTS)
    tables.fill(1, 9, [12] * SLOTS)
    tables.place("x", (12, 3), 0, 0)
    seen = await check(
        await start(dut, tables), 1, 9, chain=True, expect_kind="found", expect_moves=1
    )
    assert seen[2][0] == (1, 9, 0) and seen[2][1] == (0, 12, 1), f"positions {seen[2]}"
    dut._log.info("search from h1 succeeds after the chain from h0 fails")


@cocotb.test()
async def plan_read_errors(dut):
    tables = CuckooTables(BUCKETS)
    full_chain(tables, 3)
    tables.fill(1, 15, [15] * SLOTS)
    bench = await start(dut, tables)

    # Report an error in h1 even when h0 has room
    tables.broken = {(1, 7)}
    await check(bench, 6, 7, chain=False, expect_kind="error")

    # Report an error found along the chain
    tables.broken = {(0, 6)}
    await check(bench, 0, 15, chain=True, expect_kind="error")
    tables.broken = set()
    await check(bench, 0, 15, chain=True, expect_kind="found", expect_moves=3)
    dut._log.info("uncorrectable buckets end the plan with an error")


@cocotb.test()
async def plan_random_tables(dut):
    rng = random.Random(0xC0C)
    tables = CuckooTables(BUCKETS)
    bench = await start(dut, tables, seed=7)
    counts = {"found": 0, "fail": 0, "error": 0}
    longest = 0
    for number in range(300):
        # Refill the tables to a random load
        if number % 30 == 0:
            tables = CuckooTables(BUCKETS)
            bench.tables = tables
            load = rng.choice([0.6, 0.85, 0.95, 1.0])
            serial = 0
            for table in (0, 1):
                for bucket in range(BUCKETS):
                    for slot in range(SLOTS):
                        if rng.random() < load:
                            homes = [rng.randrange(BUCKETS), rng.randrange(BUCKETS)]
                            homes[table] = bucket
                            tables.place(f"r{serial}", tuple(homes), table, slot)
                            serial += 1
        tables.broken = {(rng.randrange(2), rng.randrange(BUCKETS))} if rng.random() < 0.05 else set()
        home0, home1 = rng.randrange(BUCKETS), rng.randrange(BUCKETS)
        chain = rng.random() < 0.8
        seen = await check(bench, home0, home1, chain)
        counts[seen[0]] += 1
        if seen[0] == "found":
            longest = max(longest, seen[1])
            execute(tables, f"n{number}", (home0, home1), seen[2])
    dut._log.info(f"300 random plans match the model: {counts}, longest chain {longest}")
    assert counts["found"] and counts["fail"] and longest >= 3


def test_cuckoo_plan():
    apl_sim.run(
        "apl_cuckoo_plan",
        "test_cuckoo_plan",
        parameters={"BUCKET_W": BUCKET_W},
        name="cuckoo_plan",
    )
