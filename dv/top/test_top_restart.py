"""Top-level tests of the restart after an abort and of tlast on a first beat."""

import random

import cocotb
from cocotb.triggers import ClockCycles

import tdm_regs as regs
from tdm_model import stream
from tdm_model.framing import FramingModel, ended_by_abort
from tdm_top_env import (RE_PER_PRB, CheckError, TopEnv, clock_cycle, drain_log, make_stimulus,
                         random_job)
from test_top_errors import RECOVERY_LIMIT, clear_events, read_events

# REs of the running job that leave before the abort of the first case
RES_BEFORE_ABORT = 10

# Cycles from the taken start-of-job beat to the abort write
ABORT_DELAY = 122

# Cycles within which a record or a start must arrive in a case that hangs on a fault
HANG_LIMIT = 8000

# Cycles for which the channel port must stay closed before the held skip is aborted
HELD_CYCLES = 100


async def start_env(dut, seed):
    """Environment with beat sources on both inputs and the output always ready."""
    env = TopEnv(dut, seed)
    await env.start(beat_sources=True)
    identifier = await env.read(regs.ID)
    if identifier != regs.ID_VALUE:
        raise CheckError(f"ID reads {identifier:#010x}")
    env.count_output()
    await clear_events(env)
    return env


def qpsk_job(rng, tag, prb_count, first_prb):
    return random_job(rng, layers=1, mods=(0,) * 8, m=4, prb_count=prb_count, tag=tag,
                      first_prb=first_prb)


def wide_job(rng, tag, prb_count, first_prb):
    return random_job(rng, layers=8, mods=(1, 2, 0, 1, 2, 0, 1, 2), m=8, prb_count=prb_count,
                      tag=tag, first_prb=first_prb)


def model_beats(stim):
    """Beats of a job as the model's beat records, for the framing model."""
    channel = []
    received = []
    for index, prb in enumerate(stim.prbs):
        number = stim.job.first_prb + index
        start = index == 0
        channel += stream.channel_beats(prb.H_q, prb.nvar_q, number, soj=start, tag=stim.job.tag)
        received += stream.re_beats(prb.y_q, number, soj=start, tag=stim.job.tag)
    return channel, received


def as_lists(beats):
    return [[beat.tdata, beat.tuser, beat.tlast] for beat in beats]


def flat_beats(env, stim):
    """Channel and RE beats of a whole job as two flat lists."""
    channel, received = env.job_beats(stim)
    return [beat for prb in channel for beat in prb], [beat for prb in received for beat in prb]


class StreamModel(FramingModel):
    def __init__(self, jobs, kind):
        super().__init__(jobs, kind)
        self.kind = kind

    def outcome(self, tag):
        for outcome in self.started:
            if outcome.job.tag == tag:
                return outcome
        raise CheckError(f"the {self.kind} framing model started no job of tag {tag}")


def split_model(kind, jobs, sent, taken, effect, resent=()):
    """Framing model of one stream fed the beats taken before and after the abort."""
    model = StreamModel(jobs, kind)
    early = sum(cycle < effect for cycle, _, _ in taken)
    model.feed(sent[:early])
    model.abort()
    model.feed(sent[early:len(taken)] + list(resent))
    return model


def feed_abort(env, jobs, before, effect, after):
    """Framing models of both streams, fed the beats taken around an abort and then `after`."""
    sources = {"ch": env.ch_source, "re": env.re_source}
    return {kind: split_model(kind, jobs, sent, sources[kind].taken, effect, resent)
            for kind, sent, resent in zip(("ch", "re"), model_beats(before), model_beats(after))}


def take_erasures(models, stim):
    """Mark the PRBs of a job erased on each stream as the framing models erase them."""
    tag = stim.job.tag
    for index, prb in enumerate(stim.prbs):
        prb.erased = models["ch"].outcome(tag).prbs[index].erased
        prb.re_erased = models["re"].outcome(tag).prbs[index].erased


async def wait_for(dut, what, condition, limit):
    waited = 0
    while not condition():
        await ClockCycles(dut.clk, 1)
        waited += 1
        if waited > limit:
            raise CheckError(f"{what} did not happen within {limit} cycles")
    return waited


