"""Top-level tests of reset in mid-traffic."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import tdm_regs as regs
from tdm_top_env import CheckError, make_stimulus, random_job, setup

RESET_VALUES = {
    "ID": regs.ID_VALUE, "STATUS": 1, "IRQ_STATUS": 0, "IRQ_ENABLE": 0,
    "WATCHDOG": regs.WATCHDOG_RESET, "RE_INTERVAL": regs.RE_INTERVAL_RESET,
    "WATERMARK": regs.WATERMARK_RESET, "TIGHT_SHIFT": regs.TIGHT_SHIFT_RESET,
    "LLR_CLIP": regs.LLR_CLIP_RESET, "PUSH_RESULT": 0, "REC0": 0, "LOG_STATUS": 0, "LOG0": 0,
}


async def wait_checked(env, count, limit=60000):
    start = env.cycle
    while env.scoreboard.checked < count:
        if env.cycle - start > limit:
            raise CheckError(f"only {env.scoreboard.checked} REs left before the reset point")
        await RisingEdge(env.dut.clk)


async def reset_in_traffic(dut, env, rng, after_res, settings):
    # Start a job and stop it with a reset once REs are leaving
    job = random_job(rng, layers=4, mods=(2, 1, 0, 3) + (0,) * 4, m=6, prb_count=3, tag=9,
                     lll_en=1, adaptive_en=1)
    await env.configure(**settings)
    await env.push(job)
    stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=18.0)
    env.expect(stim)
    env.send(stim)
    await wait_checked(env, env.scoreboard.checked + after_res)
    dut._log.info("reset at cycle %d with %d REs still expected", env.cycle, len(env.scoreboard.queue))

    # Release reset in the cycle in which the register read starts
    read = await env.reset(cycles=5, access=env.read(regs.ID))
    identifier = await read
    if identifier != regs.ID_VALUE:
        raise CheckError(f"first read after reset returned {identifier:#010x}")

    # Check a write in the first cycles as well, and the reset values
    await env.write(regs.IRQ_ENABLE, 0xF)
    if await env.read(regs.IRQ_ENABLE) != 0xF:
        raise CheckError("IRQ_ENABLE write after reset lost")
    await env.write(regs.IRQ_ENABLE, 0)
    for name, value in RESET_VALUES.items():
        seen = await env.read(getattr(regs, name))
        if seen != value:
            raise CheckError(f"{name} reads {seen:#010x} after reset, expected {value:#010x}")
    for k in range(regs.EV_CLASSES):
        if await env.read(regs.event_count(k)):
            raise CheckError(f"EVENT_COUNT[{k}] not cleared by reset")
    dut._log.info("registers back at their reset values")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    env = await setup(dut, 61, input_gaps=0.2, backpressure=0.4)
    rng = random.Random(61)

    # Reset once while the output flows, once early in the job
    for after_res, settings in ((60, {"watchdog_limit": 3}), (0, {"llr_clip": 90})):
        await reset_in_traffic(dut, env, rng, after_res, settings)

        # Run the next job bit-exact
        job = random_job(rng, layers=3, mods=(1, 3, 2) + (0,) * 5, m=8, prb_count=2, tag=10,
                         lll_en=1, adaptive_en=1)
        await env.run_job(make_stimulus(job, rng.getrandbits(32), ebn0_db=20.0))
        await env.finish()
    await ClockCycles(dut.clk, 10)
