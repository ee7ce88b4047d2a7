"""Top-level tests at the ports."""

import itertools
import random
from collections import Counter
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import tdm_regs as regs
from tdm_model import bittrue, stimulus
from tdm_model.job import Job
from tdm_top_env import (PRB_FLAG_BITS, RE_PER_PRB, U_ABORTED, U_CAPPED, U_ERASED, U_FIRST_RE,
                         U_PRB_SHIFT, U_RANK_DEF, U_TAG_SHIFT, U_TIGHT, U_WATCHDOG, CheckError,
                         JobExpect, JobStim, PrbExpect, TopEnv, TransferLog, bit, check_after_reset,
                         drain_log, make_stimulus, pop_log_entry, random_job, setup, watch_output,
                         watch_read_data)
from test_top_corner import duplicate_columns, model_states
from test_top_errors import clear_events, report_recovery
from test_top_recovery import correlated_channel


def tag_of(user):
    return (user >> U_TAG_SHIFT) & 0xFF


def prb_of(user):
    return (user >> U_PRB_SHIFT) & 0x1FF


def prb_flags(user):
    return tuple(bit(user, position) for position in PRB_FLAG_BITS)


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise CheckError(f"{what} within {limit} cycles")
        await RisingEdge(env.dut.clk)


async def start_env(dut, seed):
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    watch_read_data(env)
    return env


# Watchdog log entries

@cocotb.test()
async def test_watchdog_log(dut):
    env = await start_env(dut, 401)
    rng = random.Random(401)
    await env.configure(watchdog_limit=1)
    await clear_events(env)

    # Count the REs that leave flagged watchdog, by tag and PRB
    flagged = Counter()

    def count_flagged(out):
        if bit(out.users[0], U_WATCHDOG):
            flagged[(tag_of(out.users[0]), prb_of(out.users[0]))] += 1
    watch_output(env, count_flagged)

    # Run one single-PRB job at a time and drain the log while it runs
    checked = 0
    tags = rng.sample(range(256), 16)
    for index, tag in enumerate(tags):
        job = Job(layers=index % 8 + 1, mods=(0,) * 8, m=8, c=rng.randint(16, 255), adaptive_en=0,
                  lll_en=index // 8, delta=75, swap_cap=255, llr_scale=rng.randint(4, 64), tag=tag,
                  first_prb=rng.randint(1, 272), prb_count=1)
        stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=8.0)
        await env.push(job)
        job_expect = env.expect(stim)
        env.send(stim)
        entries = []
        start = env.cycle
        while not await env.read(regs.REC0) & regs.REC0_VALID:
            entries += await drain_log(env)
            if env.cycle - start > 40000:
                raise CheckError(f"no completion record for tag {tag} within 40000 cycles")
        await env.check_record(job_expect)
        await env.wait_idle()
        await ClockCycles(dut.clk, 4)
        entries += await drain_log(env)

        # Check that every watchdog entry names this job and its PRB
        watchdog = [entry for entry in entries if entry["events"] >> regs.EV_WATCHDOG & 1]
        res_flagged = flagged[(tag, job.first_prb)]
        dut._log.info("tag %d, %d layers, PRB %d: %d REs flagged watchdog, %d watchdog log entries",
                      tag, job.layers, job.first_prb, res_flagged, len(watchdog))
        for entry in watchdog:
            if (entry["tag"], entry["prb"]) != (tag, job.first_prb) or entry["source"] != regs.SRC_SEARCH:
                raise CheckError(f"watchdog entry names tag {entry['tag']} PRB {entry['prb']} from "
                                 f"source {entry['source']}, expected tag {tag} PRB {job.first_prb} "
                                 f"from tdm_search")
        if res_flagged and not watchdog:
            raise CheckError(f"{res_flagged} REs of tag {tag} left flagged watchdog without a log entry")
        if watchdog and not res_flagged:
            raise CheckError(f"watchdog entries for tag {tag}, whose REs left without the flag")
        checked += len(watchdog)

    overflow = await env.read(regs.LOG_STATUS) & regs.LOG_STATUS_OVERFLOW
    dut._log.info("%d watchdog entries checked, log overflow %d", checked, bool(overflow))
    if not checked:
        raise CheckError("no watchdog entry was written, so nothing was checked")

    # Run a clean job with the watchdog at its reset value
    await env.configure(watchdog_limit=regs.WATCHDOG_RESET)
    clean = Job(layers=6, mods=(2, 1, 0, 3, 2, 1, 0, 0), m=8, c=64, lll_en=1, tag=tags[0] ^ 0x80,
                first_prb=40, prb_count=1)
    await env.run_job(make_stimulus(clean, 4019, ebn0_db=20.0))
    await env.finish()


