"""Throughput target run on the full carrier."""

import json
import os
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

import tdm_regs as regs
from tdm_model import sweep
from tdm_top_env import RE_PER_PRB, CheckError, make_stimulus, setup

CYCLES_PER_VECTOR_LIMIT = 6.0
PREPROCESSING_LIMIT = 800


async def first_input(dut):
    while True:
        await RisingEdge(dut.clk)
        if int(dut.s_axis_re_tvalid.value) and int(dut.s_axis_re_tready.value):
            return


@cocotb.test()
async def test_throughput(dut):
    point = sweep.THROUGHPUT_POINT
    prb_count = int(os.environ.get("TDM_THROUGHPUT_PRBS", "273"))
    env = await setup(dut, 101, input_gaps=0.0, backpressure=0.0)
    job = sweep.point_job(point, sweep.OPERATING_C[point]).with_(tag=1, first_prb=0,
                                                                 prb_count=prb_count)
    dut._log.info("%s, C %d, M %d, %d PRBs", sweep.point_name(point), job.c, job.m, prb_count)
    stim = make_stimulus(job, 101, ebn0_db=point[2])

    # Count from the first RE beat to the last output beat
    await env.push(job)
    job_expect = env.expect(stim)
    await env.write(regs.PERF_CLEAR, 0)
    started = cocotb.start_soon(first_input(dut))
    env.send(stim)
    await started
    start = env.cycle
    last_output = 0
    while not job_expect.done.is_set():
        await RisingEdge(dut.clk)
        if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tready.value):
            last_output = env.cycle
    await env.check_record(job_expect)
    counters = {name: await env.read(getattr(regs, name))
                for name in ("PERF_CYCLES", "PERF_RES_OUT", "PERF_QR_BUSY", "PERF_QR_PRBS",
                             "PERF_LLL_BUSY", "PERF_LLL_PRBS")}
    await env.finish()

    # Figures of the run
    vectors = prb_count * RE_PER_PRB
    figures = {
        "point": sweep.point_name(point),
        "c": job.c,
        "m": job.m,
        "prbs": prb_count,
        "cycles": last_output - start + 1,
        "cycles_per_vector": (last_output - start + 1) / vectors,
        "qr_cycles_per_prb": counters["PERF_QR_BUSY"] / max(1, counters["PERF_QR_PRBS"]),
        "lll_cycles_per_prb": counters["PERF_LLL_BUSY"] / max(1, counters["PERF_LLL_PRBS"]),
        "tightened_res": job_expect.tightened,
        "counters": counters,
    }
    figures["preprocessing_per_prb"] = max(figures["qr_cycles_per_prb"], figures["lll_cycles_per_prb"])
    for name in ("cycles_per_vector", "qr_cycles_per_prb", "lll_cycles_per_prb", "tightened_res"):
        dut._log.info("%s: %s", name, figures[name])
    output = Path(os.environ.get("TDM_BUILD_DIR", ".")) / "throughput.json"
    output.write_text(json.dumps(figures, indent=2))

    misses = []
    if figures["cycles_per_vector"] > CYCLES_PER_VECTOR_LIMIT:
        misses.append(f"{figures['cycles_per_vector']:.3f} cycles per vector")
    if figures["preprocessing_per_prb"] > PREPROCESSING_LIMIT:
        misses.append(f"{figures['preprocessing_per_prb']:.1f} preprocessing cycles per PRB")
    if figures["tightened_res"]:
        misses.append(f"{figures['tightened_res']} tightened REs")
    if misses:
        raise CheckError("throughput target missed: " + ", ".join(misses))