async def read_records(env, expects, start, limit=RECOVERY_LIMIT):
    """Read one record per job, matched by tag, all within `limit` cycles of `start`."""
    by_tag = {job_expect.job.tag: job_expect for job_expect in expects}
    for _ in expects:
        remaining = limit - (env.cycle - start)
        try:
            if remaining <= 0:
                raise CheckError("no time left")
            record = await env.read_record(remaining)
        except CheckError:
            status = await env.status()
            raise CheckError(f"records of tags {sorted(by_tag)} not written within {limit} cycles "
                             f"of the abort write, STATUS {status}") from None
        job_expect = by_tag.pop(record["tag"], None)
        if job_expect is None:
            raise CheckError(f"record of tag {record['tag']} not expected: {record}")
        if job_expect.aborted:
            await ClockCycles(env.dut.clk, 10)
            env.scoreboard.drop_aborted(job_expect)
        want = job_expect.record()
        if record != want:
            differ = {key: (want[key], record[key]) for key in want if want[key] != record[key]}
            raise CheckError(f"record of tag {record['tag']} differs (field: expected, seen) "
                             f"{differ}")
        env.log.info("record of tag %d: status %d, %d REs, %d erased, %d cycles after the abort "
                     "write", record["tag"], record["status"], record["re_count"],
                     record["erased_count"], env.cycle - start)
    return env.cycle - start


async def check_record(env, job_expect, limit=HANG_LIMIT):
    """Check the next record, and report STATUS when it does not come."""
    try:
        await env.check_record(job_expect, limit)
    except CheckError as error:
        status = await env.status()
        raise CheckError(f"tag {job_expect.job.tag}: {error}, STATUS {status}") from None


async def check_events(env, want):
    """Compare the named event counters with the expected counts."""
    events = await read_events(env)
    seen = {name: events[getattr(regs, f"EV_{name}")] for name in want}
    env.log.info("event counts %s", seen)
    if seen != want:
        raise CheckError(f"event counts {seen}, expected {want} (all counts {events})")


async def check_idle(env, start, what):
    """Poll STATUS from `start` until idle, within the recovery limit."""
    while True:
        status = await env.status()
        if status["idle"]:
            break
        if env.cycle - start > RECOVERY_LIMIT:
            raise CheckError(f"{what}: not idle {RECOVERY_LIMIT} cycles after the abort, "
                             f"STATUS {status}")
    cycles = env.cycle - start
    env.log.info("%s: idle %d cycles after the abort write (limit %d)", what, cycles,
                 RECOVERY_LIMIT)
    return cycles


async def clean_job(env, rng, tag, seed):
    """Run one job bit-exact against the model after the fault."""
    job = random_job(rng, layers=4, mods=(2, 1, 3, 0) + (0,) * 4, prb_count=2, tag=tag,
                     first_prb=150, lll_en=1, adaptive_en=1)
    await env.run_job(make_stimulus(job, seed, ebn0_db=18.0))
    await env.finish()


async def abort_now(env, expects):
    """Mark the jobs ended, write the abort, and stop offering beats on both streams.

    Returns the cycle of the write call and the cycle in which the write took effect.
    """
    for job_expect in expects:
        job_expect.aborted = True
    written = env.cycle
    effect = await env.abort()
    env.ch_source.clear()
    env.re_source.clear()
    return written, effect


def check_model(env, what, ended, want_ended, queued=None, want_queued=()):
    tags = [job.tag for job in ended]
    env.log.info("%s: the model ends tags %s", what, tags)
    if tags != list(want_ended) or (queued is not None
                                    and [job.tag for job in queued] != list(want_queued)):
        raise CheckError(f"{what}: the model ends tags {tags}, the test expects {list(want_ended)}")


async def push_jobs(env, jobs, seed):
    """Stimuli of the jobs, seeded from the test seed, with every job pushed."""
    stims = [make_stimulus(job, 100 * seed + index) for index, job in enumerate(jobs)]
    for stim in stims:
        await env.push(stim.job)
    return stims


