"""Population count and priority encoder against Python."""

import random

import cocotb
from cocotb.triggers import Timer

import prim_sim

# Same order as the instances of apl_select_tb
POPCOUNT_WIDTHS = [1, 5, 16, 64]
PRIORITY_CASES = [(1, 1), (2, 0), (2, 1), (3, 1), (16, 0), (16, 1), (37, 0), (37, 1), (64, 1)]
EXHAUSTIVE_LIMIT = 12
RANDOM_VECTORS = 3000


def vectors(width, rng):
    """Every vector for narrow inputs; otherwise edges, one-hots, sparse and dense randoms."""
    if width <= EXHAUSTIVE_LIMIT:
        yield from range(1 << width)
        return
    full = (1 << width) - 1
    yield from (0, full)
    for position in range(width):
        yield 1 << position
        yield full ^ (1 << position)
        yield full << position & full
    for _ in range(RANDOM_VECTORS):
        yield rng.getrandbits(width) & rng.getrandbits(width) & rng.getrandbits(width)
        yield rng.getrandbits(width)


@cocotb.test()
@cocotb.parametrize(case=range(len(POPCOUNT_WIDTHS)))
async def popcount_vectors(dut, case):
    width = POPCOUNT_WIDTHS[case]
    rng = random.Random(width)
    counter = dut.gen_counter[case].u_popcount
    assert len(counter.bits) == width, "instance width"
    assert len(counter.count) == width.bit_length(), "count width"
    dut.select.value = case
    checked = 0
    for value in vectors(width, rng):
        dut.bits.value = value
        await Timer(1, unit="ns")
        assert int(dut.count.value) == bin(value).count("1"), f"popcount of {value:#x}"
        checked += 1
    prim_sim.log(dut, f"apl_popcount {width}: {checked} vectors match")


@cocotb.test()
@cocotb.parametrize(case=range(len(PRIORITY_CASES)))
async def prio_enc_vectors(dut, case):
    width, lowest_first = PRIORITY_CASES[case]
    rng = random.Random(width * 2 + lowest_first)
    encoder = dut.gen_encoder[case].u_prio_enc
    assert len(encoder.request) == width, "instance width"
    assert len(encoder.index) == max(1, (width - 1).bit_length()), "index width"
    dut.select.value = case
    checked = 0
    for value in vectors(width, rng):
        dut.bits.value = value
        await Timer(1, unit="ns")
        assert int(dut.found.value) == (value != 0), f"found for {value:#x}"
        if value:
            if lowest_first:
                expected = (value & -value).bit_length() - 1
            else:
                expected = value.bit_length() - 1
            assert int(dut.index.value) == expected, f"index for {value:#x}"
        checked += 1
    order = "lowest" if lowest_first else "highest"
    prim_sim.log(dut, f"apl_prio_enc {width} {order} first: {checked} vectors match")


def test_popcount_and_prio_enc():
    prim_sim.run(
        toplevel="apl_select_tb",
        sources=[
            *prim_sim.rtl("apl_popcount", "apl_prio_enc"),
            prim_sim.TEST_DIR / "apl_select_tb.sv",
        ],
        test_module="test_popcount_prio",
        name="select",
    )
