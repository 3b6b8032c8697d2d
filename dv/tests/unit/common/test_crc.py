"""Parallel CRC against a bitwise model of the specified hashes."""

import random

import cocotb
from cocotb.triggers import Timer

import prim_sim

CRC32 = 0x04C11DB7
CRC32C = 0x1EDC6F41


def crc_model(value, width, poly):
    """CRC of a width-bit value, most significant bit first, init all ones, no final XOR."""
    state = 0xFFFFFFFF
    for index in reversed(range(width)):
        feedback = (state >> 31 & 1) ^ (value >> index & 1)
        state = (state << 1) & 0xFFFFFFFF
        if feedback:
            state ^= poly
    return state


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def crc_check_values(dut):
    text = int.from_bytes(b"123456789", "big")
    dut.text_data.value = text
    dut.wide_data.value = 0
    dut.host_data.value = 0
    await settle()

    # Check values of the two polynomials and the all-zero examples
    assert dut.text_crc32.value == 0x0376E6E7
    assert dut.text_crc32c.value == 0xFABBF0EA
    assert dut.wide_crc32.value == 0x7243C868
    assert dut.wide_crc32c.value == 0x44120565
    assert dut.host_crc32.value == 0x4D0C2719
    assert dut.host_crc32c.value == 0xDB4C5B6C
    prim_sim.log(dut, "check values and all-zero examples match")


@cocotb.test()
async def crc_random_words(dut):
    rng = random.Random(0xC3C)
    for number in range(500):
        wide = rng.getrandbits(320)
        host = rng.getrandbits(144)
        dut.wide_data.value = wide
        dut.host_data.value = host
        dut.text_data.value = 0
        await settle()
        assert dut.wide_crc32.value == crc_model(wide, 320, CRC32), f"word {number}"
        assert dut.wide_crc32c.value == crc_model(wide, 320, CRC32C), f"word {number}"
        assert dut.host_crc32.value == crc_model(host, 144, CRC32), f"word {number}"
        assert dut.host_crc32c.value == crc_model(host, 144, CRC32C), f"word {number}"
        assert dut.wide_low.value == crc_model(wide, 320, CRC32) & 0x1FF, f"word {number}"
    prim_sim.log(dut, "500 random words match the bitwise model")


def test_crc():
    prim_sim.run(
        "apl_crc_tb",
        [*prim_sim.rtl("apl_crc"), prim_sim.TEST_DIR / "apl_crc_tb.sv"],
        "test_crc",
        "crc",
    )