async def abort_and_report(env, first, detail=""):
    """Abort A, then log how many of its REs left and the STATUS that follows."""
    written, effect = await abort_now(env, [first])
    status = await env.status()
    env.dut._log.info("abort took effect in cycle %d with %d REs of A out%s, STATUS %s", effect,
                      env.res_left.get(first.job.tag, 0), detail, status)
    return written, effect, status


async def abort_after_res(env, stim):
    """Send A at full rate and abort it once some of its REs have left."""
    tag = stim.job.tag
    first = env.expect(stim)
    env.send(stim)
    await wait_for(env.dut, "the first REs of A",
                   lambda: env.res_left.get(tag, 0) >= RES_BEFORE_ABORT, HANG_LIMIT)
    _, effect, status = await abort_and_report(env, first)
    return first, effect, status


async def model_skip(env, jobs, stims, effect):
    """Framing models of A around the abort and then C, with B erased as they erase it."""
    await wait_for(env.dut, "the last offered beat of A", lambda: env.ch_source.empty()
                   and env.re_source.empty(), RECOVERY_LIMIT)
    models = feed_abort(env, jobs, stims[0], effect, stims[2])
    take_erasures(models, stims[1])
    return models


# After an abort, a start-of-job beat of a queued job behind the head

@cocotb.test()
async def test_restart_later_job(dut):
    env = await start_env(dut, 501)
    rng = random.Random(501)
    jobs = [qpsk_job(rng, 1, 2, 10), qpsk_job(rng, 2, 1, 40), qpsk_job(rng, 3, 1, 60)]
    stims = await push_jobs(env, jobs, 501)
    dut._log.info("jobs A, B and C pushed with tags 1, 2 and 3")

    # Run A at full rate and abort it once some of its REs have left
    first, effect, status = await abort_after_res(env, stims[0])
    if status["queued"] != 2:
        raise CheckError(f"{status['queued']} jobs queued after the abort, expected B and C")

    # Expect what the framing model makes of C's start behind B
    models = await model_skip(env, jobs, stims, effect)
    if not stims[1].prbs[0].erased or models["ch"].outcome(3).prbs[0].erased:
        raise CheckError("the model does not skip B for C's start-of-job beat")
    expects = [env.expect(stims[1]), env.expect(stims[2])]

    # Send only C, each stream from its start-of-job beat
    dut._log.info("C sent on both streams, B never")
    env.send(stims[2])
    await check_record(env, first)
    for job_expect in expects:
        await check_record(env, job_expect)
    await env.wait_idle(limit=HANG_LIMIT)
    await check_events(env, {"FRAMING_CH": models["ch"].events, "FRAMING_RE": models["re"].events,
                             "PRB_ERASED": len(stims[1].prbs), "ABORT": 1})
    await clean_job(env, rng, 4, 50104)


# A start-of-job beat taken by the channel port before an abort

async def abort_after_next_start(env, jobs, stims, what, want_ended, want_queued):
    """Abort once the channel port took A whole and B's start-of-job beat, with A's first REs."""
    channel, received = flat_beats(env, stims[0])
    env.ch_source.send_beats(channel + flat_beats(env, stims[1])[0][:1])
    env.re_source.send_beats(received[:4 * RES_BEFORE_ABORT])
    tag = stims[1].job.tag
    await wait_for(env.dut, f"the start-of-job beat of tag {tag} taken",
                   lambda: tag in [taken for _, taken in env.ch_source.starts_taken()], HANG_LIMIT)
    env.log.info("channel port took A and the start-of-job beat of B, RE port %d beats",
                 len(env.re_source.taken))
    await ClockCycles(env.dut.clk, ABORT_DELAY)

    # Abort and let the model end the jobs whose start was taken
    expects = [env.expect(stims[0]), env.expect(stims[1], res=set())]
    written, effect = await abort_now(env, expects)
    ended, queued = ended_by_abort(jobs, env.ch_source.starts_taken(), effect)
    check_model(env, what, ended, want_ended, queued, want_queued)
    return expects, written


