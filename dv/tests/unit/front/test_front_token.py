"""Commit token injection and epoch tests"""

import random

import cocotb
import pytest

import apl_sim
from front_bench import EPOCHS, LAST_READ_CYCLE, FrontBench


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_token_slots(dut):
    bench = FrontBench(dut, random.Random(31))
    await bench.start()
    await bench.reset()
    await bench.wait_init()

    # Tokens between lookups at the specified load
    bench.offer_rate = 0.83
    bench.token_rate = 0.2
    await bench.run(3000)
    bench.report("83% load with tokens", "accepted", "tokens", "advances", "max_token_wait")

    # Tokens while backpressure holds tready low
    bench.offer_rate = 1.0
    bench.ready_rate = 0.3
    await bench.run(3000)
    bench.report(
        "full load, backpressure, tokens", "accepted", "tokens", "advances", "tready_low_cycles"
    )

    # A waiting token never takes a slot from a request
    # A token left from the backpressure phase first takes a gap at the specified load.
    bench.token_rate = 0.0
    bench.ready_rate = 1.0
    bench.offer_rate = 0.83
    await bench.wait_token()
    bench.offer_rate = 1.0
    await bench.run(100)
    bench.request_token(17, 1)
    tokens = bench.stats["tokens"]
    await bench.run(200)
    assert bench.token is not None and bench.stats["tokens"] == tokens, "token took a request slot"
    bench.offer_rate = 0.0
    await bench.wait_token(limit=3)
    bench.report("token held through full load", "accepted", "tokens")

    await bench.drain()
    assert bench.stats["tokens"] > 500 and bench.stats["advances"] > 250
    bench.log.info(f"longest token wait {bench.stats['max_token_wait']} cycles")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_epoch_counters(dut):
    bench = FrontBench(dut, random.Random(37))
    await bench.start()
    await bench.reset()
    await bench.wait_init()

    # Fill one epoch to the pipeline's capacity
    bench.offer_rate = 1.0
    await bench.run(200)
    assert bench.stats["max_count"] == LAST_READ_CYCLE + 1, "epoch counter never reached capacity"
    bench.report("one epoch at full load", "accepted", "max_count")

    # Advance through every epoch several times, spacing tokens apart
    bench.offer_rate = 0.83
    for round_index in range(4 * EPOCHS):
        await bench.run(bench.rng.choice((1, 5, 20, 60)))
        bench.request_token(bench.rng.choice((0, 3, 40, 63)), 1)
        await bench.wait_token()
    bench.report("epoch advances", "accepted", "advances")

    # Random tokens with and without advance, random backpressure
    bench.token_rate = 0.1
    bench.ready_rate = 0.7
    await bench.run(4000)
    bench.token_rate = 0.0
    await bench.drain()
    assert dut.epoch_busy.value.to_unsigned() == 0, "epochs busy after the pipeline drained"
    bench.report("epoch counters", "accepted", "tokens", "advances", "max_count")


@pytest.mark.parametrize("build", ["small"])
def test_front_token(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_front_tb",
        "test_front_token",
        build=build,
        sources=["dv/tests/unit/front/apl_front_tb.sv"],
        seed=31,
        name=f"front_token_{build}",
    )