# PRB flags of REs erased by an abort

def collect_users(env):
    """tuser words of every RE that leaves, by tag and PRB number."""
    leaving = {}

    def collect(out):
        leaving.setdefault((tag_of(out.users[0]), prb_of(out.users[0])), []).append(out.users)
    watch_output(env, collect)
    return leaving


def res_left(out_log, start):
    return sum(bit(user, U_FIRST_RE) for user in out_log.users[start:])


async def abort_after(env, name, stim, out_log, count=None, offset=None):
    """Run a job and abort it once `count` of its REs have left, or `offset` cycles after its
    beats were queued, then wait for idle and check its record.

    Returns the expected job, the cycles from the abort write to idle and the cycle of the
    write counted from the queueing of the beats.
    """
    await env.push(stim.job)
    job_expect = env.expect(stim)
    start_out = len(out_log)
    queued = env.cycle
    env.send(stim)
    if offset is None:
        await wait_for(env, lambda: res_left(out_log, start_out) >= count, 40000,
                       f"{name}: {count} REs did not leave")
    else:
        await wait_for(env, lambda: env.cycle >= queued + offset, offset + 1,
                       f"{name}: cycle {offset} not reached")

    # Abort and wait for idle
    job_expect.aborted = True
    start = env.cycle
    await env.write(regs.CONTROL, regs.CONTROL_ABORT)
    env.dut._log.info("%s: abort written at cycle %d, %d after the job's beats were queued", name,
                      start, start - queued)
    await env.wait_idle(limit=20000)
    cycles = env.cycle - start
    await env.check_record(job_expect)
    env.ch_source.clear()
    env.re_source.clear()
    await ClockCycles(env.dut.clk, 10)
    return job_expect, cycles, start - queued


def model_prb_flags(prb):
    flags = prb.flags()
    return tuple(flags[position] for position in PRB_FLAG_BITS)


def check_prb_flags(env, name, job_expect, leaving):
    """Check bits 5 to 8 of every PRB of an aborted job.

    Returns the index of the PRB of the first aborted RE and the count of its REs that kept
    their LLRs. A PRB cut inside must carry the model's flags on every RE. A PRB that left
    wholly aborted may have had no RE with state, so it carries the model's flags or none,
    the same on every RE.
    """
    job = job_expect.job
    cut = None
    cut_kept = 0
    zero = (0,) * len(PRB_FLAG_BITS)
    for prb_index, prb in enumerate(job_expect.prbs):
        res = leaving.get((job.tag, prb.number), [])
        values = Counter(prb_flags(user) for users in res for user in users)
        aborted = sum(bit(users[0], U_ABORTED) for users in res)
        kept = sum(not bit(users[0], U_ERASED) for users in res)
        want = model_prb_flags(prb)
        env.dut._log.info("%s: PRB %d, %d REs left (%d with LLRs, %d aborted), bits 5 to 8 %s, "
                          "model %s", name, prb.number, len(res), kept, aborted, dict(values), want)
        if len(values) > 1:
            raise CheckError(f"{name}: bits 5 to 8 differ within PRB {prb.number}: {dict(values)}")
        if cut is None and aborted:
            cut = prb_index
            cut_kept = kept
        allowed = {want} if kept else {want, zero}
        if not set(values) <= allowed:
            raise CheckError(f"{name}: PRB {prb.number} left with bits 5 to 8 {dict(values)}, "
                             f"expected {' or '.join(map(str, sorted(allowed)))}")
    if cut is None:
        raise CheckError(f"{name}: no RE left aborted")
    return cut, cut_kept


async def abort_with_flags(env, name, stim, flag, out_log):
    """Abort after 40 REs of the first PRB and check bits 5 to 8 of every RE that leaves."""
    if not getattr(model_states(stim)[0], {U_CAPPED: "prb_capped", U_RANK_DEF: "rank_def"}[flag]):
        raise CheckError(f"{name}: the model does not flag bit {flag} on the first PRB")
    await clear_events(env)
    leaving = collect_users(env)

    # Abort once 40 REs have left
    job_expect, cycles, _ = await abort_after(env, name, stim, out_log, count=40)
    report_recovery(env, f"abort of a PRB with bit {flag}", cycles)
    cut, kept = check_prb_flags(env, name, job_expect, leaving)
    if cut or not kept:
        raise CheckError(f"{name}: the abort did not cut the first PRB inside (first aborted RE "
                         f"in PRB {job_expect.prbs[cut].number}, {kept} REs before it)")
    env.dut._log.info("%s: idle %d cycles after the abort", name, cycles)

    # Run the same data clean, bit-exact
    await env.run_job(JobStim(job=stim.job.with_(tag=stim.job.tag + 1), prbs=stim.prbs))


