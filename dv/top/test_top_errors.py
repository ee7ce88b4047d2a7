"""Top-level tests of error detection and recovery."""

import random

import cocotb
from cocotb.triggers import ClockCycles

import tdm_regs as regs
from tdm_top_env import CheckError, allow_replays, make_stimulus, random_job, setup

RECOVERY_LIMIT = 2000
PRBS = 4
FAULT_PRB = 1


def base_job(rng, tag):
    return random_job(rng, layers=3, mods=(1, 2, 0) + (0,) * 5, m=4, prb_count=PRBS, tag=tag,
                      first_prb=20, lll_en=1, adaptive_en=1)


# Beat faults on one PRB, each returns the new beat list

def missing_tlast(beats):
    beats[-1][2] = 0
    return beats


def early_tlast(beats):
    beats[len(beats) // 2][2] = 1
    return beats


def dropped_beat(beats):
    del beats[5]
    return beats


def skipped_prb(beats):
    return []


def stray_job_start(beats):
    # A start-of-job beat with a tag that no job has
    beats[0][1] |= 0x2 | (0xEE << 11)
    return beats


async def read_events(env):
    return [await env.read(regs.event_count(k)) for k in range(regs.EV_CLASSES)]


async def clear_events(env):
    for k in range(regs.EV_CLASSES):
        await env.write(regs.event_count(k), 0)
    while (await env.read(regs.LOG_STATUS)) & ((1 << regs.LOG_STATUS_COUNT_WIDTH) - 1):
        await env.write(regs.LOG_POP, 0)
    await env.write(regs.LOG_STATUS, regs.LOG_STATUS_OVERFLOW)


async def timed_job(env, stim, channel=None, received=None, before=None):
    """Run one job with optional faulty beats and return the cycles from its data to idle."""
    await env.push(stim.job)
    job_expect = env.expect(stim)
    if before is not None:
        await before()
    start = env.cycle
    env.send(stim, channel, received)
    await env.wait_idle(limit=60000)
    cycles = env.cycle - start
    await env.check_record(job_expect)
    return cycles


async def baseline(env, rng, tag, seed):
    job = base_job(rng, tag)
    cycles = await timed_job(env, make_stimulus(job, seed, ebn0_db=18.0))
    env.log.info("baseline job tag %d: idle after %d cycles", tag, cycles)
    return job, cycles


def report_recovery(env, name, added):
    env.log.info("recovery figure for %s: %d cycles added (limit %d)", name, added, RECOVERY_LIMIT)
    if added > RECOVERY_LIMIT:
        raise CheckError(f"{name} adds {added} cycles to the idle time, limit {RECOVERY_LIMIT}")


async def run_framing(dut, seed, stream, fault):
    # Keep the streams free of pauses, so that the idle times compare
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(seed)
    job, reference = await baseline(env, rng, 1, seed)
    event_class = regs.EV_FRAMING_CH if stream == "ch" else regs.EV_FRAMING_RE
    name = fault.__name__.replace("_", " ")
    await clear_events(env)
    stim = make_stimulus(job.with_(tag=10), seed, ebn0_db=18.0)
    channel, received = env.job_beats(stim)
    if stream == "ch":
        channel[FAULT_PRB] = fault(channel[FAULT_PRB])
        stim.prbs[FAULT_PRB].erased = True
    else:
        received[FAULT_PRB] = fault(received[FAULT_PRB])
        stim.prbs[FAULT_PRB].re_erased = True
    cycles = await timed_job(env, stim, channel, received)

    # Check the events: one framing report, and a PRB erasure for the channel stream
    events = await read_events(env)
    if events[event_class] != 1 or (stream == "ch" and events[regs.EV_PRB_ERASED] != 1):
        raise CheckError(f"{stream} {name}: event counts {events}")
    dut._log.info("%s stream, %s: PRB %d erased, idle after %d cycles", stream, name,
                  job.first_prb + FAULT_PRB, cycles)
    report_recovery(env, f"{stream} framing, {name}", cycles - reference)

    # Run a clean job after the fault
    await env.run_job(make_stimulus(job.with_(tag=30), seed + 1, ebn0_db=18.0))
    await env.finish()


@cocotb.test()
async def test_framing_ch_missing_tlast(dut):
    await run_framing(dut, 81, "ch", missing_tlast)


@cocotb.test()
async def test_framing_ch_early_tlast(dut):
    await run_framing(dut, 82, "ch", early_tlast)


@cocotb.test()
async def test_framing_ch_dropped_beat(dut):
    await run_framing(dut, 83, "ch", dropped_beat)


@cocotb.test()
async def test_framing_ch_skipped_prb(dut):
    await run_framing(dut, 84, "ch", skipped_prb)


@cocotb.test()
async def test_framing_ch_stray_job_start(dut):
    await run_framing(dut, 89, "ch", stray_job_start)


@cocotb.test()
async def test_framing_re_stray_job_start(dut):
    await run_framing(dut, 90, "re", stray_job_start)


@cocotb.test()
async def test_framing_wrong_prb_number(dut):
    env = await setup(dut, 94, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(94)
    for index, stream in enumerate(("ch", "re")):
        await clear_events(env)
        job = base_job(rng, 20 + index)
        stim = make_stimulus(job, 9400 + index, ebn0_db=18.0)
        channel, received = env.job_beats(stim)
        beats = channel if stream == "ch" else received

        # Label PRB 1 as PRB 3 and send PRBs 2 and 3 after it
        number = job.first_prb + 3
        beats[1][0][1] = (beats[1][0][1] & ~(0x1FF << 2)) | (number << 2)
        if stream == "ch":
            stim.prbs[3].H_q, stim.prbs[3].nvar_q = stim.prbs[1].H_q, stim.prbs[1].nvar_q
            stim.prbs[1].erased = stim.prbs[2].erased = True
        else:
            stim.prbs[3].y_q = stim.prbs[1].y_q
            stim.prbs[1].re_erased = stim.prbs[2].re_erased = True
        await timed_job(env, stim, channel, received)
        events = await read_events(env)
        framing = events[regs.EV_FRAMING_CH if stream == "ch" else regs.EV_FRAMING_RE]
        if framing < 1:
            raise CheckError(f"{stream} wrong PRB number: event counts {events}")
        dut._log.info("%s stream, PRB 1 labelled 3: PRBs 1 and 2 erased, %d framing events",
                      stream, framing)
    await env.finish()


@cocotb.test()
async def test_framing_job_start_mid_job(dut):
    env = await setup(dut, 95, input_gaps=0.0, backpressure=0.1)
    rng = random.Random(95)
    first = base_job(rng, 31)
    second = base_job(rng, 32).with_(prb_count=2, first_prb=100)
    await env.push(first)
    await env.push(second)
    first_stim = make_stimulus(first, 9501, ebn0_db=18.0)
    second_stim = make_stimulus(second, 9502, ebn0_db=18.0)

    # Cut the channel stream of the first job after PRB 1, the RE stream stays complete
    channel, received = env.job_beats(first_stim)
    for index in (2, 3):
        first_stim.prbs[index].erased = True
    first_expect = env.expect(first_stim)
    second_expect = env.expect(second_stim)
    env.send(first_stim, channel[:2], received)
    env.send(second_stim)
    await env.check_record(first_expect)
    await env.check_record(second_expect)
    dut._log.info("job start in mid-job: PRBs 2 and 3 of the first job erased")
    await env.finish()


@cocotb.test()
async def test_framing_re_missing_tlast(dut):
    await run_framing(dut, 85, "re", missing_tlast)


@cocotb.test()
async def test_framing_re_early_tlast(dut):
    await run_framing(dut, 86, "re", early_tlast)


@cocotb.test()
async def test_framing_re_dropped_beat(dut):
    await run_framing(dut, 87, "re", dropped_beat)


@cocotb.test()
async def test_framing_re_skipped_prb(dut):
    await run_framing(dut, 88, "re", skipped_prb)


async def run_parity(dut, seed, name, arm, event_class):
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(seed)
    job, reference = await baseline(env, rng, 1, seed)
    await clear_events(env)
    stim = make_stimulus(job.with_(tag=10), seed, ebn0_db=18.0)

    # The first word written after arming belongs to PRB 0 of this job
    first = stim.prbs[0]
    if arm == regs.INJECT_CHANNEL_BUFFER:
        first.erased = True
    elif arm == regs.INJECT_RE_BUFFER:
        first.erased_res = {0}
    else:
        first.recomputed = True
        allow_replays([stim], 0, 0)
    await env.write(regs.INJECT, arm)
    cycles = await timed_job(env, stim)
    events = await read_events(env)
    if events[event_class] != 1:
        raise CheckError(f"{name} parity: event counts {events}")
    dut._log.info("%s parity: idle after %d cycles", name, cycles)
    report_recovery(env, f"{name} parity", cycles - reference)

    # Run a clean job after the hit
    await env.run_job(make_stimulus(job.with_(tag=30), seed + 1, ebn0_db=18.0))
    await env.finish()


@cocotb.test()
async def test_parity_channel(dut):
    await run_parity(dut, 91, "channel buffer", regs.INJECT_CHANNEL_BUFFER, regs.EV_PARITY_CH)


@cocotb.test()
async def test_parity_re(dut):
    await run_parity(dut, 92, "RE buffer", regs.INJECT_RE_BUFFER, regs.EV_PARITY_RE)


@cocotb.test()
async def test_parity_state(dut):
    await run_parity(dut, 93, "state buffer", regs.INJECT_STATE_BUFFER, regs.EV_PARITY_STATE)


@cocotb.test()
async def test_state_parity_twice(dut):
    env = await setup(dut, 84, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(84)
    job = random_job(rng, layers=4, prb_count=1, tag=5, lll_en=1, adaptive_en=1)
    stim = make_stimulus(job, 84, ebn0_db=20.0)
    stim.prbs[0].recomputed = True
    stim.prbs[0].erased = True

    async def arm_twice():
        await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
        cocotb.start_soon(rearm())

    async def rearm():
        # Arm again once the first hit is seen, so that the recomputed entry is hit too
        while not await env.read(regs.event_count(regs.EV_PARITY_STATE)):
            await ClockCycles(dut.clk, 2)
        await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
        dut._log.info("state buffer armed again at cycle %d", env.cycle)

    await clear_events(env)
    await timed_job(env, stim, before=arm_twice)
    events = await read_events(env)
    if events[regs.EV_PARITY_STATE] != 2:
        raise CheckError(f"second state parity hit: event counts {events}")

    # Run the same data clean
    await env.run_job(make_stimulus(job.with_(tag=6), 84, ebn0_db=20.0))
    await env.finish()


@cocotb.test()
async def test_abort_recovery(dut):
    env = await setup(dut, 85, input_gaps=0.0, backpressure=0.0)
    rng = random.Random(85)
    worst = 0
    phases = (("before the first RE", 0), ("mid-PRB", 250), ("with the input complete", None))
    for index, (name, wait) in enumerate(phases):
        job = base_job(rng, 40 + index)
        await env.push(job)
        stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=18.0)
        job_expect = env.expect(stim)
        channel, received = env.job_beats(stim)

        # Hold back the RE stream for the first phase, so that nothing has left yet
        env.send(stim, channel, [] if wait == 0 else received)
        if wait is None:
            while not (env.ch_source.idle() and env.re_source.idle()):
                await ClockCycles(dut.clk, 1)
        else:
            await ClockCycles(dut.clk, 100 + wait)
        job_expect.aborted = True
        start = env.cycle
        await env.write(regs.CONTROL, regs.CONTROL_ABORT)
        await env.wait_idle()
        cycles = env.cycle - start
        await env.check_record(job_expect)
        dut._log.info("abort %s: idle after %d cycles, %d REs left", name, cycles, job_expect.seen)
        worst = max(worst, cycles)

        # Flush the beats that the abort left in the sources
        env.ch_source.clear()
        env.re_source.clear()
        await ClockCycles(dut.clk, 10)
    report_recovery(env, "abort", worst)

    # Measure a rejected push, then run the next job bit-exact
    start = env.cycle
    await env.push(base_job(rng, 50).with_(m=0), expect_reason=regs.REJ_M)
    await env.wait_idle()
    report_recovery(env, "bad descriptor", env.cycle - start)
    await env.run_job(make_stimulus(base_job(rng, 51), 8599, ebn0_db=18.0))
    await env.finish()


@cocotb.test()
async def test_abort_streams_apart(dut):
    env = await setup(dut, 96, input_gaps=0.1, backpressure=0.2)
    rng = random.Random(96)
    for flush in (0, 1):
        # Put the channel stream into the second job while the RE stream is in the first
        first = base_job(rng, 60 + 10 * flush).with_(prb_count=3)
        second = base_job(rng, 61 + 10 * flush).with_(prb_count=2, first_prb=150)
        queued = base_job(rng, 62 + 10 * flush).with_(prb_count=1, first_prb=200)
        stims = [make_stimulus(job, rng.getrandbits(32), ebn0_db=18.0) for job in (first, second, queued)]
        expects = []
        for index, stim in enumerate(stims):
            await env.push(stim.job)
            expects.append(env.expect(stim, res=set() if flush and index == 2 else None))
        channel, received = env.job_beats(stims[0])
        env.send(stims[0], channel, received[:1])
        second_channel, _ = env.job_beats(stims[1])
        env.send(stims[1], second_channel, [])
        while not (env.ch_source.idle() and env.re_source.idle()):
            await ClockCycles(dut.clk, 1)
        await ClockCycles(dut.clk, 200)

        # Abort both started jobs
        expects[0].aborted = expects[1].aborted = True
        expects[2].aborted = bool(flush)
        start = env.cycle
        await env.write(regs.CONTROL, regs.CONTROL_ABORT | (regs.CONTROL_FLUSH if flush else 0))
        order = [expects[2], expects[0], expects[1]] if flush else expects[:2]
        for job_expect in order:
            await env.check_record(job_expect)
        dut._log.info("abort%s with the streams in different jobs: records after %d cycles, "
                      "%d REs of the first job left", " and flush" if flush else "",
                      env.cycle - start, expects[0].seen)

        # The queued job runs normally when it was not flushed
        if not flush:
            env.send(stims[2])
            await env.check_record(expects[2])
        await env.wait_idle()
    await env.finish()