@cocotb.test()
async def test_restart_taken_start(dut):
    env = await start_env(dut, 511)
    rng = random.Random(511)
    jobs = [qpsk_job(rng, 11, 8, 10), qpsk_job(rng, 12, 10, 100)]
    stims = await push_jobs(env, jobs, 511)

    # Abort after B's start was taken, then send nothing more of A or B
    expects, written = await abort_after_next_start(env, jobs, stims, "taken start of B",
                                                    (11, 12), ())

    # Expect both ABORTED records, B with zero counts, and idle within the recovery limit
    await read_records(env, expects, written)
    await check_idle(env, written, "abort after B's start")
    await check_events(env, {"FRAMING_CH": 0, "FRAMING_RE": 0, "ABORT": 1})
    await clean_job(env, rng, 13, 51102)


@cocotb.test()
async def test_restart_taken_start_next(dut):
    env = await start_env(dut, 521)
    rng = random.Random(521)
    jobs = [qpsk_job(rng, 21, 8, 10), qpsk_job(rng, 22, 10, 100), qpsk_job(rng, 23, 2, 200)]
    stims = await push_jobs(env, jobs, 521)
    expects, written = await abort_after_next_start(env, jobs, stims, "taken start of B, C queued",
                                                    (21, 22), (23,))

    # Restart both streams at once with C, which is still queued
    last = env.expect(stims[2])
    env.send(stims[2])
    dut._log.info("C sent on both streams after the abort")
    await read_records(env, expects, written)
    await check_record(env, last)
    await env.wait_idle(limit=HANG_LIMIT)
    await check_events(env, {"FRAMING_CH": 0, "FRAMING_RE": 0, "ABORT": 1})
    await clean_job(env, rng, 24, 52103)


@cocotb.test()
async def test_restart_held_skip(dut):
    env = await start_env(dut, 531)
    rng = random.Random(531)
    jobs = [qpsk_job(rng, 31, 4, 10), qpsk_job(rng, 32, 10, 100), qpsk_job(rng, 33, 2, 200)]
    stims = await push_jobs(env, jobs, 531)

    # Cut A after its first PRB with C's start, which skips B and fills the channel buffer
    channel, received = flat_beats(env, stims[0])
    env.ch_source.send_beats(channel[:33] + flat_beats(env, stims[2])[0])
    env.re_source.send_beats(received[:576])
    for prb in stims[0].prbs[1:]:
        prb.erased = True
    first = env.expect(stims[0], res={(0, index) for index in range(RE_PER_PRB)})
    await wait_for(dut, "the first PRB of A out", lambda: env.res_left.get(31, 0) >= RE_PER_PRB,
                   HANG_LIMIT)
    closed = 0

    def port_held():
        nonlocal closed
        closed = 0 if int(dut.s_axis_ch_tready.value) else closed + 1
        return closed >= HELD_CYCLES
    await wait_for(dut, "the channel port held", port_held, HANG_LIMIT)
    if 33 not in [tag for _, tag in env.ch_source.starts_taken()]:
        raise CheckError("the channel port held before it took C's start-of-job beat")
    dut._log.info("channel port held for %d cycles after %d beats, C's start taken",
                  HELD_CYCLES, len(env.ch_source.taken))

    # Abort, and expect B and C ended with A because C's start was taken
    expects = [first] + [env.expect(stim, res=set()) for stim in stims[1:]]
    written, effect = await abort_now(env, expects)
    ended, queued = ended_by_abort(jobs[1:], env.ch_source.starts_taken(), effect)
    check_model(env, "held skip", ended, (32, 33), queued, ())
    await read_records(env, expects, written)
    await check_idle(env, written, "abort of a held skip")
    await check_events(env, {"ABORT": 1})
    await clean_job(env, rng, 34, 53103)