def flagged_stimulus(job, channels, flags, seed, ebn0_db):
    """Take the first seed for which the model gives PRB n bit flags[n] on channels[n].

    Channels and flags repeat over the PRBs. A rank-deficient PRB also gets a zero noise
    variance, and only the PRBs that `flags` lists are checked.
    """
    for attempt in range(20):
        order = itertools.count()

        def channel(rng, job):
            return channels[next(order) % len(channels)](rng, job)
        stim = make_stimulus(job, seed + attempt, ebn0_db=ebn0_db, channel=channel)
        for index, prb in enumerate(stim.prbs):
            if flags[index % len(flags)] == U_RANK_DEF:
                prb.nvar_q = 0
        states = model_states(stim)
        if all(states[index].prb_capped if flag == U_CAPPED else states[index].rank_def
               for index, flag in enumerate(flags[:len(states)])):
            return stim
    raise CheckError(f"no stimulus from seed {seed} gives bits {flags} on the first PRBs")


@cocotb.test()
async def test_abort_prb_flags(dut):
    env = await start_env(dut, 501)
    out_log = TransferLog(env, "m_axis_llr")

    # Capped by swap_cap 0 on a correlated channel
    capped = Job(layers=8, mods=(2,) * 8, m=8, c=64, adaptive_en=0, lll_en=1, delta=99, swap_cap=0,
                 llr_scale=16, tag=50, first_prb=30, prb_count=2)
    stim = flagged_stimulus(capped, (correlated_channel(0.9),), (U_CAPPED,), 5010, 23.0)
    await abort_with_flags(env, "capped PRB", stim, U_CAPPED, out_log)

    # Rank deficient by two equal columns and a zero noise variance
    rank = Job(layers=8, mods=(1,) * 8, m=8, c=64, lll_en=0, tag=60, first_prb=200, prb_count=2)
    stim = flagged_stimulus(rank, (duplicate_columns,), (U_RANK_DEF,), 5020, 30.0)
    await abort_with_flags(env, "rank-deficient PRB", stim, U_RANK_DEF, out_log)
    await env.finish()


# Abort swept over the REs of flagged PRBs

# REs of the job that leave before each abort of the sweep. The range takes the cut across the
# end of the first PRB while the search moves from the second PRB into the third, which it
# enters only once that PRB's state is written, about 145 REs into the output.
SWEEP_RES = range(136, 152)

# Cycles after the step of the search into a new PRB at which the abort is also written
STEP_CYCLES = range(-2, 4)


def flagged_prbs(job_expect, leaving):
    """Indices of the PRBs of a job that left with any of bits 5 to 8 set."""
    job = job_expect.job
    return [index for index, prb in enumerate(job_expect.prbs)
            if any(any(prb_flags(user)) for users in leaving.get((job.tag, prb.number), [])
                   for user in users)]


