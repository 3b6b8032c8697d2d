"""Port range matcher tests"""

import random

import cocotb
import pytest

import apl_sim
from front_bench import RANGE_ENTRIES, RANGE_TABLES, FrontBench

PORT_MAX = 0xFFFF


def random_table(rng):
    """Unsorted boundaries with duplicates, invalid entries and both port extremes"""
    boundaries = [rng.randrange(PORT_MAX + 1) for _ in range(RANGE_ENTRIES)]
    for index in rng.sample(range(RANGE_ENTRIES), 12):
        boundaries[index] = rng.choice(boundaries)
    boundaries[rng.randrange(RANGE_ENTRIES)] = 0
    boundaries[rng.randrange(RANGE_ENTRIES)] = PORT_MAX
    table = []
    for boundary in boundaries:
        valid = int(rng.random() < 0.8)
        table.append((valid, boundary, rng.getrandbits(16) or 1))
    return table


def sorted_table(rng, count):
    """A table as software would write it: ascending boundaries from index 0"""
    boundaries = sorted(rng.sample(range(1, PORT_MAX), count))
    table = [(1, boundary, 1 << (index % 16)) for index, boundary in enumerate(boundaries)]
    return table + [(0, 0, 0)] * (RANGE_ENTRIES - count)


def probe_ports(*tables):
    """Ports on, just below and just above every boundary, plus both extremes"""
    ports = {0, 1, PORT_MAX - 1, PORT_MAX}
    for table in tables:
        for _, boundary, _ in table:
            for port in (boundary - 1, boundary, boundary + 1):
                if 0 <= port <= PORT_MAX:
                    ports.add(port)
    return sorted(ports)


def queue_table(bench, table_id, table):
    for index in bench.rng.sample(range(RANGE_ENTRIES), RANGE_ENTRIES):
        bench.writes.append((table_id, index, table[index]))


async def write_and_swap(bench, tables):
    """Write both shadow copies, wait for the writes, then swap each table"""
    for table_id, table in zip(RANGE_TABLES, tables):
        queue_table(bench, table_id, table)
    while bench.writes:
        await bench.step()
    for table_id in RANGE_TABLES:
        bench.request_token(table_id)
        await bench.wait_token()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_range_match(dut):
    bench = FrontBench(dut, random.Random(23))
    await bench.start()
    await bench.reset()
    await bench.wait_init()

    # Start from the empty tables left by reset
    bench.offer_rate = 0.9
    await bench.run(200)
    bench.report("empty tables", "acl_keys")

    # Check random tables, each probed on and around its boundaries
    for round_index in range(8):
        tables = [random_table(bench.rng), random_table(bench.rng)]
        if round_index == 0:
            tables = [sorted_table(bench.rng, 5), sorted_table(bench.rng, RANGE_ENTRIES)]
        await write_and_swap(bench, tables)
        bench.port_pool = probe_ports(*tables)
        await bench.run(600)
        bench.report(f"table pair {round_index}", "acl_keys", "swaps")

    # Writes and tokens of other tables must not reach the range tables
    for table in (3, 42, 63):
        bench.writes.extend((table, index, (1, 0, 0xFFFF)) for index in range(4))
    for table in (3, 42, 63):
        bench.request_token(table)
        await bench.wait_token()
    await bench.run(300)
    await bench.drain()
    bench.report("range match", "acl_keys", "swaps", "other_tokens", "keys_telling_tables_apart")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_range_swap_under_traffic(dut):
    bench = FrontBench(dut, random.Random(29))
    await bench.start()
    await bench.reset()
    await bench.wait_init()
    bench.offer_rate = 0.83
    bench.ready_rate = 0.9

    old_tables = [random_table(bench.rng), random_table(bench.rng)]
    await write_and_swap(bench, old_tables)

    for swap_index in range(12):
        new_tables = [random_table(bench.rng), random_table(bench.rng)]
        bench.port_pool = probe_ports(*old_tables, *new_tables)

        # Write the new tables under traffic; lookups keep seeing the old ones
        for table_id, table in zip(RANGE_TABLES, new_tables):
            queue_table(bench, table_id, table)
        while bench.writes:
            await bench.step()
        await bench.run(bench.rng.randrange(1, 40))

        # Swap one table at a time or both back to back
        order = list(RANGE_TABLES)
        bench.rng.shuffle(order)
        for table_id in order:
            bench.request_token(table_id)
            await bench.wait_token()
            await bench.run(bench.rng.choice((0, 0, 3, 50)))
        await bench.run(60)
        old_tables = new_tables
        bench.report(f"swap {swap_index}", "acl_keys", "swaps", "keys_next_to_swap")

    # Let a write land in the cycle the token passes; it belongs to the next swap
    table = random_table(bench.rng)
    queue_table(bench, RANGE_TABLES[0], table)
    bench.request_token(RANGE_TABLES[0])
    await bench.wait_token()
    while bench.writes:
        await bench.step()
    bench.request_token(RANGE_TABLES[0])
    await bench.wait_token()
    await bench.run(200)

    await bench.drain()
    assert bench.stats["keys_next_to_swap"] > 20, "too few lookups next to a swap tell tables apart"
    bench.report(
        "swap under traffic", "acl_keys", "swaps", "keys_telling_tables_apart", "keys_next_to_swap"
    )


@pytest.mark.parametrize("build", ["small"])
def test_front_range(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_front_tb",
        "test_front_range",
        build=build,
        sources=["dv/tests/unit/front/apl_front_tb.sv"],
        seed=23,
        name=f"front_range_{build}",
    )