@cocotb.test()
async def test_restart_re_start_resent(dut):
    env = await start_env(dut, 541)
    rng = random.Random(541)
    jobs = [wide_job(rng, 41, 2, 10), qpsk_job(rng, 42, 1, 100)]
    stims = await push_jobs(env, jobs, 541)

    # Send A whole, then only B's start on the RE stream
    channel, received = flat_beats(env, stims[0])
    next_channel, next_received = flat_beats(env, stims[1])
    env.ch_source.send_beats(channel)
    env.re_source.send_beats(received + next_received[:1])
    first = env.expect(stims[0])
    await wait_for(dut, "the RE beats of A taken",
                   lambda: len(env.re_source.taken) >= len(received), HANG_LIMIT)
    await ClockCycles(dut.clk, 20)
    taken = "taken" if env.re_source.empty() else "not taken"
    written, effect, status = await abort_and_report(env, first,
                                                     f", B's start {taken} by the RE port")
    if status["queued"] != 1:
        raise CheckError(f"{status['queued']} jobs queued after the abort, expected B")
    await read_records(env, [first], written)

    # Restart both streams with B, and send its start-of-job beat again if it was taken before
    last = env.expect(stims[1])
    env.ch_source.send_beats(next_channel)
    await wait_for(dut, "the offered RE beat taken", env.re_source.empty, HANG_LIMIT)
    later = [cycle for cycle, _, _ in env.re_source.taken if cycle >= effect]
    env.re_source.send_beats(next_received[len(later):])
    dut._log.info("B sent on both streams, RE stream from beat %d", len(later))
    await check_record(env, last)
    await env.wait_idle(limit=HANG_LIMIT)
    await check_events(env, {"FRAMING_CH": 0, "FRAMING_RE": 0, "ABORT": 1})
    await clean_job(env, rng, 43, 54102)


# tlast on the first beat of a PRB

async def run_sop_tlast(dut, seed, kind):
    env = await start_env(dut, seed)
    rng = random.Random(seed)
    event_class = regs.EV_FRAMING_CH if kind == "ch" else regs.EV_FRAMING_RE
    length = 33 if kind == "ch" else 576
    for round_index, fault_prb in enumerate((1, 0)):
        tag = 10 * (round_index + 1)
        jobs = [random_job(rng, layers=2, mods=(1, 2) + (0,) * 6, m=4, prb_count=3, tag=tag,
                           first_prb=30),
                random_job(rng, layers=2, prb_count=1, tag=tag + 1, first_prb=90)]
        stims = [make_stimulus(job, seed * 100 + tag + index) for index, job in enumerate(jobs)]

        # Raise tlast on the first beat of one PRB and let the model judge the stream
        beats = [model_beats(stim)[kind == "re"] for stim in stims]
        position = fault_prb * length
        faulty = beats[0][position]
        beats[0][position] = stream.Beat(faulty.tdata, faulty.tuser, 1)
        model = FramingModel(jobs, kind)
        started = model.feed(beats[0] + beats[1])
        erased = 0
        for stim, outcome in zip(stims, started):
            for prb, result in zip(stim.prbs, outcome.prbs):
                erased += result.erased
                if kind == "ch":
                    prb.erased = result.erased
                else:
                    prb.re_erased = result.erased
        number = jobs[0].first_prb + fault_prb
        dut._log.info("%s stream, tlast on the first beat of PRB %d of tag %d: the model erases "
                      "%d PRB with %d framing event", kind, number, tag, erased, model.events)

        # Run both jobs, the other stream clean
        await clear_events(env)
        expects = []
        for stim in stims:
            await env.push(stim.job)
            expects.append(env.expect(stim))
        for stim, job_beats in zip(stims, beats):
            channel, received = flat_beats(env, stim)
            env.ch_source.send_beats(as_lists(job_beats) if kind == "ch" else channel)
            env.re_source.send_beats(as_lists(job_beats) if kind == "re" else received)
        for job_expect in expects:
            await check_record(env, job_expect)
        await env.wait_idle(limit=HANG_LIMIT)

        # Check the counts and the one framing entry of the log
        want = {"FRAMING_CH" if kind == "ch" else "FRAMING_RE": model.events}
        if kind == "ch":
            want["PRB_ERASED"] = erased
        await check_events(env, want)
        framing = [(entry["events"], entry["source"], entry["prb"], entry["tag"])
                   for entry in await drain_log(env)
                   if entry["events"] & (1 << regs.EV_FRAMING_CH | 1 << regs.EV_FRAMING_RE)]
        want_entry = (1 << event_class, regs.SRC_INGEST, number, tag)
        dut._log.info("framing log entries (events, source, PRB, tag) %s", framing)
        if framing != [want_entry]:
            raise CheckError(f"framing log entries {framing}, expected [{want_entry}]")
    await clean_job(env, rng, 99, seed * 100 + 99)