@cocotb.test()
async def test_abort_flags_sweep(dut):
    env = await start_env(dut, 801)
    env.limit_cycles(20000 + 8000 * (len(SWEEP_RES) + 10 + len(STEP_CYCLES)))
    out_log = TransferLog(env, "m_axis_llr")
    leaving = collect_users(env)
    await clear_events(env)

    # Rank-deficient and capped PRBs in turn, so that neighbours differ in bit 5
    job = Job(layers=8, mods=(1,) * 8, m=8, c=64, adaptive_en=0, lll_en=1, delta=99, swap_cap=0,
              llr_scale=16, tag=0, first_prb=120, prb_count=4)
    stim = flagged_stimulus(job, (duplicate_columns, correlated_channel(0.9)),
                            (U_RANK_DEF, U_CAPPED), 8010, 23.0)
    flags = [model_prb_flags(PrbExpect(stim, index, env.cfg)) for index in range(job.prb_count)]
    dut._log.info("PRB flags of the model, bits 5 to 8: %s", flags)
    if any(first == second for first, second in zip(flags, flags[1:])) or not all(map(any, flags)):
        raise CheckError(f"the model flags {flags} leave a PRB unflagged or equal to its neighbour")
    points = []

    async def sweep_point(count=None, offset=None):
        # Abort, check the flags, then run a clean job on the number of the PRB cut
        index = len(points)
        name = f"abort after {count} REs" if offset is None else f"abort at cycle {offset}"
        aborted = JobStim(job=job.with_(tag=2 * index), prbs=stim.prbs)
        job_expect, cycles, written = await abort_after(env, name, aborted, out_log, count, offset)
        report_recovery(env, f"sweep {name}", cycles)
        cut, kept = check_prb_flags(env, name, job_expect, leaving)
        reached = flagged_prbs(job_expect, leaving)
        points.append((written, max(reached, default=-1)))
        dut._log.info("point %d, %s: first aborted RE is RE %d of PRB %d, PRBs with flags %s, idle "
                      "%d cycles after the abort", index, name, kept, job_expect.prbs[cut].number,
                      [job.first_prb + n for n in reached], cycles)
        clean = Job(layers=2, mods=(0,) * 8, m=4, c=64, lll_en=1, delta=75, swap_cap=255,
                    llr_scale=16, tag=2 * index + 1, first_prb=job_expect.prbs[cut].number,
                    prb_count=1)
        await env.run_job(make_stimulus(clean, 8020 + index, ebn0_db=20.0))
        return points[-1][1]

    # Sweep the abort over consecutive counts of REs out
    for count in SWEEP_RES:
        await sweep_point(count=count)

    # Find the abort cycles between which the search stepped into a new PRB
    ordered = sorted(points)
    steps = [(before, after) for before, after in zip(ordered, ordered[1:]) if after[1] > before[1]]
    if len(steps) != 1:
        raise CheckError(f"expected one step of the search into a new PRB, found {steps}")
    (low, low_prb), (high, _) = steps[0]
    dut._log.info("the search steps into PRB %d between abort cycles %d and %d",
                  job.first_prb + low_prb + 1, low, high)

    # Bisect to the first abort cycle that finds the new PRB started
    while high - low > 1:
        middle = (low + high) // 2
        if await sweep_point(offset=middle) > low_prb:
            high = middle
        else:
            low = middle
    dut._log.info("first abort cycle after the step: %d", high)

    # Abort in every cycle around the step, where the search writes the new PRB's flags
    done = {written for written, _ in points}
    for delta in STEP_CYCLES:
        if high + delta not in done:
            await sweep_point(offset=high + delta)
    dut._log.info("%d aborts checked", len(points))

    # Run the flagged job clean, bit-exact
    await env.run_job(JobStim(job=job.with_(tag=200), prbs=stim.prbs))
    await env.finish()


# Watchdog and tightened reports of tdm_search in the same span

# One batch of candidates a stage cuts the noisy REs, and a schedule of one RE a cycle with a low
# watermark tightens every PRB from its first REs
COLLISION_SETTINGS = {"watchdog_limit": 1, "re_interval": 256, "watermark": 4, "tight_shift": 1}

# Noisy REs at the end of a noisy PRB. Only the last 40 or so REs of a PRB are still in the
# stages when the next PRB starts, so the REs before them are kept clean to spare the log.
NOISY_TAIL = 40

# Stages cut over a noisy PRB, as many as the log takes while it is drained
NOISY_CUTS = range(25, 42)

# Jobs of each group, as a letter per PRB: N noisy, C clean
GROUP_LAYOUTS = ("NCN", "CNCNC")

# Cycles after the IDLE interrupt for which the log and the counters must stay still
AFTER_IDLE = 300


def cut_stages(prb, job, cfg, tightened):
    """Stages that the model's watchdog cuts over every RE of a PRB."""
    state = bittrue.prepare(prb.H_q, prb.nvar_q, job)
    _, _, _, loads = bittrue.detect_batch(state, prb.y_q, job, cfg,
                                          np.full(RE_PER_PRB, tightened))
    return int((loads > 8 * cfg.watchdog_limit).sum())


def fixed_channel(channel):
    return lambda rng, job: channel


