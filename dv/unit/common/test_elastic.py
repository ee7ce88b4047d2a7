"""Elastic buffer tests."""

import random
from collections import deque

import cocotb

from tdm_tb import next_cycle, settle, start

IDLE = {"in_valid": 0, "in_data": 0, "out_ready": 0}


class Traffic:
    """A source that holds its word until taken, a random sink and a scoreboard."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.scoreboard = deque()
        self.offered = None

    async def run(self, cycles, push_rate, pop_rate):
        dut = self.dut
        rng = self.rng
        scoreboard = self.scoreboard
        mask = (1 << len(dut.in_data)) - 1
        received = 0

        for cycle in range(cycles):
            await next_cycle(dut)
            if self.offered is None and rng.random() < push_rate:
                self.offered = rng.getrandbits(len(dut.in_data)) & mask
            dut.in_valid.value = int(self.offered is not None)
            dut.in_data.value = self.offered if self.offered is not None else 0
            dut.out_ready.value = int(rng.random() < pop_rate)
            await settle(dut)

            if int(dut.out_valid.value) and int(dut.out_ready.value):
                assert scoreboard, f"cycle {cycle}: output word with nothing sent"
                expected = scoreboard.popleft()
                assert int(dut.out_data.value) == expected, (
                    f"cycle {cycle}: got {int(dut.out_data.value):#x}, expected {expected:#x}")
                received += 1
            if self.offered is not None and int(dut.in_ready.value):
                scoreboard.append(self.offered)
                self.offered = None
            assert len(scoreboard) <= 2, f"cycle {cycle}: more than two words held"

        return received, len(scoreboard)


@cocotb.test()
async def test_random_handshake(dut):
    """Random valid and ready, every word checked in order."""
    await start(dut, IDLE)
    traffic = Traffic(dut, random.Random(11))
    total = 0
    for push_rate, pop_rate in [(0.5, 0.5), (0.9, 0.2), (0.2, 0.9), (1.0, 0.7), (0.7, 1.0)]:
        received, held = await traffic.run(1000, push_rate, pop_rate)
        total += received
        dut._log.info("push %.1f pop %.1f: %d words through, %d held", push_rate, pop_rate, received, held)
    assert total > 1500


@cocotb.test()
async def test_full_throughput(dut):
    """One word per cycle when both sides are always willing."""
    await start(dut, IDLE)
    traffic = Traffic(dut, random.Random(13))
    cycles = 200
    received, _ = await traffic.run(cycles, 1.0, 1.0)
    dut._log.info("%d words in %d cycles", received, cycles)

    # One cycle of latency through the output register
    assert received == cycles - 1, f"{received} words in {cycles} cycles"


@cocotb.test()
async def test_stall_and_release(dut):
    """Two words are held under a stalled output and leave in order."""
    await start(dut, IDLE)
    words = [0x11, 0x22, 0x33]

    # Offer three words against a stalled output
    accepted = []
    for word in words:
        await next_cycle(dut)
        dut.in_valid.value = 1
        dut.in_data.value = word
        await settle(dut)
        if int(dut.in_ready.value):
            accepted.append(word)
    assert accepted == words[:2], f"accepted {accepted} while stalled"
    await next_cycle(dut)
    dut.in_valid.value = 0
    await settle(dut)
    assert int(dut.in_ready.value) == 0, "ready with both entries full"
    dut._log.info("two words held, input stalled")

    # Release the output and collect the held words
    received = []
    for _ in range(4):
        await next_cycle(dut)
        dut.out_ready.value = 1
        await settle(dut)
        if int(dut.out_valid.value):
            received.append(int(dut.out_data.value))
    assert received == words[:2], f"released {received}"
