"""Top-level tests of a queued job skipped by the channel stream."""

import random

import cocotb
from cocotb.triggers import ClockCycles

import tdm_regs as regs
from tdm_top_env import RE_PER_PRB, CheckError, make_stimulus, random_job, setup
from test_top_errors import RECOVERY_LIMIT, clear_events, read_events, report_recovery

# Cycles allowed from the data of a run to idle, for 24 PRBs sent clean
RUN_LIMIT = 80000

# PRBs of the skipped job that leave before the abort is written
PRBS_BEFORE_ABORT = 4

# Cycles for which the output is held while a skipped job is erased
OUTPUT_HOLD = 5000


def skip_jobs(rng, tag, prb_count):
    """The job that the channel stream skips, and the queued job whose tag it starts."""
    skipped = random_job(rng, layers=3, mods=(1, 2, 0) + (0,) * 5, m=4, prb_count=prb_count,
                         tag=tag, first_prb=20, lll_en=1, adaptive_en=1)
    tagged = random_job(rng, layers=4, mods=(2, 1, 3, 0) + (0,) * 4, m=4, prb_count=2,
                        tag=tag + 1, first_prb=150, lll_en=1, adaptive_en=1)
    return skipped, tagged


async def queue_pair(env, jobs, seeds, skip, skip_re=False):
    """Push both jobs and stream them, with the channel of the first left out when `skip`.

    With `skip_re` the RE stream leaves the first job out as well.
    """
    stims = [make_stimulus(job, seed, ebn0_db=18.0) for job, seed in zip(jobs, seeds)]
    for stim in stims:
        await env.push(stim.job)
    if skip:
        for prb in stims[0].prbs:
            prb.erased = True
            prb.re_erased = skip_re
    expects = [env.expect(stim) for stim in stims]
    channel, received = env.job_beats(stims[0])
    env.send(stims[0], [] if skip else channel, [] if skip_re else received)
    env.send(stims[1])
    return expects


async def run_pair(env, jobs, seeds, skip, skip_re=False):
    """Run both jobs and return the cycles to idle from the data, the event and the last beat."""
    await clear_events(env)
    start = env.cycle
    expects = await queue_pair(env, jobs, seeds, skip, skip_re)

    # Poll the channel framing count, the sources and STATUS until idle
    event_cycle = None
    sent_cycle = None
    while True:
        if event_cycle is None and await env.read(regs.event_count(regs.EV_FRAMING_CH)):
            event_cycle = env.cycle
        if sent_cycle is None and env.ch_source.idle() and env.re_source.idle():
            sent_cycle = env.cycle
        if (await env.status())["idle"]:
            break
        if env.cycle - start > RUN_LIMIT:
            raise CheckError(f"not idle {RUN_LIMIT} cycles after the data started")
    idle_cycle = env.cycle
    for job_expect in expects:
        await env.check_record(job_expect)

    # Check the events: one framing report and every skipped PRB erased, or none of either
    events = await read_events(env)
    prb_count = jobs[0].prb_count
    want = (1, int(skip_re), prb_count) if skip else (0, 0, 0)
    seen = (events[regs.EV_FRAMING_CH], events[regs.EV_FRAMING_RE], events[regs.EV_PRB_ERASED])
    env.log.info("%s: FRAMING_CH, FRAMING_RE and PRB_ERASED counts %s", "skipped" if skip else
                 "clean", seen)
    if seen != want:
        raise CheckError(f"FRAMING_CH, FRAMING_RE and PRB_ERASED counts {seen}, expected {want} "
                         f"(all event counts {events})")
    if skip and expects[0].erased_seen != prb_count * RE_PER_PRB:
        raise CheckError(f"{expects[0].erased_seen} erased REs of the skipped job left, expected "
                         f"{prb_count * RE_PER_PRB}")
    from_event = None if event_cycle is None else idle_cycle - event_cycle
    return idle_cycle - start, from_event, idle_cycle - sent_cycle


async def run_skip(dut, seed, prb_count, skip_re=False):
    # Keep the streams free of pauses, so that the idle times compare
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(seed)
    skipped, tagged = skip_jobs(rng, 10, prb_count)
    seeds = (seed * 100, seed * 100 + 1)

    # Time the same jobs sent clean
    reference, _, reference_tail = await run_pair(env, (skipped, tagged), seeds, skip=False)
    dut._log.info("clean: %d and %d PRBs, idle after %d cycles, %d after the last input beat",
                  prb_count, tagged.prb_count, reference, reference_tail)

    # Skip the first job, with the same data under new tags
    jobs = (skipped.with_(tag=20), tagged.with_(tag=21))
    cycles, from_event, tail = await run_pair(env, jobs, seeds, skip=True, skip_re=skip_re)
    dut._log.info("skipped job of %d PRBs%s: idle after %d cycles, %d after the framing event, "
                  "%d after the last input beat, %d against the clean run", prb_count,
                  " on both streams" if skip_re else "", cycles,
                  from_event, tail, cycles - reference)
    report_recovery(env, f"skipped job of {prb_count} PRBs", cycles - reference)

    # Run a clean job after the skip
    await env.run_job(make_stimulus(tagged.with_(tag=30), seed + 1, ebn0_db=18.0))
    await env.finish()