def collision_stimulus(job, layout, seed, cfg):
    """A job with one PRB per letter of the layout, noisy PRBs cut and clean ones never."""
    single = job.with_(prb_count=1)
    prbs = []
    for index, kind in enumerate(layout):
        for attempt in range(40):
            prb_seed = seed + 100 * index + attempt
            channel = stimulus.rayleigh_channel(np.random.default_rng(prb_seed), job.layers)
            prb = make_stimulus(single, prb_seed, ebn0_db=30.0,
                                channel=fixed_channel(channel)).prbs[0]
            if kind == "C":
                if not cut_stages(prb, job, cfg, False) and not cut_stages(prb, job, cfg, True):
                    break
                continue

            # Give the tail the noise of a low Eb/N0 on the same channel and symbols
            noisy = make_stimulus(single, prb_seed, ebn0_db=2.0 * (attempt % 4) - 2.0,
                                  channel=fixed_channel(channel)).prbs[0]
            noisy.y_q[:RE_PER_PRB - NOISY_TAIL] = prb.y_q[:RE_PER_PRB - NOISY_TAIL]
            prb = noisy
            if cut_stages(prb, job, cfg, True) in NOISY_CUTS:
                break
        else:
            raise CheckError(f"no {kind} PRB found from seed {seed + 100 * index}")
        prbs.append(prb)
    return JobStim(job=job.with_(prb_count=len(layout)), prbs=prbs)


async def log_and_counters(env):
    status = await env.read(regs.LOG_STATUS)
    counts = [await env.read(regs.event_count(k)) for k in range(regs.EV_CLASSES)]
    return regs.field(status, "LOG_STATUS_COUNT"), bool(status & regs.LOG_STATUS_OVERFLOW), counts


def named(entry):
    return entry["tag"], entry["prb"]


