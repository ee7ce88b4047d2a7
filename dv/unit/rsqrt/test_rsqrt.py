"""Reciprocal square root against an independent implementation."""

import math
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

IN_W = 48
LATENCY = 14


def seed_table():
    return [math.floor(2**15 / math.sqrt((2 * index + 1) / 32) + 0.5) for index in range(16, 64)]


SEEDS = seed_table()


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def reference(value):
    """Return (mant, exp, norm) as the numerics document defines them."""
    exp = (value.bit_length() - 1) // 2
    if 2 * exp >= 14:
        norm = value >> (2 * exp - 14)
    else:
        norm = value << (14 - 2 * exp)
    estimate = SEEDS[(norm >> 10) - 16]
    for _ in range(2):
        square = round_shift(estimate * estimate, 15)
        weighted = round_shift(norm * square, 14)
        estimate = round_shift(estimate * (3 * 2**15 - weighted), 16)
        estimate = min(max(estimate, 2**14), 2**15)
    return estimate, exp, norm


async def reset(dut):
    Clock(dut.clk, 2, unit="ns").start()
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_value.value = 0
    dut.in_tag.value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1


async def stream(dut, values, rng=None, label=""):
    """Send values with optional bubbles and compare every output in order."""
    expected = deque()
    pending = list(values)
    position = 0
    checked = 0
    cycle = 0
    tag_mask = (1 << len(dut.in_tag)) - 1
    report = max(1, len(pending) // 4)
    while position < len(pending) or expected:
        await RisingEdge(dut.clk)
        cycle += 1
        send = position < len(pending) and (rng is None or rng.random() < 0.7)
        if send:
            value = pending[position]
            tag = position & tag_mask
            dut.in_valid.value = 1
            dut.in_value.value = value
            dut.in_tag.value = tag
            expected.append((value, tag, cycle))
            position += 1
        else:
            dut.in_valid.value = 0
        await ReadOnly()
        if int(dut.out_valid.value):
            assert expected, f"{label}: output without input"
            value, tag, sent = expected.popleft()
            mant, exp, norm = reference(value)
            got = (int(dut.out_mant.value), int(dut.out_exp.value), int(dut.out_norm.value))
            assert got == (mant, exp, norm), f"{label}: rsqrt({value}) gave {got}, expected {(mant, exp, norm)}"
            assert int(dut.out_tag.value) == tag, f"{label}: tag of input {value} lost"
            assert cycle - sent == LATENCY, f"{label}: latency {cycle - sent}, expected {LATENCY}"
            checked += 1
            if checked % report == 0:
                dut._log.info("%s: %d of %d checked", label, checked, len(pending))
    await RisingEdge(dut.clk)
    dut.in_valid.value = 0
    assert checked == len(pending), f"{label}: {checked} outputs for {len(pending)} inputs"
    return checked


@cocotb.test()
async def test_small_inputs(dut):
    """Every input below 2^14, where the input is shifted left."""
    await reset(dut)
    checked = await stream(dut, range(1, 1 << 14), label="small")
    dut._log.info("small inputs: %d checked", checked)


@cocotb.test()
async def test_all_mantissas(dut):
    """Every normalized mantissa at several exponents."""
    await reset(dut)
    for exp in (7, 16, 23):
        values = [norm << (2 * exp - 14) for norm in range(1 << 14, 1 << 16)]
        checked = await stream(dut, values, label=f"exponent {exp}")
        dut._log.info("exponent %d: %d mantissas checked", exp, checked)


@cocotb.test()
async def test_random(dut):
    """Random inputs up to 2^48 with random bubbles."""
    await reset(dut)
    rng = random.Random(11)
    values = [rng.getrandbits(rng.randint(1, IN_W)) or 1 for _ in range(20000)]
    values += [1, 2, 3, (1 << IN_W) - 1, 1 << (IN_W - 1), (1 << 40) - 1]
    checked = await stream(dut, values, rng=rng, label="random")
    dut._log.info("random: %d checked", checked)


@cocotb.test()
async def test_accuracy(dut):
    """Relative error of the design's result stays below 1e-4."""
    await reset(dut)
    rng = random.Random(5)
    values = [rng.getrandbits(rng.randint(1, IN_W)) or 1 for _ in range(2000)]
    worst = 0.0
    outputs = deque()
    pending = deque(values)
    while pending or outputs:
        await RisingEdge(dut.clk)
        if pending:
            dut.in_valid.value = 1
            dut.in_value.value = pending[0]
            outputs.append(pending.popleft())
        else:
            dut.in_valid.value = 0
        await ReadOnly()
        if int(dut.out_valid.value):
            value = outputs.popleft()
            result = int(dut.out_mant.value) * 2.0 ** -(15 + int(dut.out_exp.value))
            worst = max(worst, abs(result * math.sqrt(value) - 1.0))
    await RisingEdge(dut.clk)
    dut.in_valid.value = 0
    dut._log.info("worst relative error %.3g", worst)
    assert worst < 1e-4, f"relative error {worst} exceeds 1e-4"
