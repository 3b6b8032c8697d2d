"""Front end credit and output backpressure tests"""

import random

import cocotb
import pytest

import apl_sim
from front_bench import LOOKUP_LATENCY, OUTPUT_FIFO_DEPTH, FrontBench

# Offer rate, output ready rate, cycles
PHASES = (
    ("full load, output ready", 1.0, 1.0, 1500),
    ("83% load, output ready", 0.83, 1.0, 1500),
    ("83% load, random ready", 0.83, 0.6, 3000),
    ("full load, output stopped", 1.0, 0.0, 400),
    ("full load, output resumed", 1.0, 1.0, 400),
    ("full load, sparse ready", 1.0, 0.1, 1500),
    ("83% load, ready bursts", 0.83, None, 4000),
)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_credits_under_backpressure(dut):
    bench = FrontBench(dut, random.Random(11))
    await bench.start()
    await bench.reset(cycles=5, init_cycles=10)
    await bench.wait_init()

    for title, offer_rate, ready_rate, cycles in PHASES:
        bench.offer_rate = offer_rate
        if ready_rate is None:
            # Switch between stall and drain every 64 cycles
            for burst in range(cycles // 64):
                bench.ready_rate = bench.rng.choice((0.0, 0.3, 0.9, 1.0))
                await bench.run(64)
        else:
            bench.ready_rate = ready_rate
            await bench.run(cycles)
        bench.report(
            title, "accepted", "released", "tready_low_cycles", "credit_zero_cycles", "max_fifo"
        )

    await bench.drain()
    assert bench.stats["credit_zero_cycles"] > 0, "backpressure never used up the credits"
    assert bench.stats["max_fifo"] == OUTPUT_FIFO_DEPTH, "output FIFO never filled"
    bench.log.info(
        f"every accepted request left once and in order; output FIFO peaked at "
        f"{bench.stats['max_fifo']} of {OUTPUT_FIFO_DEPTH}, latency {LOOKUP_LATENCY}"
    )


@pytest.mark.parametrize("build", ["small", "default"])
def test_front_credits(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_front_tb",
        "test_front_credits",
        build=build,
        sources=["dv/tests/unit/front/apl_front_tb.sv"],
        seed=11,
        name=f"front_credits_{build}",
    )
