"""One-port RAM wrapper tests."""

import random

import cocotb

from tdm_tb import next_cycle, settle, start

IDLE = {"en": 0, "we": 0, "addr": 0, "wdata": 0}


def shape(dut):
    return int(dut.DEPTH.value), int(dut.WIDTH.value)


async def write(dut, address, data):
    await next_cycle(dut)
    dut.en.value = 1
    dut.we.value = 1
    dut.addr.value = address
    dut.wdata.value = data


async def read(dut, address):
    """Issue a read and return the word seen one cycle later."""
    await next_cycle(dut)
    dut.en.value = 1
    dut.we.value = 0
    dut.addr.value = address
    await next_cycle(dut)
    dut.en.value = 0
    await settle(dut)
    return int(dut.rdata.value)


@cocotb.test()
async def test_read_after_write(dut):
    """Each word reads back in the cycle after its read, at both ends and every row of macros."""
    await start(dut, IDLE)
    depth, width = shape(dut)
    rng = random.Random(3)
    addresses = sorted({0, 1, depth // 2, depth - 2, depth - 1} | {rng.randrange(depth) for _ in range(16)})
    dut._log.info("%d words of %d bits, %d addresses", depth, width, len(addresses))

    for address in addresses:
        data = rng.getrandbits(width)
        await write(dut, address, data)
        got = await read(dut, address)
        assert got == data, f"address {address}: read {got:#x}, wrote {data:#x}"

    # All-ones and zero words
    for data in (0, (1 << width) - 1):
        await write(dut, depth - 1, data)
        assert await read(dut, depth - 1) == data


@cocotb.test()
async def test_random_access(dut):
    """Random reads, writes and idle cycles against a dictionary."""
    await start(dut, IDLE)
    depth, width = shape(dut)
    rng = random.Random(5)
    memory = {}
    pending = None
    checked = 0

    for cycle in range(4000):
        await next_cycle(dut)
        choice = rng.random()
        address = rng.randrange(depth)
        if choice < 0.45:
            data = rng.getrandbits(width)
            dut.en.value = 1
            dut.we.value = 1
            dut.addr.value = address
            dut.wdata.value = data
            memory[address] = data
            issued = None
        elif choice < 0.9:
            dut.en.value = 1
            dut.we.value = 0
            dut.addr.value = address
            dut.wdata.value = rng.getrandbits(width)
            issued = (address, memory.get(address))
        else:
            dut.en.value = 0
            dut.we.value = rng.getrandbits(1)
            dut.addr.value = address
            issued = None

        # The read of the cycle before is visible now, before this edge
        await settle(dut)
        if pending is not None and pending[1] is not None:
            got = int(dut.rdata.value)
            assert got == pending[1], f"cycle {cycle}: address {pending[0]} read {got:#x}, expected {pending[1]:#x}"
            checked += 1
        pending = issued
        if cycle % 1000 == 999:
            dut._log.info("cycle %d, %d reads checked, %d words written", cycle + 1, checked, len(memory))

    assert checked > 1000