@cocotb.test()
async def test_restart_sop_tlast_ch(dut):
    await run_sop_tlast(dut, 551, "ch")


@cocotb.test()
async def test_restart_sop_tlast_re(dut):
    await run_sop_tlast(dut, 552, "re")


# An abort that meets the start of the next job

# Offsets of the abort's effect cycle from the cycle in which the channel port takes the
# start-of-job beat of the next job
SWEEP_OFFSETS = range(-4, 5)

# Cycles left after the last channel beat of A before the next job is offered
SETTLE_CYCLES = 20

# Beats that a stream's input buffer can hold when the abort takes effect
HELD_BEATS = 2


async def write_latency(env):
    """Cycles from an abort write called just after a clock edge to its effect."""
    await ClockCycles(env.dut.clk, 1)
    called = clock_cycle()
    effect = await env.abort()
    await clear_events(env)
    env.log.info("an abort write takes effect %d cycles after it is called", effect - called)
    return effect - called


async def meet_abort(env, beats, offset, write_delay, take_delay):
    """Offer `beats` on the channel stream and let the abort take effect `offset` cycles after
    the first of them is taken."""
    lead = offset - write_delay + take_delay
    abort_wait = max(0, lead)
    send_wait = abort_wait - lead

    async def offer():
        if send_wait:
            await ClockCycles(env.dut.clk, send_wait)
        env.ch_source.send_beats(beats)

    await ClockCycles(env.dut.clk, 1)
    sender = cocotb.start_soon(offer())
    if abort_wait:
        await ClockCycles(env.dut.clk, abort_wait)
    written = env.cycle
    effect = await env.abort()
    await sender
    return written, effect


def check_accepted(env, job_expect, beats_before):
    """The REs of an ended job that leave are those whose beats were taken before the abort."""
    most = beats_before // 4
    least = max(0, beats_before - HELD_BEATS) // 4
    env.log.info("tag %d: %d REs left, %d RE beats taken before the abort", job_expect.job.tag,
                 job_expect.seen, beats_before)
    if not least <= job_expect.seen <= most:
        raise CheckError(f"tag {job_expect.job.tag}: {job_expect.seen} REs left after the abort, "
                         f"expected {least} to {most} from {beats_before} RE beats taken before it")


