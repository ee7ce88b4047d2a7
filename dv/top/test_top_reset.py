"""Top-level tests of reset in mid-traffic."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tdm_top_env import CheckError, check_after_reset, make_stimulus, random_job, setup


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

    # Release reset as the ID read starts and check the registers
    await check_after_reset(env, cycles=5)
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
