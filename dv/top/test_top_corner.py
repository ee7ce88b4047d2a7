"""Top-level corner cases."""

import random
import sys
from collections import Counter

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import tdm_regs as regs
from tdm_model import bittrue, reduction
from tdm_model.job import Job
from tdm_top_env import RE_PER_PRB, CheckError, JobStim, PrbData, make_stimulus, random_job, setup


def model_states(stim):
    return [bittrue.prepare(prb.H_q, prb.nvar_q, stim.job) for prb in stim.prbs]


def duplicate_columns(rng, job):
    H = np.sqrt(0.25) * (rng.standard_normal((8, job.layers)) + 1j * rng.standard_normal((8, job.layers)))
    H[:, 1] = H[:, 0]
    return H


def dead_antenna(rng, job):
    H = np.sqrt(0.25) * (rng.standard_normal((8, job.layers)) + 1j * rng.standard_normal((8, job.layers)))
    H[3, :] = 0
    return H


@cocotb.test()
async def test_rank_deficient(dut):
    env = await setup(dut, 71)
    rng = random.Random(71)
    cases = (("duplicate columns", 4, duplicate_columns), ("dead antenna", 8, dead_antenna))
    for index, (name, layers, channel) in enumerate(cases):
        job = random_job(rng, layers=layers, prb_count=1, tag=70 + index, lll_en=index)
        stim = make_stimulus(job, 7100 + index, ebn0_db=30.0, channel=channel)

        # Report a zero noise variance, so that the extension cannot lift the rank
        for prb in stim.prbs:
            prb.nvar_q = 0
        flags = [state.rank_def for state in model_states(stim)]
        if not all(flags):
            raise CheckError(f"{name}: the model does not flag rank deficiency")
        dut._log.info("%s: rank deficiency flagged by the model", name)
        await env.run_job(stim)
    events = await env.read(regs.event_count(regs.EV_RANK_DEF))
    if events != len(cases):
        raise CheckError(f"RANK_DEF count {events}, expected {len(cases)}")
    await env.finish()


def full_scale_prb(rng, nvar_q):
    corners = np.array([-(1 << 15), (1 << 15) - 1])
    H_q = corners[rng.integers(0, 2, (8, 8, 2))]
    y_q = corners[rng.integers(0, 2, (RE_PER_PRB, 8, 2))]
    return PrbData(H_q=H_q.astype(np.int64), nvar_q=nvar_q, y_q=y_q.astype(np.int64))


@cocotb.test()
async def test_full_scale(dut):
    env = await setup(dut, 72)
    rng = random.Random(72)
    generator = np.random.default_rng(72)
    for index, (layers, lll_en, nvar_q) in enumerate(((8, 0, 0), (8, 1, 1), (3, 1, 0))):
        job = random_job(rng, layers=layers, prb_count=1, tag=80 + index, lll_en=lll_en,
                         adaptive_en=lll_en, m=8, llr_scale=255)
        stim = JobStim(job=job, prbs=[full_scale_prb(generator, nvar_q)])
        dut._log.info("full scale, %d layers, LLL %d, nvar %d", layers, lll_en, nvar_q)
        await env.run_job(stim)
    await env.finish()


