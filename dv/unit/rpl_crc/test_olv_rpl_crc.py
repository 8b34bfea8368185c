"""CRC bench: olv_rpl_crc alone against a bitwise CRC-32C written here."""

import os
import random

import cocotb
from cocotb.triggers import Timer

DATA_W = 2528
DATA_BYTES = DATA_W // 8
POLY = 0x82F63B78
RANDOM_VECTORS = 400


def crc32c(data):
    """Bitwise reflected CRC-32C, init and final XOR all ones."""
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (POLY if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def flit_crc(value):
    """CRC of the checked bits, byte k being bits 8k+7:8k, byte 0 first."""
    return crc32c(value.to_bytes(DATA_BYTES, "little"))


async def check(dut, value, what):
    dut.data.value = value
    await Timer(1, "ns")
    got = int(dut.crc.value)
    expected = flit_crc(value)
    assert got == expected, "%s: crc 0x%08X, expected 0x%08X" % (what, got, expected)


def seeded():
    return random.Random(int(os.environ.get("OLV_SEED", "1")))


@cocotb.test()
async def model_self_check(dut):
    """The model gives the published check value and the specification's example."""
    assert crc32c(b"123456789") == 0xE3069283
    assert flit_crc(0) == 0x8AC54191
    await check(dut, 0, "316 zero bytes")


@cocotb.test()
async def known_vectors(dut):
    """Check string in the low bytes, all zeros, all ones."""
    check_string = int.from_bytes(b"123456789", "little")
    await check(dut, check_string, "'123456789' then zeros")
    await check(dut, 0, "all zeros")
    await check(dut, (1 << DATA_W) - 1, "all ones")


@cocotb.test()
async def single_bits(dut):
    """One set bit at the ends, at each byte edge of the header and at random."""
    rng = seeded()
    positions = [0, 1, 7, 8, 63, 64, DATA_W - 8, DATA_W - 2, DATA_W - 1]
    positions += rng.sample(range(DATA_W), 64)
    for position in positions:
        await check(dut, 1 << position, "bit %d" % position)


@cocotb.test()
async def every_bit(dut):
    """Each input bit alone, so every mask bit of every output is seen."""
    for position in range(DATA_W):
        await check(dut, 1 << position, "bit %d" % position)


@cocotb.test()
async def random_inputs(dut):
    """Random data, dense and sparse, and single-bit flips of random data."""
    rng = seeded()
    for index in range(RANDOM_VECTORS):
        value = rng.getrandbits(DATA_W)
        if index % 4 == 1:
            value &= rng.getrandbits(DATA_W) & rng.getrandbits(DATA_W)
        await check(dut, value, "random vector %d" % index)
        flipped = value ^ (1 << rng.randrange(DATA_W))
        await check(dut, flipped, "random vector %d with one bit flipped" % index)