async def run_collision_group(env, stims, users, closed):
    """Run jobs back to back, drain the log until the IDLE interrupt and check the entries."""
    dut = env.dut
    await clear_events(env)
    await env.write(regs.IRQ_STATUS, 0xF)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_IDLE)

    # Push every job, then send them back to back
    expects = []
    for stim in stims:
        await env.push(stim.job)
        expects.append(env.expect(stim))
    for stim in stims:
        env.send(stim)

    # Drain the log while the jobs run
    idle = []

    async def watch_idle():
        await RisingEdge(dut.irq)
        idle.append(env.cycle)
    cocotb.start_soon(watch_idle())
    entries = []
    start = env.cycle
    while not idle:
        entry = await pop_log_entry(env)
        if entry is not None:
            if entry["tag"] in closed:
                raise CheckError(f"log entry {entry} names tag {entry['tag']}, whose job went idle")
            entries.append(entry)
        if env.cycle - start > 60000:
            raise CheckError("no IDLE interrupt within 60000 cycles")

    # Check that nothing reaches the log or the counters once the block is idle
    if not (await env.status())["idle"]:
        raise CheckError("IDLE interrupt raised while STATUS.IDLE reads 0")
    at_idle = await log_and_counters(env)
    await ClockCycles(dut.clk, AFTER_IDLE)
    later = await log_and_counters(env)
    if later != at_idle:
        raise CheckError(f"log and counters changed after the IDLE interrupt: (count, overflow, "
                         f"counters) {at_idle} at idle, {later} {AFTER_IDLE} cycles later")
    entries += await drain_log(env)
    for expect in expects:
        await env.check_record(expect)
    closed.update(stim.job.tag for stim in stims)
    _, overflow, counts = at_idle

    # REs that left flagged watchdog or tightened, by tag and PRB in output order
    order = [(stim.job.tag, number) for stim in stims for number in stim.prb_numbers]
    watchdog = [name for name in order
                if any(bit(res[0], U_WATCHDOG) for res in users.get(name, []))]
    tightened = [name for name in order
                 if any(bit(res[0], U_TIGHT) for res in users.get(name, []))]
    dut._log.info("%d PRBs: %d with REs flagged watchdog, %d tightened; %d log entries, overflow "
                  "%d, idle at cycle %d", len(order), len(watchdog), len(tightened), len(entries),
                  overflow, idle[0])

    # A tightened PRB without cuts behind one with cuts is where the reports can meet
    meeting = [name for before, name in zip(order, order[1:])
               if before in watchdog and name in tightened and name not in watchdog]
    if not meeting:
        raise CheckError(f"no tightened PRB without cuts follows a PRB with cuts in {order}")

    # Check the class, source and name of every watchdog and tightened entry
    for entry in entries:
        has_watchdog = entry["events"] >> regs.EV_WATCHDOG & 1
        has_tightened = entry["events"] >> regs.EV_TIGHTENED & 1
        if (has_watchdog or has_tightened) and entry["source"] != regs.SRC_SEARCH:
            raise CheckError(f"entry {entry} reports a search event from source {entry['source']}")
        if has_watchdog and has_tightened:
            raise CheckError(f"entry {entry} holds WATCHDOG and TIGHTENED together")
        if has_watchdog and named(entry) not in watchdog:
            raise CheckError(f"WATCHDOG entry {entry} names a PRB without an RE flagged watchdog")
        if has_tightened and named(entry) not in tightened:
            raise CheckError(f"TIGHTENED entry {entry} names a PRB without a tightened RE")
    classes = [sum(entry["events"] >> k & 1 for entry in entries) for k in range(regs.EV_CLASSES)]
    dut._log.info("WATCHDOG: %d entries, count %d; TIGHTENED: %d entries, count %d; %d tightened "
                  "PRBs without cuts behind PRBs with cuts", classes[regs.EV_WATCHDOG],
                  counts[regs.EV_WATCHDOG], classes[regs.EV_TIGHTENED], counts[regs.EV_TIGHTENED],
                  len(meeting))

    # One tightened report per tightened PRB, which the counter keeps even past an overflow
    if counts[regs.EV_TIGHTENED] != len(tightened):
        raise CheckError(f"EVENT_COUNT[TIGHTENED] is {counts[regs.EV_TIGHTENED]} for "
                         f"{len(tightened)} tightened PRBs")
    if watchdog and not counts[regs.EV_WATCHDOG]:
        raise CheckError(f"REs flagged watchdog in {watchdog} and EVENT_COUNT[WATCHDOG] is zero")
    for k in range(regs.EV_CLASSES):
        if counts[k] < classes[k]:
            raise CheckError(f"EVENT_COUNT[{k}] is {counts[k]} for {classes[k]} entries")
    if overflow:
        dut._log.info("log overflowed, so entries and counters are not compared")
        return len(meeting), overflow

    # Without an overflow the entries hold every report
    if classes != counts:
        raise CheckError(f"event counters {counts} differ from the entries by class {classes}")
    for name in tightened:
        found = sum(entry["events"] >> regs.EV_TIGHTENED & 1 and named(entry) == name
                    for entry in entries)
        if found != 1:
            raise CheckError(f"{found} TIGHTENED entries name tightened PRB {name}")

    # Only the first PRB with cuts is sure of a WATCHDOG entry of its own. A later PRB's cuts can
    # all fall in cycles in which an older RE is cut too, or join a report held behind a
    # tightened one, and then carry the older name.
    if watchdog and not any(entry["events"] >> regs.EV_WATCHDOG & 1 and named(entry) == watchdog[0]
                            for entry in entries):
        raise CheckError(f"no WATCHDOG entry names {watchdog[0]}, the first PRB with cuts")
    unnamed = [name for name in watchdog
               if not any(entry["events"] >> regs.EV_WATCHDOG & 1 and named(entry) == name
                          for entry in entries)]
    if unnamed:
        dut._log.info("PRBs with cuts and no WATCHDOG entry of their own: %s", unnamed)
    return len(meeting), overflow


@cocotb.test()
async def test_event_collision(dut):
    env = await start_env(dut, 901)
    env.limit_cycles(160000)
    await env.configure(**COLLISION_SETTINGS)
    users = collect_users(env)
    closed = set()
    groups = (
        Job(layers=4, mods=(1,) * 8, m=4, c=64, adaptive_en=1, lll_en=1, delta=75, first_prb=10),
        Job(layers=8, mods=(1,) * 8, m=4, c=32, adaptive_en=1, lll_en=1, delta=90, first_prb=60),
        Job(layers=3, mods=(1,) * 8, m=4, c=100, adaptive_en=1, lll_en=0, first_prb=200),
        Job(layers=6, mods=(1,) * 8, m=4, c=48, adaptive_en=1, lll_en=1, delta=75, first_prb=120),
    ) * 3
    totals = Counter()
    for index, base in enumerate(groups):
        stims = [collision_stimulus(base.with_(tag=10 * index + number,
                                               first_prb=base.first_prb + 3 * number),
                                    layout, 9000 + 1000 * index + 100 * number, env.cfg)
                 for number, layout in enumerate(GROUP_LAYOUTS)]
        dut._log.info("group %d: %d layers, M %d, C %d, jobs %s", index, base.layers, base.m, base.c,
                      [(stim.job.tag, layout) for stim, layout in zip(stims, GROUP_LAYOUTS)])
        meeting, overflow = await run_collision_group(env, stims, users, closed)
        totals.update(meeting=meeting, overflow=overflow)
    dut._log.info("%d tightened PRBs without cuts behind PRBs with cuts, log overflow in %d of %d "
                  "groups", totals["meeting"], totals["overflow"], len(groups))
    if totals["overflow"] * 2 > len(groups):
        raise CheckError("the log overflowed in most groups, so few entries were compared")

    # Run a clean job at the reset settings
    await env.write(regs.IRQ_ENABLE, 0)
    await env.configure(watchdog_limit=regs.WATCHDOG_RESET, re_interval=regs.RE_INTERVAL_RESET,
                        watermark=regs.WATERMARK_RESET, tight_shift=regs.TIGHT_SHIFT_RESET)
    clean = Job(layers=4, mods=(2,) * 8, m=8, c=64, lll_en=1, tag=250, first_prb=30)
    await env.run_job(make_stimulus(clean, 9900, ebn0_db=20.0))
    await env.finish()