@cocotb.test()
async def test_skipped_job(dut):
    await run_skip(dut, 141, 24)


@cocotb.test()
async def test_skipped_job_8(dut):
    await run_skip(dut, 142, 8)


@cocotb.test()
async def test_skipped_job_12(dut):
    await run_skip(dut, 143, 12)


@cocotb.test()
async def test_skipped_job_both(dut):
    await run_skip(dut, 145, 24, skip_re=True)


@cocotb.test()
async def test_skipped_job_held(dut):
    env = await setup(dut, 146, input_gaps=0.2, backpressure=0.0)
    rng = random.Random(146)
    jobs = skip_jobs(rng, 10, 24)
    await clear_events(env)

    # Hold the output while the skipped job is erased, then release it with backpressure
    env.hold_output(True)
    expects = await queue_pair(env, jobs, (14600, 14601), skip=True)
    await ClockCycles(dut.clk, OUTPUT_HOLD)
    dut._log.info("output released after %d cycles, %d REs of the skipped job out", OUTPUT_HOLD,
                  expects[0].seen)
    env.set_pauses(0.2, 0.3)
    for job_expect in expects:
        await env.check_record(job_expect)
    events = await read_events(env)
    seen = (events[regs.EV_FRAMING_CH], events[regs.EV_FRAMING_RE], events[regs.EV_PRB_ERASED])
    dut._log.info("FRAMING_CH, FRAMING_RE and PRB_ERASED counts %s", seen)
    if seen != (1, 0, jobs[0].prb_count):
        raise CheckError(f"FRAMING_CH, FRAMING_RE and PRB_ERASED counts {seen}, expected "
                         f"(1, 0, {jobs[0].prb_count})")

    # Run a clean job after the skip
    await env.run_job(make_stimulus(jobs[1].with_(tag=30), 14602, ebn0_db=18.0))
    await env.finish()


@cocotb.test()
async def test_skipped_job_abort(dut):
    env = await setup(dut, 144, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(144)
    jobs = skip_jobs(rng, 10, 24)
    await clear_events(env)
    expects = await queue_pair(env, jobs, (14400, 14401), skip=True)

    # Wait until the erased PRBs of the skipped job are leaving
    waited = 0
    while expects[0].seen < PRBS_BEFORE_ABORT * RE_PER_PRB:
        await ClockCycles(dut.clk, 1)
        waited += 1
        if waited > RUN_LIMIT:
            raise CheckError(f"{expects[0].seen} REs of the skipped job left within {RUN_LIMIT} "
                             f"cycles")
    if expects[0].done.is_set():
        raise CheckError("the skipped job ended before the abort")
    dut._log.info("abort and flush written with %d of %d REs of the skipped job out",
                  expects[0].seen, expects[0].res_expected)

    # Abort and flush, and stop both streams as the upstream would
    for job_expect in expects:
        job_expect.aborted = True
    start = env.cycle
    await env.write(regs.CONTROL, regs.CONTROL_ABORT | regs.CONTROL_FLUSH)
    env.ch_source.clear()
    env.re_source.clear()
    await env.wait_idle()
    cycles = env.cycle - start
    dut._log.info("abort with a skipped job: idle %d cycles after the abort write (limit %d)",
                  cycles, RECOVERY_LIMIT)

    # Match the two ABORTED records by tag, because a flushed job may report first
    by_tag = {job_expect.job.tag: job_expect for job_expect in expects}
    records = [await env.read_record() for _ in expects]
    await ClockCycles(dut.clk, 10)
    for record in records:
        job_expect = by_tag.pop(record["tag"], None)
        if job_expect is None:
            raise CheckError(f"completion record of tag {record['tag']} not expected: {record}")
        want = job_expect.record()
        if record != want:
            differ = {key: (want[key], record[key]) for key in want if want[key] != record[key]}
            raise CheckError(f"completion record of tag {record['tag']} differs "
                             f"(field: expected, seen) {differ}")
        dut._log.info("record of tag %d: ABORTED, %d REs, %d erased", record["tag"],
                      record["re_count"], record["erased_count"])
    for job_expect in expects:
        env.scoreboard.drop_aborted(job_expect)
    report_recovery(env, "abort with a skipped job", cycles)
    events = await read_events(env)
    if events[regs.EV_FRAMING_CH] != 1 or events[regs.EV_ABORT] != 1:
        raise CheckError(f"FRAMING_CH and ABORT counts {events[regs.EV_FRAMING_CH]} and "
                         f"{events[regs.EV_ABORT]}, expected 1 and 1")

    # Run a clean job after the abort
    await ClockCycles(dut.clk, 10)
    await env.run_job(make_stimulus(jobs[1].with_(tag=30), 14402, ebn0_db=18.0))
    await env.finish()
