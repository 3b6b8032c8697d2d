"""Front end reset and init tests"""

import random

import cocotb
import pytest

import apl_sim
from front_bench import FrontBench, random_request


async def first_access(bench, hold_valid):
    """Check that a request offered in the first cycle after init_done is accepted"""
    bench.offer_rate = 1.0 if hold_valid else 0.0
    await bench.wait_init()
    assert not bench.accepted, "request accepted before init_done"
    if not hold_valid:
        bench.offered = random_request(bench.rng, 0xBEEF)
    await bench.step()
    assert bench.cycle == bench.init_cycle + 1
    assert bench.accepted, f"cycle {bench.cycle}: request not accepted right after init_done"
    bench.log.info(f"cycle {bench.cycle}: first request accepted one cycle after init_done")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_reset_and_init(dut):
    bench = FrontBench(dut, random.Random(41))
    await bench.start()

    # Offer requests and tokens through reset and init
    bench.offer_rate = 1.0
    await bench.reset(cycles=8, init_cycles=50)
    bench.token_rate = 1.0
    await first_access(bench, hold_valid=True)
    bench.token_rate = 0.0
    await bench.run(200)
    await bench.drain()

    # A request offered only in the first cycle after init_done
    await bench.reset(cycles=3, init_cycles=30)
    await first_access(bench, hold_valid=False)
    await bench.drain()

    # init_done already high when reset ends
    await bench.reset(cycles=1, init_cycles=0)
    await first_access(bench, hold_valid=False)
    await bench.drain()
    bench.report("reset and init", "accepted", "tready_low_cycles")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    bench = FrontBench(dut, random.Random(43))
    await bench.start()
    await bench.reset()
    await bench.wait_init()

    for round_index in range(6):
        # Run traffic with tokens, range swaps and backpressure
        bench.offer_rate = bench.rng.choice((0.83, 1.0))
        bench.ready_rate = bench.rng.choice((0.3, 0.8, 1.0))
        bench.token_rate = 0.1
        for index in range(64):
            entry = (1, bench.rng.randrange(1 << 16), bench.rng.getrandbits(16))
            bench.writes.append((bench.rng.choice((40, 41)), index, entry))
        await bench.run(bench.rng.randrange(300, 900))
        bench.report(f"traffic before reset {round_index}", "accepted", "tokens", "swaps")

        # Reset in mid-traffic; the model drops every lookup in flight
        await bench.reset(
            cycles=bench.rng.choice((1, 2, 5)), init_cycles=bench.rng.choice((0, 7, 40))
        )
        bench.token_rate = 0.0
        await first_access(bench, hold_valid=bench.rng.random() < 0.5)
        await bench.run(100)
    await bench.drain()
    bench.report("reset under traffic", "accepted", "tokens", "swaps")


@pytest.mark.parametrize("build", ["small"])
def test_front_reset(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_front_tb",
        "test_front_reset",
        build=build,
        sources=["dv/tests/unit/front/apl_front_tb.sv"],
        seed=41,
        name=f"front_reset_{build}",
    )
