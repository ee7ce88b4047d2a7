"""Top-level test of the accuracy directed case."""

from pathlib import Path

import cocotb
import numpy as np

from tdm_model import cases
from tdm_model import floating as fm
from tdm_top_env import RE_PER_PRB, CheckError, JobStim, PrbData, setup

CASE_FILE = Path(__file__).resolve().parents[1] / "tests" / "cases" / "accuracy_8x8_64qam_23db.json"


def case_stimulus(job, draws):
    # Repeat the 16 REs of each draw to fill its PRB
    prbs = []
    for case in draws:
        repeats = -(-RE_PER_PRB // len(case.y_q))
        y_q = np.concatenate([case.y_q] * repeats)[:RE_PER_PRB]
        prbs.append(PrbData(H_q=case.H_q.copy(), nvar_q=case.nvar_q, y_q=y_q))
    return JobStim(job=job, prbs=prbs)


@cocotb.test()
async def test_accuracy_draws(dut):
    env = await setup(dut, 71, input_gaps=0.0, backpressure=0.3)
    env.limit_cycles(100000)

    # Keep every RE at the descriptor's C, so that the float detector runs the same search
    await env.configure(watermark=0xFFFF)
    job, draws, document = cases.load_cases(CASE_FILE)
    job = job.with_(mods=tuple(job.mods), tag=71, first_prb=40, prb_count=len(draws))
    dut._log.info("case %s: draws %s, condition numbers %s", document["point"],
                  [record["draw"] for record in document["draws"]],
                  [round(record["condition"], 1) for record in document["draws"]])

    # Run both draws bit-exact against the model
    job_expect = await env.run_job(case_stimulus(job, draws))
    if job_expect.tightened:
        raise CheckError(f"{job_expect.tightened} REs tightened with the watermark at its maximum")

    # Compare the hard decisions of each draw's REs with the float detector and the sent bits
    failures = []
    for prb_index, case in enumerate(draws):
        draw = document["draws"][prb_index]["draw"]
        _, float_hard = fm.detect(case.H, case.nvar, case.y, job)
        count = len(case.y_q)
        seen = {re_index: np.array(data, dtype=np.uint8).view(np.int8)
                for index, re_index, data in job_expect.captured if index == prb_index}
        if sorted(seen) != list(range(RE_PER_PRB)):
            raise CheckError(f"draw {draw}: {len(seen)} REs captured, expected {RE_PER_PRB}")
        differ = []
        for re_index in range(count):
            hard = (seen[re_index] < 0).astype(np.int64)
            differ.append(int((hard != float_hard[re_index]).sum()))
            if differ[-1]:
                lost = int((hard != case.bits[re_index]).sum())
                failures.append(f"draw {draw} RE {re_index}: {differ[-1]} bits differ, "
                                f"{lost} sent bits lost")
        dut._log.info("draw %d: %d of %d hard decisions differ from the float detector "
                      "(per RE %s), float detector errors %d", draw, sum(differ),
                      count * job.bits, differ, int((float_hard != case.bits).sum()))
    if failures:
        raise CheckError("hard decisions differ from the float detector: " + "; ".join(failures))
    await env.finish()