async def sweep_point(env, rng, skip, offset, base, write_delay):
    dut = env.dut
    await clear_events(env)
    start = clock_cycle()
    marks = (len(env.ch_source.taken), len(env.re_source.taken))
    jobs = [qpsk_job(rng, base, 2, 10)]
    if skip:
        jobs += [qpsk_job(rng, base + 1, 2, 40), qpsk_job(rng, base + 2, 1, 80)]
    else:
        jobs += [qpsk_job(rng, base + 1, 1, 40)]
    stims = [make_stimulus(job, 1000 * base + index) for index, job in enumerate(jobs)]
    for job in jobs:
        await env.push(job)
    target = stims[-1]
    name = "C's skip" if skip else "B's start"

    # Send A whole on both streams and time the take of its start-of-job beat
    channel, received = flat_beats(env, stims[0])
    first = env.expect(stims[0])
    await ClockCycles(dut.clk, 1)
    sent_at = clock_cycle()
    env.ch_source.send_beats(channel)
    env.re_source.send_beats(received)
    await wait_for(dut, "the channel beats of A taken", env.ch_source.empty, HANG_LIMIT)
    take_delay = [cycle for cycle, _ in env.ch_source.starts_taken() if cycle >= start][0] - sent_at
    await ClockCycles(dut.clk, SETTLE_CYCLES)

    # Meet the next start-of-job beat with the abort
    target_channel, target_received = flat_beats(env, target)
    first.aborted = True
    written, effect = await meet_abort(env, target_channel, offset, write_delay, take_delay)
    env.re_source.clear()
    await wait_for(dut, "the offered beats taken", lambda: env.ch_source.empty()
                   and env.re_source.empty(), HANG_LIMIT)
    starts = [(cycle, tag) for cycle, tag in env.ch_source.starts_taken() if cycle >= start]
    taken_at = [cycle for cycle, tag in starts if tag == target.job.tag]
    if not taken_at or effect - taken_at[0] != offset:
        seen = effect - taken_at[0] if taken_at else None
        raise CheckError(f"{name}: the abort took effect at offset {seen}, expected {offset}")
    dut._log.info("%s at offset %+d: start-of-job beat taken in cycle %d, abort in cycle %d",
                  name, offset, taken_at[0], effect)

    # Let the model end the jobs started before the abort
    ended, queued = ended_by_abort(jobs, starts, effect)
    want = jobs if offset > 0 else jobs[:1]
    check_model(env, f"{name} at offset {offset:+d}", ended, [job.tag for job in want])
    ch_taken = env.ch_source.taken[marks[0]:]
    re_taken = env.re_source.taken[marks[1]:]
    ch_sent = model_beats(stims[0])[0] + model_beats(target)[0]
    re_resent = model_beats(target)[1] if queued else ()
    models = {"ch": split_model("ch", jobs, ch_sent, ch_taken, effect),
              "re": split_model("re", jobs, model_beats(stims[0])[1], re_taken, effect, re_resent)}
    re_before = sum(cycle < effect for cycle, _, _ in re_taken)

    if not queued:
        # Expect zero-count records for B and C and idle within the recovery limit
        expects = [first] + [env.expect(stim, res=set()) for stim in stims[1:]]
        for job_expect in expects:
            job_expect.aborted = True
        await read_records(env, expects, written)
        await check_idle(env, written, f"{name} at offset {offset:+d}")
        check_accepted(env, first, re_before)

        # Accept a missing skip event, because the abort drops a held beat without one
        events = await read_events(env)
        framing = events[regs.EV_FRAMING_CH]
        env.log.info("%d channel framing events, the model raises %d before the abort", framing,
                     models["ch"].events)
        if framing not in (0, models["ch"].events):
            raise CheckError(f"{framing} channel framing events, expected 0 or "
                             f"{models['ch'].events}")
        await check_events(env, {"FRAMING_RE": 0, "PRB_ERASED": 0, "ABORT": 1})

        # Restart with a job pushed after the abort
        restart = make_stimulus(qpsk_job(rng, base + 5, 1, 150), 1000 * base + 5)
        await env.run_job(restart)
        await env.finish()
        return

    # Restart the RE stream with the start of the job that the channel stream took
    expects = []
    for stim in stims[1:]:
        take_erasures(models, stim)
        expects.append(env.expect(stim))
    skipped = [prb.erased and prb.re_erased for stim in stims[1:-1] for prb in stim.prbs]
    if not all(skipped) or any(prb.erased or prb.re_erased for prb in target.prbs):
        raise CheckError(f"{name}: the model does not erase exactly the PRBs of the skipped jobs")
    env.re_source.send_beats(target_received)
    dut._log.info("RE stream restarted on tag %d", target.job.tag)
    await read_records(env, [first], written, HANG_LIMIT)
    check_accepted(env, first, re_before)
    for job_expect in expects:
        await check_record(env, job_expect)
    await env.wait_idle(limit=HANG_LIMIT)
    erased = sum(prb.erased for stim in stims[1:] for prb in stim.prbs)
    await check_events(env, {"FRAMING_CH": models["ch"].events, "FRAMING_RE": models["re"].events,
                             "PRB_ERASED": erased, "ABORT": 1})
    await env.finish()


async def run_sweep(dut, seed, skip):
    env = await start_env(dut, seed)
    rng = random.Random(seed)
    write_delay = await write_latency(env)
    for index, offset in enumerate(SWEEP_OFFSETS):
        await sweep_point(env, rng, skip, offset, 20 + 10 * index, write_delay)