# LLR clip written during a job

class ClipPrb(PrbExpect):
    """Expected LLRs of a PRB formed with the old clip, the new clip or either."""

    def __init__(self, job_stim, index, old_cfg, new_cfg, rule):
        super().__init__(job_stim, index, old_cfg)
        self.after = PrbExpect(job_stim, index, new_cfg)
        self.index = index
        self.rule = rule
        self.seen = []
        self.classes = Counter()

    def result(self, re_index, tightened, recomputed_seen=None):
        before, fired, clips = super().result(re_index, tightened, recomputed_seen)
        after, _, _ = self.after.result(re_index, tightened, recomputed_seen)
        rule = self.rule(self.index, re_index)
        differ = [int(value) for value in before] != [int(value) for value in after]
        self.classes[(rule, differ)] += 1
        if rule == "old":
            return before, fired, clips
        if rule == "new":
            return after, fired, clips

        # Take each byte from the model that gives the byte seen
        seen = self.seen[re_index] if re_index < len(self.seen) else []
        either = [old if n < len(seen) and seen[n] == int(old) & 0xFF else new
                  for n, (old, new) in enumerate(zip(before, after))]
        return either, fired, clips


@cocotb.test()
async def test_llr_clip_change(dut):
    env = await start_env(dut, 601)
    rng = random.Random(601)
    out_log = TransferLog(env, "m_axis_llr")
    in_log = TransferLog(env, "s_axis_re")
    jobs = {}

    # Keep the bytes of every RE of a clip job for the byte-wise choice
    def keep_bytes(out):
        prbs = jobs.get(tag_of(out.users[0]))
        if prbs is not None:
            first = prbs[0].job.first_prb
            prbs[prb_of(out.users[0]) - first].seen.append(list(out.data))
    watch_output(env, keep_bytes)

    cases = ((100, 20, 255, 2), (127, 120, 64, 2), (80, 220, 160, 3))
    for index, (clip, after_res, scale, prb_count) in enumerate(cases):
        new_clip = clip // 2 + 1
        await env.configure(llr_clip=clip)
        job = Job(layers=8, mods=tuple(rng.randint(0, 3) for _ in range(8)), m=8, c=64, lll_en=1,
                  delta=75, llr_scale=scale, tag=70 + index, first_prb=rng.randint(0, 270),
                  prb_count=prb_count)
        stim = make_stimulus(job, 6010 + index, ebn0_db=16.0)
        old_cfg = replace(env.cfg)
        new_cfg = replace(env.cfg, llr_clip=new_clip)
        out_start = len(out_log)
        in_start = len(in_log)
        write = {"start": None, "done": None}

        # Classify each RE by the cycles of its input and output transfers
        def rule(prb_index, re_index, job=job, out_start=out_start, in_start=in_start, write=write):
            number = prb_index * RE_PER_PRB + re_index
            position = out_start + (number + 1) * job.beats - 1
            last_out = out_log.cycles[position] if position < len(out_log) else env.cycle
            first_in = in_log.cycles[in_start + 4 * number]
            if write["start"] is None or last_out <= write["start"]:
                return "old"
            # An RE formed after the write must have entered three cycles past the B response,
            # because the setting reaches the units two cycles after the write and the cycle
            # count may lag the edge by one
            if write["done"] is not None and first_in > write["done"] + 3:
                return "new"
            return "either"

        await env.push(job)
        job_expect = JobExpect(stim, old_cfg)
        job_expect.prbs = [ClipPrb(stim, n, old_cfg, new_cfg, rule) for n in range(job.prb_count)]
        jobs[job.tag] = job_expect.prbs
        env.scoreboard.add_job(job_expect)

        # Hold back the REs of the last PRB, because a PRB leaves only once its REs are all in
        channel, received = env.job_beats(stim)
        env.send(stim, channel, received[:-1])
        await wait_for(env, lambda: (len(out_log) - out_start) // job.beats >= after_res, 40000,
                       f"{after_res} REs did not leave")

        # Halve the clip and send the last PRB
        write["start"] = env.cycle
        await env.configure(llr_clip=new_clip)
        write["done"] = env.cycle
        env.send_beats(env.re_source, received[-1:])
        dut._log.info("LLR_CLIP %d to %d written after %d REs, cycles %d to %d, scale %d",
                      clip, new_clip, after_res, write["start"], write["done"], scale)
        await env.check_record(job_expect)

        # Check that old and new clip both gave LLRs that only one of them allows
        classes = Counter()
        for prb in job_expect.prbs:
            classes.update(prb.classes)
        dut._log.info("REs by clip (rule, models differ): %s", dict(classes))
        if not classes[("old", True)] or not classes[("new", True)]:
            raise CheckError(f"the clip change was not seen on both sides of the write: {dict(classes)}")

        # Run a clean job with the new clip
        clean = random_job(rng, layers=8, m=8, prb_count=1, tag=80 + index, lll_en=1,
                           llr_scale=200)
        await env.run_job(make_stimulus(clean, 6020 + index, ebn0_db=16.0))
    await env.finish()