def aligned_full_scale_prb(rng, nvar_q):
    """Full-scale corners, with every second RE matched in sign to a channel column."""
    prb = full_scale_prb(rng, nvar_q)
    top = (1 << 15) - 1
    for re_index in range(0, RE_PER_PRB, 2):
        column = prb.H_q[:, (re_index // 2) % 8]
        sign = 1 if re_index % 4 == 0 else -1
        prb.y_q[re_index] = np.where(sign * column >= 0, top, -(1 << 15))
    return prb


SATURATION_GROUPS = {"QR": "preprocessing", "LLL": "preprocessing", "front end": "search",
                     "search stage": "search", "LLR metric": "LLR", "LLR clip": "LLR"}


def saturation_site(frame):
    if frame.f_globals["__name__"].endswith("reduction"):
        return "LLL"
    names = {"qr": "QR", "rotate": "front end", "stage_batch": "search stage",
             "llr_batch": "LLR metric"}
    return names.get(frame.f_code.co_name, frame.f_code.co_name)


def saturation_counts(job, prbs, cfg):
    """Values that the model saturates, by the place where it does."""
    counts = Counter()
    originals = (bittrue.sat, bittrue.usat, reduction.sat)

    def counting(function):
        def wrapper(value, width):
            result = function(value, width)
            hits = int(np.count_nonzero(np.asarray(result) != np.asarray(value)))
            if hits:
                counts[saturation_site(sys._getframe(1))] += hits
            return result
        return wrapper

    bittrue.sat, bittrue.usat, reduction.sat = (counting(function) for function in originals)
    try:
        for prb in prbs:
            state = bittrue.prepare(prb.H_q, prb.nvar_q, job)
            out, _, _, _ = bittrue.detect_batch(state, prb.y_q, job, cfg)
            counts["LLR clip"] += int(np.count_nonzero(np.abs(out[:, :job.bits]) == cfg.llr_clip))
    finally:
        bittrue.sat, bittrue.usat, reduction.sat = originals
    return counts


async def run_full_scale_sweep(dut, seed, layer_counts):
    env = await setup(dut, seed)
    env.limit_cycles(400000)
    generator = np.random.default_rng(seed)
    groups = Counter()
    for layers in layer_counts:
        for mod in range(4):
            # Every modulation at the largest scale, LLL and adaptive expansion alternating
            job = Job(layers=layers, mods=(mod,) * 8, m=8, c=64, adaptive_en=mod % 2,
                      lll_en=(layers + mod) % 2, delta=99, swap_cap=255, llr_scale=255,
                      tag=10 * layers + mod, first_prb=8 * layers + mod, prb_count=1)
            stim = JobStim(job=job, prbs=[aligned_full_scale_prb(generator, int(mod == 3))])
            counts = saturation_counts(job, stim.prbs, env.cfg)
            for site, hits in counts.items():
                groups[SATURATION_GROUPS.get(site, site)] += hits
            dut._log.info("full scale, %d layers, mod %d, LLL %d, nvar %d: model saturates %s",
                          layers, mod, job.lll_en, stim.prbs[0].nvar_q, dict(counts))
            await env.run_job(stim)
    dut._log.info("saturated values in the model by unit: %s", dict(groups))
    missing = [group for group in ("preprocessing", "search", "LLR") if not groups[group]]
    if missing:
        raise CheckError(f"no saturation in {missing} over the run")
    await env.finish()


@cocotb.test()
async def test_full_scale_layers_1_4(dut):
    await run_full_scale_sweep(dut, 76, (1, 2, 3, 4))


@cocotb.test()
async def test_full_scale_layers_5_8(dut):
    await run_full_scale_sweep(dut, 77, (5, 6, 7, 8))


@cocotb.test()
async def test_swap_cap(dut):
    env = await setup(dut, 73)
    rng = random.Random(73)
    capped = 0
    for index, cap in enumerate((0, 1, 2, 3)):
        job = random_job(rng, layers=8, mods=(2,) * 8, prb_count=2, tag=90 + index, lll_en=1,
                         adaptive_en=1, swap_cap=cap, delta=99)
        stim = make_stimulus(job, 7300 + index, ebn0_db=23.0)
        capped += sum(state.prb_capped for state in model_states(stim))
        await env.run_job(stim)
    dut._log.info("%d PRBs capped in the model", capped)
    if not capped:
        raise CheckError("no PRB hit the swap cap")
    events = await env.read(regs.event_count(regs.EV_LLL_CAP))
    if events != capped:
        raise CheckError(f"LLL_CAP count {events}, expected {capped}")
    await env.finish()


@cocotb.test()
async def test_abort_under_backpressure(dut):
    env = await setup(dut, 74, input_gaps=0.1, backpressure=0.3)
    rng = random.Random(74)
    for flush in (0, 1):
        # Hold the output while a job fills the block
        job = random_job(rng, layers=4, mods=(1, 2, 3, 0) + (0,) * 4, m=8, prb_count=3,
                         tag=100 + flush, lll_en=1, adaptive_en=1)
        queued = random_job(rng, layers=2, prb_count=1, tag=110 + flush)
        await env.push(job)
        await env.push(queued)
        stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=20.0)
        queued_stim = make_stimulus(queued, rng.getrandbits(32), ebn0_db=20.0)
        job_expect = env.expect(stim)
        env.hold_output(True)
        env.send(stim)
        await ClockCycles(dut.clk, 3000)

        # Abort while the output is held, then let it go
        job_expect.aborted = True
        queued_expect = env.expect(queued_stim, res=set() if flush else None)
        queued_expect.aborted = bool(flush)
        await env.write(regs.CONTROL, regs.CONTROL_ABORT | (regs.CONTROL_FLUSH if flush else 0))
        dut._log.info("abort%s written with the output held", " and flush" if flush else "")
        await ClockCycles(dut.clk, 200)
        env.hold_output(False)
        records = [job_expect, queued_expect] if not flush else [queued_expect, job_expect]
        if not flush:
            env.send(queued_stim)
        for expected in records:
            await env.check_record(expected)
        dut._log.info("aborted job: %d REs left, %d erased", job_expect.seen, job_expect.erased_seen)
        if job_expect.erased_seen == 0:
            raise CheckError("no RE of the aborted job left erased")

        # Run the next job bit-exact
        follow = random_job(rng, layers=5, prb_count=1, tag=120 + flush, lll_en=1, adaptive_en=1)
        await env.run_job(make_stimulus(follow, rng.getrandbits(32), ebn0_db=20.0))
    await env.finish()


@cocotb.test()
async def test_settings(dut):
    env = await setup(dut, 75, input_gaps=0.1, backpressure=0.2)
    rng = random.Random(75)
    cases = (
        ("stage watchdog", {"watchdog_limit": 1}, dict(layers=8, mods=(3,) * 8, m=8)),
        ("LLR clip", {"watchdog_limit": 8, "llr_clip": 40}, dict(layers=4, m=8, llr_scale=200)),
        ("backlog watermark", {"llr_clip": 127, "watermark": 0, "re_interval": 256, "tight_shift": 3},
         dict(layers=6, mods=(2,) * 8, m=8, adaptive_en=1, c=64)),
    )
    for index, (name, settings, fields) in enumerate(cases):
        await env.configure(**settings)
        job = random_job(rng, prb_count=1, tag=130 + index, lll_en=1, **fields)
        job_expect = await env.run_job(make_stimulus(job, 7500 + index, ebn0_db=14.0))
        dut._log.info("%s: %d REs checked, %d tightened", name, job_expect.seen, job_expect.tightened)
    watchdog = await env.read(regs.event_count(regs.EV_WATCHDOG))
    tightened = await env.read(regs.event_count(regs.EV_TIGHTENED))
    dut._log.info("WATCHDOG events %d, TIGHTENED events %d", watchdog, tightened)
    if not watchdog or not tightened:
        raise CheckError(f"settings run without watchdog ({watchdog}) or tightened ({tightened}) events")
    await env.finish()