@cocotb.test()
async def test_restart_abort_sweep(dut):
    await run_sweep(dut, 561, skip=False)


@cocotb.test()
async def test_restart_abort_sweep_skip(dut):
    await run_sweep(dut, 562, skip=True)


# After an abort, the RE stream starts a queued later job before the channel stream

# Cycles for which the RE stream waits on C before the channel stream sends it
RE_LEAD_CYCLES = 200


@cocotb.test()
async def test_restart_re_queued_later(dut):
    env = await start_env(dut, 571)
    rng = random.Random(571)
    jobs = [qpsk_job(rng, 71, 1, 10), qpsk_job(rng, 72, 2, 40), qpsk_job(rng, 73, 1, 60)]
    stims = await push_jobs(env, jobs, 571)
    dut._log.info("jobs A, B and C pushed with tags 71, 72 and 73")

    # Abort A once some of its REs have left, without flush
    first, effect, _ = await abort_after_res(env, stims[0])
    ended, queued = ended_by_abort(jobs, env.ch_source.starts_taken(), effect)
    check_model(env, "abort of A", ended, (71,), queued, (72, 73))

    # Let the model judge C's start on both streams, which skips B
    models = await model_skip(env, jobs, stims, effect)
    if not all(prb.erased and prb.re_erased for prb in stims[1].prbs):
        raise CheckError("the model does not erase every PRB of B on both streams")
    if models["ch"].events != 1 or models["re"].events != 1:
        raise CheckError(f"the model raises {models['ch'].events} channel and "
                         f"{models['re'].events} RE framing events, expected one each")
    expects = [env.expect(stims[1]), env.expect(stims[2])]

    # Send C on the RE stream first and hold the channel stream back
    channel, received = flat_beats(env, stims[2])
    env.re_source.send_beats(received)
    await wait_for(dut, "C's start-of-job beat on the RE port",
                   lambda: 73 in [tag for cycle, tag in env.re_source.starts_taken()
                                  if cycle >= effect], HANG_LIMIT)
    await ClockCycles(dut.clk, RE_LEAD_CYCLES)
    re_start = [cycle for cycle, tag in env.re_source.starts_taken() if tag == 73][0]
    waiting = len([cycle for cycle, _, _ in env.re_source.taken if cycle >= re_start])
    dut._log.info("RE port took C's start-of-job beat in cycle %d and %d beats by cycle %d",
                  re_start, waiting, clock_cycle())

    # Start C on the channel stream, which skips B
    env.ch_source.send_beats(channel)
    await wait_for(dut, "C's start-of-job beat on the channel port",
                   lambda: 73 in [tag for _, tag in env.ch_source.starts_taken()], HANG_LIMIT)
    ch_start = [cycle for cycle, tag in env.ch_source.starts_taken() if tag == 73][0]
    if ch_start <= re_start:
        raise CheckError(f"the channel port took C's start in cycle {ch_start}, not after the RE "
                         f"port in cycle {re_start}")
    dut._log.info("channel port took C's start-of-job beat in cycle %d", ch_start)

    # Expect A aborted, B erased whole, C bit-exact and idle within the recovery limit
    await check_record(env, first)
    for job_expect in expects:
        await check_record(env, job_expect)
    await wait_for(dut, "the last RE beat of C", env.re_source.empty, HANG_LIMIT)
    last_beat = env.re_source.taken[-1][0]
    while not (await env.status())["idle"]:
        if clock_cycle() - last_beat > RECOVERY_LIMIT:
            raise CheckError(f"not idle {RECOVERY_LIMIT} cycles after the last RE beat of C")
    dut._log.info("idle %d cycles after the last RE beat of C, %d after its channel start",
                  clock_cycle() - last_beat, clock_cycle() - ch_start)
    await check_events(env, {"FRAMING_CH": models["ch"].events, "FRAMING_RE": models["re"].events,
                             "PRB_ERASED": len(stims[1].prbs), "ABORT": 1})
    await env.finish()
