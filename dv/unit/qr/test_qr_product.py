"""Carry-save product and compressor of the QR rows against Python integers."""

import random

import cocotb
from cocotb.triggers import Timer

RANDOM_VECTORS = 2000


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def edge_values(width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return [low, low + 1, -1, 0, 1, high - 1, high]


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def test_products(dut):
    first_width = len(dut.first)
    second_width = len(dut.second)
    sum_width = len(dut.sum)
    mask = (1 << sum_width) - 1
    rng = random.Random(11)

    # Take every pair of edge values, then random pairs
    pairs = [(first, second) for first in edge_values(first_width) for second in edge_values(second_width)]
    for _ in range(RANDOM_VECTORS):
        pairs.append((rng.randrange(-(1 << (first_width - 1)), 1 << (first_width - 1)),
                      rng.randrange(-(1 << (second_width - 1)), 1 << (second_width - 1))))
    dut._log.info("%d x %d bits into %d-bit words: %d pairs", first_width, second_width, sum_width,
                  len(pairs))

    for number, (first, second) in enumerate(pairs):
        dut.first.value = first & ((1 << first_width) - 1)
        dut.second.value = second & ((1 << second_width) - 1)
        await settle()
        total = (int(dut.sum.value) + int(dut.carry.value)) & mask
        assert total == (first * second) & mask, (
            f"{first} x {second}: words add to {to_signed(total, sum_width)}, expected {first * second}")
        if (number + 1) % 500 == 0:
            dut._log.info("%d of %d pairs checked", number + 1, len(pairs))

    dut._log.info("all %d pairs equal to the integer product", len(pairs))


@cocotb.test()
async def test_compress(dut):
    width = len(dut.sum)
    mask = (1 << width) - 1
    rng = random.Random(12)

    # Take all-ones and all-zero words, then random words, with every carry_in
    words = [[mask] * 4, [0] * 4, [mask, 0, mask, 0]]
    words += [[rng.getrandbits(width) for _ in range(4)] for _ in range(RANDOM_VECTORS)]
    dut._log.info("%d-bit words: %d sets with each of 4 carry_in values", width, len(words))

    for number, word in enumerate(words):
        for carry_in in range(4):
            dut.word.value = (word[3] << (3 * width)) | (word[2] << (2 * width)) | (word[1] << width) | word[0]
            dut.carry_in.value = carry_in
            await settle()
            total = (int(dut.sum.value) + int(dut.carry.value)) & mask
            expected = (sum(word) + (carry_in & 1) + (carry_in >> 1)) & mask
            assert total == expected, f"{word} with carry_in {carry_in}: {total:#x}, expected {expected:#x}"
        if (number + 1) % 500 == 0:
            dut._log.info("%d of %d sets checked", number + 1, len(words))

    dut._log.info("all %d sets equal to the integer sum", len(words))
