"""FIFO tests."""

import os
import random
from collections import deque

import cocotb

from tdm_tb import next_cycle, settle, start

DEPTH = int(os.environ.get("TDM_FIFO_DEPTH", "4"))
IDLE = {"in_valid": 0, "in_data": 0, "out_ready": 0}


def fwft(dut):
    return int(dut.FWFT.value) == 1


def width(dut):
    return len(dut.in_data)


def check_flags(dut, model):
    depth = int(dut.DEPTH.value)
    assert int(dut.count.value) == len(model), f"count {int(dut.count.value)}, expected {len(model)}"
    assert int(dut.in_ready.value) == (len(model) < depth), "in_ready disagrees with the fill level"
    assert int(dut.out_valid.value) == (len(model) > 0), "out_valid disagrees with the fill level"


@cocotb.test()
async def test_full_empty(dut):
    """Fill to full, push against full, then drain to empty."""
    await start(dut, IDLE)
    depth = int(dut.DEPTH.value)
    mask = (1 << width(dut)) - 1
    model = deque()

    # Empty after reset
    await next_cycle(dut)
    await settle(dut)
    check_flags(dut, model)
    dut._log.info("empty after reset, depth %d, fwft %d", depth, fwft(dut))

    # Fill while the output stalls, then push once more against a full FIFO
    for index in range(depth + 1):
        await next_cycle(dut)
        dut.in_valid.value = 1
        dut.in_data.value = (0xA5 + index) & mask
        await settle(dut)
        check_flags(dut, model)
        if int(dut.in_ready.value):
            model.append((0xA5 + index) & mask)
    assert len(model) == depth
    await next_cycle(dut)
    dut.in_valid.value = 0
    await settle(dut)
    check_flags(dut, model)
    dut._log.info("full at %d words, extra push refused", depth)

    # Drain and compare every word
    popped = None
    while model or popped is not None:
        await next_cycle(dut)
        dut.out_ready.value = 1 if model else 0
        await settle(dut)
        check_flags(dut, model)
        if popped is not None:
            assert int(dut.out_data.value) == popped, "registered output holds the wrong word"
            popped = None
        if model:
            if fwft(dut):
                assert int(dut.out_data.value) == model[0], "head word out of order"
                model.popleft()
            else:
                popped = model.popleft()
    await next_cycle(dut)
    dut.out_ready.value = 0
    await settle(dut)
    check_flags(dut, model)
    dut._log.info("drained to empty")


@cocotb.test()
async def test_random_traffic(dut):
    """Random valid and ready against a queue model."""
    await start(dut, IDLE)
    rng = random.Random(7)
    mask = (1 << width(dut)) - 1
    model = deque()
    popped = None
    transfers = 0
    cycles = 3000

    for cycle in range(cycles):
        await next_cycle(dut)

        # Input load and output load change every few hundred cycles
        phase = (cycle // 300) % 3
        push_rate, pop_rate = [(0.5, 0.5), (0.9, 0.3), (0.3, 0.9)][phase]
        data = rng.getrandbits(width(dut)) & mask
        dut.in_valid.value = int(rng.random() < push_rate)
        dut.in_data.value = data
        dut.out_ready.value = int(rng.random() < pop_rate)
        await settle(dut)

        check_flags(dut, model)
        if popped is not None:
            assert int(dut.out_data.value) == popped, f"cycle {cycle}: registered word mismatch"
            popped = None
        if int(dut.out_valid.value) and int(dut.out_ready.value):
            if fwft(dut):
                assert int(dut.out_data.value) == model[0], f"cycle {cycle}: head word mismatch"
                model.popleft()
            else:
                popped = model.popleft()
            transfers += 1
        if int(dut.in_valid.value) and int(dut.in_ready.value):
            model.append(data)
        if cycle % 1000 == 999:
            dut._log.info("cycle %d, %d words out, %d held", cycle + 1, transfers, len(model))

    assert transfers > cycles // 10, "too few transfers to mean anything"