# Reset driven between two clock edges

async def stall_on_last_beat(env, limit=40000):
    """Take output beats one at a time until a beat with tlast waits, then hold it."""
    dut = env.dut
    start = env.cycle
    while True:
        await FallingEdge(dut.clk)
        if int(dut.m_axis_llr_tvalid.value) and int(dut.m_axis_llr_tlast.value):
            dut.m_axis_llr_tready.value = 0
            return
        dut.m_axis_llr_tready.value = 1
        if env.cycle - start > limit:
            raise CheckError(f"no output beat with tlast within {limit} cycles")


@cocotb.test()
async def test_reset_between_edges(dut):
    env = await start_env(dut, 701)
    rng = random.Random(701)

    for index, offset_ps in enumerate((1000, 400)):
        # Raise irq with a rejected push
        await env.write(regs.IRQ_ENABLE, 0xF)
        await env.push(random_job(rng, m=0, tag=index), expect_reason=regs.REJ_M)

        # Stall the output on the last beat of the first PRB
        job = random_job(rng, layers=2, mods=(0,) * 8, m=4, prb_count=2, tag=10 + index)
        stim = make_stimulus(job, 7010 + index, ebn0_db=20.0)
        env.hold_output(True)
        await env.push(job)
        env.expect(stim)
        env.send(stim)
        await stall_on_last_beat(env)
        await RisingEdge(dut.clk)
        await Timer(offset_ps, unit="ps")
        before = {name: int(getattr(dut, name).value)
                  for name in ("irq", "m_axis_llr_tvalid", "m_axis_llr_tlast")}
        if before != {"irq": 1, "m_axis_llr_tvalid": 1, "m_axis_llr_tlast": 1}:
            raise CheckError(f"the stall before reset is not set up: {before}")

        # Pull rst_n low between the edges and check the outputs in that cycle
        dut.rst_n.value = 0
        await Timer(10, unit="ps")
        await ReadOnly()
        high = [name for name in TopEnv.READY_OUTPUTS + TopEnv.VALID_OUTPUTS + ("m_axis_llr_tlast",)
                if int(getattr(dut, name).value)]
        dut._log.info("rst_n low %d ps after the edge with irq, tvalid and tlast high: outputs "
                      "still high %s", offset_ps, high)
        if high:
            raise CheckError(f"{', '.join(high)} high in the cycle in which rst_n fell")

        # Release reset as an access starts and run a clean job
        await check_after_reset(env)
        env.hold_output(False)
        clean = random_job(rng, layers=5, m=8, prb_count=1, tag=20 + index, lll_en=1)
        await env.run_job(make_stimulus(clean, 7020 + index, ebn0_db=20.0))
        await env.finish()
        dut._log.info("round %d: registers at reset values and clean job bit-exact", index)
