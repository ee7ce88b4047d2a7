"""Top-level tests of job sequencing, the queue, the status ring and descriptor checks."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles

import tdm_regs as regs
from tdm_model.job import Job
from tdm_top_env import CheckError, JobStim, make_stimulus, random_job, setup


@cocotb.test()
async def test_back_to_back(dut):
    env = await setup(dut, 51, input_gaps=0.0, backpressure=0.2)
    rng = random.Random(51)

    # Slow the RE stream so that the channel stream runs into the next jobs
    env.re_source.set_pause_generator(itertools.cycle([0, 1, 1]))
    jobs = [
        random_job(rng, layers=2, mods=(0, 1) + (3,) * 6, m=2, prb_count=2, tag=1),
        random_job(rng, layers=6, mods=(2,) * 8, m=8, prb_count=1, tag=2, lll_en=1, adaptive_en=1),
        random_job(rng, layers=1, mods=(3,) * 8, m=4, prb_count=2, tag=3),
        random_job(rng, layers=8, mods=(1, 0, 2, 3, 1, 0, 2, 3), m=5, prb_count=1, tag=4),
    ]
    expects = []
    for job in jobs:
        await env.push(job)
        stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=rng.uniform(12.0, 25.0))
        expects.append(env.expect(stim))
        env.send(stim)
    status = await env.status()
    dut._log.info("after the pushes: %s", status)
    for job_expect in expects:
        await env.check_record(job_expect)
    await env.finish()


def small_job(tag, first_prb=0):
    return Job(layers=1, mods=(0,) * 8, m=1, c=32, tag=tag, first_prb=first_prb, prb_count=1)


@cocotb.test()
async def test_queue_and_ring_full(dut):
    env = await setup(dut, 52, input_gaps=0.1, backpressure=0.1)

    # Fill the queue, then one more
    stims = []
    for tag in range(16):
        job = small_job(100 + tag, first_prb=tag)
        await env.push(job)
        stims.append(make_stimulus(job, 5200 + tag))
    status = await env.status()
    if status["queued"] != 16:
        raise CheckError(f"STATUS after 16 pushes: {status}")
    await env.push(small_job(200), expect_reason=regs.REJ_QUEUE_FULL)
    dut._log.info("queue full rejected")

    # Run all 16 and leave their records unread
    expects = []
    for stim in stims:
        expects.append(env.expect(stim))
        env.send(stim)
    for job_expect in expects:
        await env.wait_event(job_expect.done, 60000, f"REs of tag {job_expect.job.tag}")
    await ClockCycles(dut.clk, 20)
    status = await env.status()
    if status["records"] != 16 or status["queued"] or status["running"]:
        raise CheckError(f"STATUS with 16 unread records: {status}")
    await env.push(small_job(201), expect_reason=regs.REJ_RING_FULL)
    dut._log.info("ring full rejected")

    # Read the records, then a new job runs normally
    for job_expect in expects:
        await env.check_record(job_expect)
    job = small_job(202, first_prb=40)
    await env.run_job(make_stimulus(job, 5299))
    await env.finish()


def words_of(env, job, reserved=(0, 0, 0, 0)):
    return [word | extra for word, extra in zip(env.descriptor(job), reserved)]


REJECTIONS = [
    ("first PRB 273", dict(first_prb=273, prb_count=1), None, regs.REJ_FIRST_PRB),
    ("zero PRB count", dict(prb_count=0), None, regs.REJ_PRB_COUNT),
    ("PRB count 274", dict(prb_count=274), None, regs.REJ_PRB_COUNT),
    ("range past 273", dict(first_prb=200, prb_count=74), None, regs.REJ_PRB_RANGE),
    ("zero layers", dict(layers=0), None, regs.REJ_LAYERS),
    ("nine layers", dict(layers=9), None, regs.REJ_LAYERS),
    ("delta 49", dict(delta=49), None, regs.REJ_DELTA),
    ("delta 100", dict(delta=100), None, regs.REJ_DELTA),
    ("M 0", dict(m=0), None, regs.REJ_M),
    ("M 9", dict(m=9), None, regs.REJ_M),
    ("DESC0 bit 23", {}, (1 << 23, 0, 0, 0), regs.REJ_RESERVED),
    ("DESC0 bit 31", {}, (1 << 31, 0, 0, 0), regs.REJ_RESERVED),
    ("DESC1 bit 9", {}, (0, 1 << 9, 0, 0), regs.REJ_RESERVED),
    ("DESC1 bit 25", {}, (0, 1 << 25, 0, 0), regs.REJ_RESERVED),
    ("DESC3 bit 8", {}, (0, 0, 0, 1 << 8), regs.REJ_RESERVED),
    ("first PRB and layers", dict(first_prb=273, layers=0), None, regs.REJ_FIRST_PRB),
    ("delta and M", dict(delta=20, m=0), None, regs.REJ_DELTA),
]


@cocotb.test()
async def test_descriptor_ranges(dut):
    env = await setup(dut, 53)
    base = Job(layers=2, mods=(1, 2) + (0,) * 6, m=3, c=40, tag=7, first_prb=10, prb_count=1)
    rejects = 0
    for name, changes, reserved, code in REJECTIONS:
        job = base.with_(tag=60 + rejects, **changes)
        await env.push_words(words_of(env, job, reserved or (0, 0, 0, 0)), job.tag, expect_reason=code)
        rejects += 1

        # Check the log entry and that no record was written
        entry0 = await env.read(regs.LOG0)
        entry1 = await env.read(regs.LOG1)
        await env.write(regs.LOG_POP, 0)
        events = regs.field(entry0, "LOG0_EVENTS")
        if (not entry0 & regs.LOG0_VALID or events != 1 << regs.EV_DESC_REJECT
                or regs.field(entry0, "LOG0_SOURCE") != regs.SRC_CTL
                or regs.field(entry0, "LOG0_REASON") != code
                or regs.field(entry1, "LOG1_TAG") != job.tag
                or regs.field(entry1, "LOG1_PRB") != job.first_prb & 0x1FF):
            raise CheckError(f"{name}: log entry {entry0:#010x} {entry1:#010x}")
        status = await env.status()
        if status["records"] or status["queued"]:
            raise CheckError(f"{name}: STATUS {status} after a rejected push")
        dut._log.info("%s rejected with code %d", name, code)
    count = await env.read(regs.event_count(regs.EV_DESC_REJECT))
    if count != rejects:
        raise CheckError(f"DESC_REJECT count {count}, expected {rejects}")

    # Accept the full 273-PRB job, refuse its tag again, then flush it out of the queue
    full = base.with_(tag=90, first_prb=0, prb_count=273)
    await env.push(full)
    await env.push(base.with_(tag=90), expect_reason=regs.REJ_DUP_TAG)
    flushed = env.expect(JobStim(job=full, prbs=[]), res=set())
    flushed.aborted = True
    await env.write(regs.CONTROL, regs.CONTROL_ABORT | regs.CONTROL_FLUSH)
    await env.check_record(flushed)
    dut._log.info("273-PRB job accepted and flushed")

    # Run the last PRB of the range
    job = base.with_(tag=91, first_prb=272, prb_count=1)
    await env.run_job(make_stimulus(job, 5301))
    await env.finish()
