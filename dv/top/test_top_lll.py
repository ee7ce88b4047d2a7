"""Top-level tests with lattice reduction and adaptive expansion."""

import random

import cocotb

from tdm_model import bittrue, sweep
from tdm_model import constellation as con
from tdm_top_env import make_stimulus, random_job, setup


def operating_job(point, m, tag, prb_count):
    job = sweep.point_job(point, sweep.OPERATING_C[point])
    return job.with_(m=m, tag=tag, first_prb=tag, prb_count=prb_count)


async def run_points(dut, seed, cases):
    env = await setup(dut, seed)
    swaps = 0
    for index, (point, m, prb_count) in enumerate(cases):
        job = operating_job(point, m, 40 + index, prb_count)
        stim = make_stimulus(job, seed * 100 + index, ebn0_db=point[2])
        swaps += sum(bittrue.prepare(prb.H_q, prb.nvar_q, job).swaps for prb in stim.prbs)
        dut._log.info("point %s, M %d", sweep.point_name(point), m)
        await env.run_job(stim)
    dut._log.info("%d LLL swaps in the model over the run", swaps)
    await env.finish()
    return swaps


@cocotb.test()
async def test_lll_8x8_64qam(dut):
    point = (8, con.QAM64, 23.0)
    swaps = await run_points(dut, 41, [(point, 8, 2), (point, 1, 1)])
    assert swaps > 0, "no PRB of the run needed a swap"


@cocotb.test()
async def test_lll_other_points(dut):
    cases = [((4, con.QAM16, 21.0), 8, 1), ((4, con.QPSK, 16.0), 1, 1), ((8, con.QAM16, 18.0), 4, 1)]
    await run_points(dut, 42, cases)


@cocotb.test()
async def test_lll_random(dut):
    env = await setup(dut, 43, input_gaps=0.3, backpressure=0.5)
    rng = random.Random(43)
    for _ in range(3):
        job = random_job(rng, lll_en=1, adaptive_en=1, prb_count=1, swap_cap=rng.choice((1, 3, 255)))
        await env.run_job(make_stimulus(job, rng.getrandbits(32), ebn0_db=rng.uniform(10.0, 28.0)))
    await env.finish()
