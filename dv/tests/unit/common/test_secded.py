"""SECDED encoder and decoder against an independent extended Hamming model."""

import itertools
import random

import cocotb
from cocotb.triggers import Timer

import prim_sim

# Same order as the lanes of apl_secded_tb
WIDTHS = [8, 21, 64, 66, 128]


def hamming_bits(data_w):
    """Smallest r with 2**r >= data_w + r + 1."""
    r = 1
    while 2**r < data_w + r + 1:
        r += 1
    return r


class ExtendedHamming:
    """Code layout: data bits, then Hamming checks, then overall parity on top.

    Data bit k sits at the k-th Hamming position that is not a power of two
    (3, 5, 6, 7, 9, ...), and check bit i covers the positions with bit i set.
    """

    def __init__(self, data_w):
        self.data_w = data_w
        self.hamming_w = hamming_bits(data_w)
        self.code_w = data_w + self.hamming_w + 1
        positions = (p for p in itertools.count(3) if p & (p - 1))
        self.position = list(itertools.islice(positions, data_w))

    def encode(self, data):
        checks = 0
        for index, position in enumerate(self.position):
            if data >> index & 1:
                checks ^= position
        word = data | checks << self.data_w
        parity = bin(word).count("1") & 1
        return word | parity << (self.code_w - 1)


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
@cocotb.parametrize(data_w=WIDTHS)
async def secded_single_and_double(dut, data_w):
    model = ExtendedHamming(data_w)
    rng = random.Random(0x5EC0DE + data_w)
    lane = dut.gen_lane[WIDTHS.index(data_w)]
    assert len(lane.encoded) == model.code_w, "code width differs from the formula"
    dut.select.value = WIDTHS.index(data_w)
    prim_sim.log(dut, f"DATA_W {data_w}: {model.hamming_w} Hamming bits, code {model.code_w} bits")

    # Check clean words and encoder layout
    for value in [0, (1 << data_w) - 1] + [rng.getrandbits(data_w) for _ in range(200)]:
        dut.data.value = value
        dut.error_mask.value = 0
        await settle()
        assert int(dut.code.value) == model.encode(value), f"code of {value:#x}"
        assert int(dut.decoded.value) == value
        assert not dut.single_error.value and not dut.double_error.value
    prim_sim.log(dut, "clean words and encoder layout pass")

    # Correct every single-bit error
    for position in range(model.code_w):
        value = rng.getrandbits(data_w)
        dut.data.value = value
        dut.error_mask.value = 1 << position
        await settle()
        assert int(dut.decoded.value) == value, f"bit {position} not corrected"
        assert dut.single_error.value == 1, f"bit {position} not flagged single"
        assert dut.double_error.value == 0, f"bit {position} flagged double"
    prim_sim.log(dut, f"{model.code_w} single-bit errors corrected")

    # Detect double-bit errors without correcting
    pairs = list(itertools.combinations(range(model.code_w), 2))
    for number, (first, second) in enumerate(pairs):
        value = rng.getrandbits(data_w)
        mask = 1 << first | 1 << second
        dut.data.value = value
        dut.error_mask.value = mask
        await settle()
        received = (model.encode(value) ^ mask) & ((1 << data_w) - 1)
        assert dut.double_error.value == 1, f"bits {first},{second} not flagged double"
        assert dut.single_error.value == 0, f"bits {first},{second} flagged single"
        assert int(dut.decoded.value) == received, f"bits {first},{second} falsely corrected"
        if (number + 1) % 2000 == 0:
            prim_sim.log(dut, f"{number + 1} of {len(pairs)} double-bit errors checked")
    prim_sim.log(dut, f"{len(pairs)} double-bit errors detected")


def test_secded():
    prim_sim.run(
        toplevel="apl_secded_tb",
        sources=[
            *prim_sim.rtl("apl_secded_enc", "apl_secded_fix", "apl_secded_dec"),
            prim_sim.TEST_DIR / "apl_secded_tb.sv",
        ],
        test_module="test_secded",
        name="secded",
    )
