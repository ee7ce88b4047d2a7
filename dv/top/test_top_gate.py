"""Short top-level runs for the synthesized netlist."""

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

from tdm_model import bittrue
from tdm_model import constellation as con
from tdm_top_env import CheckError, make_stimulus, random_job, setup

REPORT_CYCLES = 200


async def report_speed(dut, env):
    """Log the cycle reached and the simulation speed as the run goes."""
    start = time.monotonic()
    while True:
        await ClockCycles(dut.clk, REPORT_CYCLES)
        seconds = time.monotonic() - start
        dut._log.info("cycle %d after %.0f s, %.1f cycles/s, %d REs checked", env.cycle, seconds,
                      env.cycle / seconds if seconds else 0.0, env.scoreboard.checked)


def count_swaps(stim):
    return sum(bittrue.prepare(prb.H_q, prb.nvar_q, stim.job).swaps for prb in stim.prbs)


async def run_jobs(dut, seed, jobs):
    env = await setup(dut, seed, input_gaps=0.2, backpressure=0.4)
    cocotb.start_soon(report_speed(dut, env))
    rng = random.Random(seed)
    swaps = 0
    for fixed, ebn0_db in jobs:
        job = random_job(rng, lll_en=1, adaptive_en=1, swap_cap=255, delta=99, **fixed)
        stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=ebn0_db)
        swaps += count_swaps(stim)
        dut._log.info("modulations %s", [con.NAMES[job.mods[layer]] for layer in range(job.layers)])
        await env.run_job(stim)
    await env.finish()

    # Check that the lattice reduction had work to do
    dut._log.info("%d LLL swaps in the model over the run", swaps)
    if swaps == 0:
        raise CheckError("no PRB of the run needed a swap")


@cocotb.test()
async def test_gate_short(dut):
    await run_jobs(dut, 54, [(dict(layers=7, mods=(0, 1, 2, 3, 1, 2, 3, 0), m=4, prb_count=3), 18.0)])


@cocotb.test()
async def test_gate_layers(dut):
    jobs = [(dict(layers=2, mods=(3, 0) + (0,) * 6, m=4, prb_count=1), 18.0),
            (dict(layers=5, mods=(2, 0, 3, 1, 2, 0, 0, 0), m=4, prb_count=1), 18.0),
            (dict(layers=8, mods=(1, 2, 2, 0, 3, 1, 0, 2), m=4, prb_count=1), 18.0)]
    await run_jobs(dut, 55, jobs)
