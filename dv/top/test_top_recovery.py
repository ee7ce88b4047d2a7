"""Top-level recovery tests around the LLL and the job queue."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import tdm_regs as regs
from tdm_model import bittrue, stimulus, sweep
from tdm_model.job import Job
from tdm_top_env import (RE_PER_PRB, CheckError, PrbData, allow_replays, drain_log,
                         make_stimulus, setup)
from test_top_errors import clear_events, read_events, report_recovery, timed_job

# Exponential transmit correlation and stimulus seed of the PRB with the most swaps found
# by the model (67 swaps at delta 0.99, 7,000 draws searched over nine correlations)
HEAVY_RHO = 0.7
HEAVY_SEED = 299
HEAVY_SWAPS_MIN = 60


def correlated_channel(rho):
    def channel(rng, job):
        H = stimulus.rayleigh_channel(rng, job.layers)
        index = np.arange(job.layers)
        transmit = rho ** np.abs(index[:, None] - index[None, :])
        return H @ np.linalg.cholesky(transmit).T
    return channel


def heavy_job(tag, prb_count=2):
    return Job(layers=8, mods=(2,) * 8, m=8, c=64, adaptive_en=1, lll_en=1, delta=99,
               swap_cap=255, llr_scale=16, tag=tag, first_prb=100, prb_count=prb_count)


def heavy_stimulus(tag, prb_count=2):
    return make_stimulus(heavy_job(tag, prb_count), HEAVY_SEED, ebn0_db=23.0,
                         channel=correlated_channel(HEAVY_RHO))


def check_heavy(dut, stim):
    # Confirm with the model that PRB 0 needs more swaps than a recompute allows
    prb = stim.prbs[0]
    full = bittrue.prepare(prb.H_q, prb.nvar_q, stim.job)
    again = bittrue.prepare(prb.H_q, prb.nvar_q, stim.job, recomputed=True)
    dut._log.info("model: PRB 0 takes %d swaps, %d when recomputed (capped %d)",
                  full.swaps, again.swaps, again.capped)
    if full.swaps < HEAVY_SWAPS_MIN or full.prb_capped:
        raise CheckError(f"PRB 0 takes {full.swaps} swaps, capped {full.prb_capped}, "
                         f"expected at least {HEAVY_SWAPS_MIN} and no cap")


@cocotb.test()
async def test_parity_heavy_lll(dut):
    env = await setup(dut, 301, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(200000)

    # Time the clean job
    reference_stim = heavy_stimulus(1)
    check_heavy(dut, reference_stim)
    reference = await timed_job(env, reference_stim)
    dut._log.info("clean heavy job: idle after %d cycles", reference)

    # Hit the state entry of PRB 0 and time the same data
    await clear_events(env)
    stim = heavy_stimulus(10)
    stim.prbs[0].recomputed = True
    allow_replays([stim], 0, 0)
    await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
    cycles = await timed_job(env, stim)
    events = await read_events(env)
    dut._log.info("state parity on the heavy PRB: idle after %d cycles, events %s", cycles, events)
    if events[regs.EV_PARITY_STATE] != 1:
        raise CheckError(f"state parity hit: event counts {events}")
    # Count one cap event for every PRB that left capped, the replayed PRB 1 included
    capped = env.last_record["capped_prbs"]
    if events[regs.EV_LLL_CAP] != capped or not 1 <= capped <= 2:
        raise CheckError(f"LLL_CAP count {events[regs.EV_LLL_CAP]} with {capped} capped PRBs "
                         f"in the record, expected one or two for the recompute cap")
    report_recovery(env, "state parity on a 67-swap PRB", cycles - reference)

    # Run the next job with pauses and backpressure
    env.set_pauses(0.2, 0.3)
    await env.run_job(make_stimulus(heavy_job(30, 1).with_(first_prb=7), 302, ebn0_db=23.0))
    await env.finish()


@cocotb.test()
async def test_abort_during_recompute(dut):
    env = await setup(dut, 303, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(200000)
    stim = heavy_stimulus(5)
    check_heavy(dut, stim)
    stim.prbs[0].recomputed = True
    allow_replays([stim], 0, 0)

    # Arm the state buffer and start the job
    await clear_events(env)
    await env.write(regs.PERF_CLEAR, 0)
    await env.push(stim.job)
    job_expect = env.expect(stim)
    await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
    env.send(stim)

    # Wait for the hit, then for tdm_qr to finish the recompute
    start = env.cycle
    while not await env.read(regs.event_count(regs.EV_PARITY_STATE)):
        if env.cycle - start > 40000:
            raise CheckError("no state parity hit within 40000 cycles")
        await ClockCycles(dut.clk, 2)
    qr_prbs = await env.read(regs.PERF_QR_PRBS)
    lll_prbs = await env.read(regs.PERF_LLL_PRBS)
    dut._log.info("state parity hit at cycle %d, tdm_qr %d PRBs, tdm_lll %d PRBs",
                  env.cycle, qr_prbs, lll_prbs)
    while await env.read(regs.PERF_QR_PRBS) == qr_prbs:
        if env.cycle - start > 40000:
            raise CheckError("tdm_qr did not finish the recompute")
    before = await env.read(regs.PERF_LLL_PRBS)

    # Abort while tdm_lll reduces the recomputed PRB
    job_expect.aborted = True
    abort_cycle = env.cycle
    await env.write(regs.CONTROL, regs.CONTROL_ABORT)
    after = await env.read(regs.PERF_LLL_PRBS)
    dut._log.info("abort at cycle %d, tdm_lll PRBs %d before and %d after the write",
                  abort_cycle, before, after)
    if before != lll_prbs:
        raise CheckError(f"tdm_lll finished a PRB ({lll_prbs} to {before}) before the abort, "
                         f"so the abort missed the recompute")
    await env.wait_idle()
    cycles = env.cycle - abort_cycle
    await env.check_record(job_expect)
    dut._log.info("abort during the recompute: idle after %d cycles, %d REs left, %d erased",
                  cycles, job_expect.seen, job_expect.erased_seen)
    report_recovery(env, "abort during a recompute", cycles)
    env.ch_source.clear()
    env.re_source.clear()
    await ClockCycles(dut.clk, 10)

    # Run the same data clean, then another job, both bit-exact
    env.set_pauses(0.2, 0.3)
    await env.run_job(heavy_stimulus(6))
    await env.run_job(make_stimulus(heavy_job(7, 1).with_(first_prb=3), 304, ebn0_db=23.0))
    await env.finish()


async def read_log(env):
    """Pop every error log entry as (events, PRB, tag)."""
    return [(entry["events"], entry["prb"], entry["tag"]) for entry in await drain_log(env)]


async def check_hit(env, prb_number, tag):
    # Exactly one state parity report, naming the PRB that was hit
    hits = [entry for entry in await read_log(env) if entry[0] >> regs.EV_PARITY_STATE & 1]
    env.log.info("state parity log entries (events, PRB, tag): %s", hits)
    if [(prb, job_tag) for _, prb, job_tag in hits] != [(prb_number, tag)]:
        raise CheckError(f"state parity log entries {hits}, expected one for PRB {prb_number} "
                         f"of tag {tag}")


def replay_stimulus(tag):
    # Put the heavy PRB last, behind a PRB that needs 26 swaps
    stim = heavy_stimulus(tag)
    stim.prbs.reverse()
    return stim


@cocotb.test()
async def test_replay_delay(dut):
    env = await setup(dut, 309, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(200000)

    # Check with the model that the last PRB is the heavy one
    reference_stim = replay_stimulus(1)
    last = reference_stim.prbs[1]
    swaps = [bittrue.prepare(prb.H_q, prb.nvar_q, reference_stim.job).swaps
             for prb in reference_stim.prbs]
    capped = bittrue.prepare(last.H_q, last.nvar_q, reference_stim.job, recomputed=True)
    dut._log.info("model: PRBs take %s swaps, the last one %d when replayed (capped %d)",
                  swaps, capped.swaps, capped.capped)
    if swaps[1] < HEAVY_SWAPS_MIN or not capped.capped:
        raise CheckError(f"the last PRB takes {swaps[1]} swaps, expected at least {HEAVY_SWAPS_MIN}")

    # Time the clean job
    reference = await timed_job(env, reference_stim)
    dut._log.info("clean job: idle after %d cycles", reference)

    # Hit the header of the first PRB, which is loaded while the last one is reduced
    await clear_events(env)
    stim = replay_stimulus(10)
    stim.prbs[0].recomputed = True
    stim.prbs[1].recomputed = True
    await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
    cycles = await timed_job(env, stim)
    events = await read_events(env)
    record = env.last_record
    dut._log.info("state parity on PRB %d with PRB %d in tdm_lll: idle after %d cycles, "
                  "events %s, %d capped PRBs", stim.job.first_prb, stim.job.first_prb + 1,
                  cycles, events, record["capped_prbs"])
    await check_hit(env, stim.job.first_prb, stim.job.tag)
    if events[regs.EV_LLL_CAP] != record["capped_prbs"] or events[regs.EV_PARITY_STATE] != 1:
        raise CheckError(f"event counts {events} with {record['capped_prbs']} capped PRBs")
    report_recovery(env, "replay of a 67-swap PRB behind a recompute", cycles - reference)

    # Run the next job bit-exact with pauses and backpressure
    env.set_pauses(0.2, 0.3)
    await env.run_job(make_stimulus(heavy_job(31, 1).with_(first_prb=9), 310, ebn0_db=23.0))
    await env.finish()


async def commit_cycle(env, stim):
    """Run a clean job and return the cycle after its start at which PRB 0 commits."""
    await env.write(regs.PERF_CLEAR, 0)
    await env.push(stim.job)
    job_expect = env.expect(stim)
    start = env.cycle
    env.send(stim)
    while not await env.read(regs.PERF_LLL_PRBS):
        if env.cycle - start > 20000:
            raise CheckError("PRB 0 not finished by tdm_lll within 20000 cycles")
    committed = env.cycle - start
    await env.wait_idle(limit=60000)
    cycles = env.cycle - start
    await env.check_record(job_expect)
    return committed, cycles


async def late_hit(env, stim, delay):
    """Arm the state buffer a fixed time after the job starts and time the job to idle."""
    await env.push(stim.job)
    job_expect = env.expect(stim)
    start = env.cycle
    env.send(stim)
    await ClockCycles(env.dut.clk, delay)
    await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
    await env.wait_idle(limit=60000)
    cycles = env.cycle - start
    await env.check_record(job_expect)
    return job_expect, cycles


@cocotb.test()
async def test_capped_recompute_erase(dut):
    env = await setup(dut, 311, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(300000)
    stim = heavy_stimulus(1)
    check_heavy(dut, stim)

    # Find when the heavy PRB's entry commits
    committed, reference = await commit_cycle(env, stim)
    dut._log.info("clean job: PRB 0 committed %d cycles after the start, idle after %d",
                  committed, reference)

    # Corrupt a word near the end of the entry, which only later consumers read
    erased_runs = 0
    for index, words_before_commit in enumerate((100, 180)):
        await clear_events(env)
        tag = 20 + index
        stim = heavy_stimulus(tag)
        stim.prbs[0].recomputed = True
        stim.prbs[0].may_erase = True
        allow_replays([stim], 0, 0)
        job_expect, cycles = await late_hit(env, stim, committed - words_before_commit)
        events = await read_events(env)
        erased = bool(job_expect.prbs[0].seen_erased)
        dut._log.info("hit %d words before the commit: PRB 0 erased %d, idle after %d cycles, "
                      "events %s", words_before_commit, erased, cycles, events)
        await check_hit(env, stim.job.first_prb, tag)
        erased_runs += erased
        report_recovery(env, f"capped recompute {words_before_commit} words before the commit",
                        cycles - reference)
    if not erased_runs:
        raise CheckError("no hit after the front end load erased the capped PRB")

    # Run the same data clean, then another job, both bit-exact
    env.set_pauses(0.2, 0.3)
    await env.run_job(heavy_stimulus(30))
    await env.run_job(make_stimulus(heavy_job(31, 1).with_(first_prb=11), 312, ebn0_db=23.0))
    await env.finish()


def small_job(tag, first_prb):
    return Job(layers=2, mods=(1, 2) + (0,) * 6, m=4, c=32, tag=tag, first_prb=first_prb,
               prb_count=2)


@cocotb.test()
async def test_queue_ring_full_abort(dut):
    env = await setup(dut, 305, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(300000)

    # Fill the queue, which reserves every ring slot
    stims = []
    for index in range(16):
        job = small_job(140 + index, 2 * index)
        await env.push(job)
        stims.append(make_stimulus(job, 30500 + index, ebn0_db=20.0))
    status = await env.status()
    dut._log.info("16 jobs pushed: %s", status)
    if status["queued"] != 16:
        raise CheckError(f"STATUS after 16 pushes: {status}")
    await env.push(small_job(200, 0), expect_reason=regs.REJ_QUEUE_FULL)

    # Start the first job, so the queue has room but the ring is still full
    expects = [env.expect(stims[0])]
    expects += [env.expect(stim, res=set()) for stim in stims[1:]]
    env.send(stims[0])
    while env.scoreboard.checked < 40:
        await ClockCycles(dut.clk, 10)
    await env.push(small_job(201, 0), expect_reason=regs.REJ_RING_FULL)
    status = await env.status()
    dut._log.info("first job running: %s, push rejected with RING_FULL", status)

    # Abort and flush while both are full
    for job_expect in expects:
        job_expect.aborted = True
    start = env.cycle
    await env.write(regs.CONTROL, regs.CONTROL_ABORT | regs.CONTROL_FLUSH)
    await env.wait_idle()
    cycles = env.cycle - start
    dut._log.info("abort with flush: idle after %d cycles", cycles)
    report_recovery(env, "abort with the queue and ring full", cycles)
    status = await env.status()
    if status["records"] != 16 or status["queued"] or status["running"]:
        raise CheckError(f"STATUS after the abort: {status}")
    await env.push(small_job(202, 0), expect_reason=regs.REJ_RING_FULL)

    # Read the flushed records in queue order, then the running job's record
    env.ch_source.clear()
    env.re_source.clear()
    for job_expect in expects[1:] + expects[:1]:
        await env.check_record(job_expect)
    dut._log.info("records read after %d cycles, %d REs of the first job left",
                  env.cycle - start, expects[0].seen)

    # Run a new job bit-exact with pauses and backpressure
    env.set_pauses(0.1, 0.3)
    job = small_job(203, 100).with_(layers=4, mods=(3, 2, 1, 0) + (0,) * 4, lll_en=1, adaptive_en=1)
    await env.run_job(make_stimulus(job, 30599, ebn0_db=24.0))
    await env.finish()


def overflow_channel(rng, job):
    # Column 1 is 300 times column 0 plus a trace of noise, so T needs entries past 127
    H = stimulus.rayleigh_channel(rng, job.layers) / 64
    H[:, 1] = 300 * H[:, 0] + 1e-4 * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
    return H


@cocotb.test()
async def test_t_overflow(dut):
    env = await setup(dut, 307, input_gaps=0.2, backpressure=0.3)
    env.limit_cycles(200000)
    await clear_events(env)
    job = Job(layers=3, mods=(0, 1, 0) + (0,) * 5, m=8, c=64, adaptive_en=1, lll_en=1, delta=99,
              swap_cap=255, llr_scale=32, tag=21, first_prb=60, prb_count=2)
    stim = make_stimulus(job, 3071, ebn0_db=40.0, channel=overflow_channel)

    # Check with the model that PRB 0 overflows in a size reduction and PRB 1 in the
    # one-half correction that follows one
    states = [bittrue.prepare(prb.H_q, prb.nvar_q, job) for prb in stim.prbs]
    for number, state in enumerate(states):
        dut._log.info("model: PRB %d overflow %d after %d swaps, steps %s", number,
                      state.overflow, state.swaps, state.trace)
    steps = [state.trace[-1][0] if state.trace else "" for state in states]
    if steps != ["SR overflow", "correction overflow"]:
        raise CheckError(f"the model's last steps are {steps}")
    await env.run_job(stim)
    events = await read_events(env)
    dut._log.info("events after the overflow job: %s", events)
    if events[regs.EV_LLL_OVERFLOW] != len(states):
        raise CheckError(f"LLL_OVERFLOW count {events[regs.EV_LLL_OVERFLOW]}, expected {len(states)}")

    # Run the next job bit-exact
    env.set_pauses(0.2, 0.3)
    follow = Job(layers=4, mods=(2,) * 8, m=8, c=64, adaptive_en=1, lll_en=1, delta=99,
                 swap_cap=255, llr_scale=16, tag=22, first_prb=61, prb_count=1)
    await env.run_job(make_stimulus(follow, 3072, ebn0_db=23.0))
    await env.finish()


# Head entry of the state buffer while the output is held from the start: the PRBs ahead
# of it are loaded into both banks of every consumer, and it waits for a bank
FULL_HEAD = 2
FULL_SEED = 299


# Rayleigh draw whose recompute at the cap of 16 swaps takes longest, found by the unit
# bench of the recompute
SLOW_HEAD_SEED = 6
SLOW_HEAD_DRAW = 1522


def slow_head_prb(job):
    rng = np.random.default_rng(SLOW_HEAD_SEED)
    for _ in range(SLOW_HEAD_DRAW + 1):
        H = stimulus.rayleigh_channel(rng, job.layers)
    case = stimulus.transmit(rng, H, job, 23.0, RE_PER_PRB)
    return PrbData(H_q=case.H_q, nvar_q=case.nvar_q, y_q=case.y_q)


def full_buffer_stimulus(tag, slow_head=False):
    # Put the heaviest PRB last, behind the four entries and the writer's PRB
    job = heavy_job(tag, FULL_HEAD + 6).with_(first_prb=120)
    stim = make_stimulus(job, FULL_SEED + 1, ebn0_db=23.0, channel=correlated_channel(HEAVY_RHO))
    stim.prbs[-1] = heavy_stimulus(tag).prbs[0]
    if slow_head:
        stim.prbs[FULL_HEAD] = slow_head_prb(job)
    return stim


async def held_timeline(env, stim, arm_at=(), release_at=None):
    """Run a job with the output held, then released, and return its timeline.

    Without release_at, the output is released once tdm_lll has stopped, that is, once it
    has committed an entry and neither its commit count nor its busy count has moved for
    600 cycles. The state buffer is armed at each cycle of arm_at.
    """
    await env.write(regs.PERF_CLEAR, 0)
    await env.push(stim.job)
    job_expect = env.expect(stim)
    env.hold_output(True)
    start = env.cycle
    env.send(stim)
    commits = {0: 0}
    busy = 0
    last_busy = 0
    still = start
    hit = None
    released = None
    armed = []
    while True:
        now = env.cycle - start
        if len(armed) < len(arm_at) and now >= arm_at[len(armed)]:
            await env.write(regs.INJECT, regs.INJECT_STATE_BUFFER)
            armed.append(now)
        count = await env.read(regs.PERF_LLL_PRBS)
        busy_now = await env.read(regs.PERF_LLL_BUSY)
        if count not in commits:
            commits[count] = now
        if busy_now != busy or count != max(commits):
            still = env.cycle
        if busy_now != busy and released is None:
            last_busy = now
        busy = busy_now
        if hit is None and await env.read(regs.event_count(regs.EV_PARITY_STATE)):
            hit = (now, count, busy_now)
        if released is None:
            due = release_at is not None and now >= release_at
            stopped = release_at is None and count and env.cycle - still > 600
            if due or stopped:
                env.hold_output(False)
                released = (now, count, busy_now)
        elif (await env.status())["idle"]:
            break
        if now > 100000:
            raise CheckError(f"job not idle within 100000 cycles, commits at {commits}")
    await env.check_record(job_expect)
    return {"expect": job_expect, "idle": env.cycle - start, "commits": commits,
            "released": released, "hit": hit, "armed": armed, "last_busy": last_busy}


# Cycles from the release of the output to the state parity event, measured by
# test_parity_full_buffer, and how far ahead of the engine's end the event is placed
RELEASE_TO_HIT = 753
LATE_MARGIN = 400


async def run_full_buffer(dut, seed, late=False, slow_head=False):
    env = await setup(dut, seed, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(200000)

    # Check with the model that the hit PRB, the writer's PRB and the engine's PRB all need
    # more swaps than a recompute allows
    reference_stim = full_buffer_stimulus(1, slow_head)
    job = reference_stim.job
    swaps = [bittrue.prepare(prb.H_q, prb.nvar_q, job).swaps for prb in reference_stim.prbs]
    dut._log.info("model: PRBs %d to %d take %s swaps", job.first_prb,
                  job.first_prb + job.prb_count - 1, swaps)
    cap = bittrue.RECOMPUTE_CAP
    if min(swaps[FULL_HEAD], swaps[FULL_HEAD + 4]) <= cap or swaps[-1] < HEAVY_SWAPS_MIN:
        raise CheckError(f"PRBs {FULL_HEAD}, {FULL_HEAD + 4} and {FULL_HEAD + 5} take "
                         f"{swaps[FULL_HEAD]}, {swaps[FULL_HEAD + 4]} and {swaps[-1]} swaps, "
                         f"expected above {cap}, {cap} and at least {HEAVY_SWAPS_MIN}")

    # Fill the buffer with the output held, and find when tdm_lll stops
    probe = await held_timeline(env, reference_stim)
    dut._log.info("clean job: commits at %s, tdm_lll busy until cycle %d, released at %s "
                  "(cycle, commits, LLL busy), idle after %d cycles", probe["commits"],
                  probe["last_busy"], probe["released"], probe["idle"])
    if probe["released"][1] != FULL_HEAD + 4:
        raise CheckError(f"{probe['released'][1]} entries committed with the output held, "
                         f"expected {FULL_HEAD + 4} with PRB {FULL_HEAD} at the head")
    # Arm the buffer about 70 words before entry h commits, so that a word of T is flipped,
    # which only tdm_llr reads, and tdm_llr holds both banks while the output is held
    arm_at = (probe["commits"][FULL_HEAD + 1] - 70,)
    if late:
        release_at = probe["last_busy"] - LATE_MARGIN - RELEASE_TO_HIT
        reference = (await held_timeline(env, full_buffer_stimulus(2, slow_head), release_at=release_at))["idle"]
        dut._log.info("clean job released at cycle %d: idle after %d cycles", release_at, reference)
    else:
        release_at = probe["released"][0]
        reference = probe["idle"]

    # Hit entry PRB h while it is written, and release the output at the same time
    await clear_events(env)
    stim = full_buffer_stimulus(10, slow_head)
    stim.prbs[FULL_HEAD].recomputed = True
    stim.prbs[FULL_HEAD].may_erase = True
    allow_replays([stim], 0, FULL_HEAD, count=5)
    hit = await held_timeline(env, stim, arm_at=arm_at, release_at=release_at)
    events = await read_events(env)
    record = env.last_record
    dut._log.info("hit: armed at cycle %s, released at %s, parity event at %s (cycle, commits, "
                  "LLL busy), idle after %d cycles, events %s, %d capped PRBs", hit["armed"],
                  hit["released"], hit["hit"], hit["idle"], events, record["capped_prbs"])
    await check_hit(env, stim.job.first_prb + FULL_HEAD, stim.job.tag)

    # The case needs a full buffer at the hit, and the engine's PRB still in the engine
    if hit["hit"] is None or hit["hit"][1] != FULL_HEAD + 4:
        raise CheckError(f"parity event at {hit['hit']}, expected it with {FULL_HEAD + 4} "
                         f"entries committed, so that the buffer is full")
    if late and hit["hit"][2] >= probe["released"][2]:
        raise CheckError(f"LLL busy count {hit['hit'][2]} at the parity event, expected the "
                         f"engine still reducing (below {probe['released'][2]})")
    dut._log.info("parity event at cycle %d, %d cycles after the release, tdm_lll stopped at "
                  "cycle %d in the clean job", hit["hit"][0], hit["hit"][0] - hit["released"][0],
                  probe["last_busy"])

    # Count one cap event for every PRB that left capped, and one for the hit PRB when its
    # capped recompute erased it, because an erased PRB carries no capped flag
    erased = bool(hit["expect"].prbs[FULL_HEAD].seen_erased)
    if events[regs.EV_LLL_CAP] != record["capped_prbs"] + erased or events[regs.EV_PARITY_STATE] != 1:
        raise CheckError(f"event counts {events} with {record['capped_prbs']} capped PRBs and "
                         f"the hit PRB erased {int(erased)}")
    state = "late in its reduction" if late else "reduced"
    report_recovery(env, f"state parity on a {swaps[FULL_HEAD]}-swap PRB with the buffer full and "
                    f"the {swaps[-1]}-swap PRB {state}", hit["idle"] - reference)

    # Run the next job bit-exact with pauses and backpressure
    env.set_pauses(0.2, 0.3)
    await env.run_job(make_stimulus(heavy_job(31, 1).with_(first_prb=9), seed + 1, ebn0_db=23.0))
    await env.finish()


@cocotb.test()
async def test_parity_full_buffer(dut):
    await run_full_buffer(dut, 313)


@cocotb.test()
async def test_parity_full_buffer_late(dut):
    await run_full_buffer(dut, 315, late=True)


@cocotb.test()
async def test_parity_full_buffer_slow_head(dut):
    await run_full_buffer(dut, 317, slow_head=True)


async def recompute_timeline(dut, events):
    """Record the cycles of each recompute: its request taken by tdm_qr, the QR result, the commit of
    its redo entry and the pop of that entry by the search loader."""
    qr = dut.u_qr
    cycle = 0
    redo_pending = False
    while True:
        await RisingEdge(dut.clk)
        cycle += 1
        if int(qr.take_recompute.value):
            events.append(("request", cycle))
        if int(qr.finish_fire.value) and int(qr.redo.value):
            events.append(("QR result", cycle))
        if int(dut.u_state_buf.commit_redo.value):
            events.append(("redo commit", cycle))
            redo_pending = True
        if redo_pending and int(dut.state_rd_link.pop.value):
            events.append(("pop", cycle))
            redo_pending = False


def format_timeline(events):
    if not events:
        return "no recompute"
    first = events[0][1]
    return ", ".join(f"{name} {cycle - first}" for name, cycle in events)


def two_entries_stimulus(job, heavy):
    stim = make_stimulus(job, 319, ebn0_db=sweep.THROUGHPUT_POINT[2])
    if heavy:
        # Give PRB 4 the channel and symbols of PRB 5, whose recompute takes 14 swaps and 774
        # engine cycles, so that both recomputes are long
        stim.prbs[4] = PrbData(H_q=stim.prbs[5].H_q.copy(), nvar_q=stim.prbs[5].nvar_q,
                               y_q=stim.prbs[5].y_q.copy())
    return stim


async def run_two_entries(dut, heavy=False):
    env = await setup(dut, 319, input_gaps=0.0, backpressure=0.0)
    env.limit_cycles(200000)
    point = sweep.THROUGHPUT_POINT
    job = sweep.point_job(point, sweep.OPERATING_C[point]).with_(first_prb=60, prb_count=10)
    hit_prbs = (4, 5)
    model_stim = two_entries_stimulus(job, heavy)
    for index in hit_prbs:
        prb = model_stim.prbs[index]
        again = bittrue.prepare(prb.H_q, prb.nvar_q, job, recomputed=True)
        dut._log.info("model: PRB %d takes %d swaps when recomputed, capped %d", index,
                      again.swaps, again.capped)

    # Fill the state buffer with the output held, then release it once tdm_lll has stopped,
    # so that the search sets the pace with the buffer full
    clean = await held_timeline(env, two_entries_stimulus(job.with_(tag=1), heavy))
    dut._log.info("clean job: commits at %s, released at %s (cycle, commits, LLL busy), idle "
                  "after %d cycles", clean["commits"], clean["released"], clean["idle"])
    if clean["released"][1] < hit_prbs[-1] + 1:
        raise CheckError(f"{clean['released'][1]} entries committed with the output held, "
                         f"expected the entries of PRBs {hit_prbs} among them")

    # Flip a front-end word of each of the two entries, about 300 words before each commits,
    # so that both hits are repaired by a recompute after the release
    await clear_events(env)
    stim = two_entries_stimulus(job.with_(tag=10), heavy)
    for index in hit_prbs:
        stim.prbs[index].recomputed = True
        stim.prbs[index].may_erase = True
    allow_replays([stim], 0, hit_prbs[0], count=5)
    arm_at = tuple(clean["commits"][index + 1] - 300 for index in hit_prbs)
    timeline = []
    watch = cocotb.start_soon(recompute_timeline(dut, timeline))
    hit = await held_timeline(env, stim, arm_at=arm_at, release_at=clean["released"][0])
    watch.cancel()
    dut._log.info("recompute timeline, cycles from the first request: %s", format_timeline(timeline))
    events = await read_events(env)
    hits = [entry for entry in await read_log(env) if entry[0] >> regs.EV_PARITY_STATE & 1]
    dut._log.info("hits: armed at cycles %s, released at %s, first parity event at %s (cycle, "
                  "commits, LLL busy), idle after %d cycles, events %s, state parity log entries "
                  "(events, PRB, tag) %s", hit["armed"], hit["released"], hit["hit"], hit["idle"],
                  events, hits)
    named = [(prb, tag) for _, prb, tag in hits]
    want = [(job.first_prb + index, 10) for index in hit_prbs]
    if named != want or events[regs.EV_PARITY_STATE] != 2:
        raise CheckError(f"state parity log entries {hits} and count {events[regs.EV_PARITY_STATE]}, "
                         f"expected one entry each for {want}")
    if hit["hit"] is None or hit["hit"][0] < hit["released"][0]:
        raise CheckError(f"first parity event at {hit['hit']}, expected it after the release")
    name = "state parity on two consecutive entries"
    if heavy:
        name += " with two long recomputes"
    report_recovery(env, name, hit["idle"] - clean["idle"])

    # Run the next job bit-exact with pauses and backpressure
    env.set_pauses(0.2, 0.3)
    await env.run_job(make_stimulus(job.with_(tag=31, first_prb=9, prb_count=1), 320,
                                    ebn0_db=point[2]))
    await env.finish()


@cocotb.test()
async def test_parity_two_entries(dut):
    await run_two_entries(dut)


@cocotb.test()
async def test_parity_two_entries_heavy(dut):
    await run_two_entries(dut, heavy=True)
