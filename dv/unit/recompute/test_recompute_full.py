"""Recovery from a hit on the head entry while the state buffer is full."""

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from test_recompute import CH_ENTRIES, Bench, Prb, make_job
from tdm_model import bittrue, stimulus

# The front end resumes reading this long before the hit, so that it has read the head entry
# by then and the buffer stays full until the flush
RESUME_LEAD = 420
RECOVERY_LIMIT = 2000
TRANSMIT_RHO = 0.7
ENGINE_INDEX = 5
SLOW_SEED = 6
SLOW_DRAW = 1522


def correlated_draws(bench, job, draws):
    """Channels with exponential transmit correlation and the swaps each needs, heaviest first."""
    index = np.arange(job.layers)
    transmit = np.linalg.cholesky(TRANSMIT_RHO ** np.abs(index[:, None] - index[None, :]))
    found = []
    for _ in range(draws):
        H = stimulus.channel_words(stimulus.rayleigh_channel(bench.nprng, job.layers) @ transmit.T)
        nvar = stimulus.quantize_nvar(stimulus.noise_variance(job, 23.0))
        swaps = bittrue.lll(bittrue.qr(H, nvar, job), job).swaps
        found.append((swaps, H, nvar))
    found.sort(key=lambda item: -item[0])
    return found


def slowest_recompute(job):
    """The i.i.d. draw whose reduction at the recompute cap takes the most engine cycles among
    3,000 draws of seed 6 by the step table (draw 1522, 22 swaps at swap_cap 255)."""
    rng = np.random.default_rng(SLOW_SEED)
    for _ in range(SLOW_DRAW + 1):
        H = stimulus.channel_words(stimulus.rayleigh_channel(rng, job.layers))
        nvar = stimulus.quantize_nvar(stimulus.noise_variance(job, 23.0))
    swaps = bittrue.lll(bittrue.qr(H, nvar, job), job).swaps
    return swaps, H, nvar


def full_channels(bench, behind, slow_head=False):
    """Heavy PRBs on the head entry, in the writer and in the engine, light ones between them
    and behind."""
    model_job = make_job(seq=0, tag=0)
    found = correlated_draws(bench, model_job, 120)
    heaviest, writer, head = found[0], found[1], found[2]
    if slow_head:
        head = slowest_recompute(model_job)
    light = found[-3 - behind:]
    channels = [head] + light[:3] + [writer, heaviest] + light[3:]
    bench.dut._log.info("swaps at swap_cap 255: %s", [item[0] for item in channels])
    for swaps, _, _ in (head, writer, heaviest):
        assert swaps > 16, f"a heavy PRB needs only {swaps} swaps"
    return channels


async def watch_engine(bench, results, busy):
    """Engine cycles and swaps of every PRB that tdm_lll hands to its writer, and the last
    cycle in which any of the three units was busy."""
    dut = bench.dut
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_lll.prb_measured.value):
            results.append((bench.cycle, int(dut.u_lll.prb_cycles.value),
                            int(dut.u_lll.prb_swaps.value)))
        if int(dut.qr_busy.value) or int(dut.lll_busy.value) or int(dut.state_busy.value):
            busy[0] = bench.cycle


def send_job(bench, channels, seq):
    job = make_job(seq=seq, tag=0x40 + seq)
    prbs = []
    for number, (_, H, nvar) in enumerate(channels):
        prbs.append(Prb(job, number, bench.next_entry, H, nvar))
        bench.next_entry = (bench.next_entry + 1) % CH_ENTRIES
    bench.send(prbs)
    return prbs


def full(bench):
    dut = bench.dut
    return int(dut.state_count.value) == 4 and int(dut.wr_valid.value) and not int(dut.wr_ready.value)


async def run_point(bench, channels, seq, offset, hit, everything, busy):
    """Fills the buffer with the reader stopped, then reads again so that the head entry is
    decided the given number of cycles after tdm_lll took the heavy PRB. Returns the cycle of
    the hit (or of the same point in a clean run), the heavy PRB's start, the commit of the
    job's last PRB, the first cycle in which all three units are idle again and the fate of
    the heavy PRB."""
    bench.reading = False
    prbs = send_job(bench, channels, seq)
    head, engine, last = prbs[0], prbs[ENGINE_INDEX], prbs[-1]
    everything += prbs

    def since_engine():
        starts = bench.lll_starts.get(engine.key)
        return bench.cycle - starts[0] if starts else -1

    if hit:
        bench.hits[head.key] = lambda bench: since_engine() >= offset
    await bench.wait_cycles_until(lambda: since_engine() >= offset - RESUME_LEAD, 60000,
                                  "the resume point")
    assert full(bench), f"buffer not full at the resume point: {bench.snapshot()}"
    bench.reading = True
    await bench.wait_loaded(everything, 80000)
    idle = busy[0] + 1

    start = bench.lll_starts[engine.key][0]
    commit = bench.commit_cycles[(seq, last.prb, 0)]
    if hit:
        decided = bench.requests[-1][1]
        record = bench.flushes[-1]
        assert record["count"] == 4 and record["stalled"], f"flush found {record}"
        fate = "replayed" if bench.taken_after(engine.key, record["cycle"]) else "kept"
        bench.dut._log.info("flush %d cycles after the hit, result waiting in tdm_qr %d, "
                            "reduction running %d", record["cycle"] - decided, record["waiting"],
                            record["reducing"])
    else:
        decided, fate = start + offset, "clean"
    return decided, start, commit, idle, fate


async def engine_time(bench, channels, everything):
    """Cycles from the heavy PRB's start to the end of its reduction, reader stopped."""
    bench.reading = False
    prbs = send_job(bench, channels, 1)
    engine = prbs[ENGINE_INDEX]
    everything += prbs
    dut = bench.dut
    await bench.wait_cycles_until(lambda: engine.key in bench.lll_starts, 60000, "the heavy PRB")
    await bench.wait_cycles_until(lambda: not int(dut.lll_reducing.value), 60000, "its end")
    cycles = bench.cycle - bench.lll_starts[engine.key][0]
    bench.reading = True
    await bench.wait_loaded(everything, 80000)
    return cycles


async def full_buffer(dut, seed, behind, shares, after_done, slow_head=False):
    """Runs the job once clean and once with a hit per point, and returns the hit's offset
    into the heavy PRB, the larger of the delays added to the commit of the job's last PRB and
    to idle, the cycles from the hit to idle, the heavy PRB's fate and the engine cycles of
    the recompute."""
    bench = Bench(dut, seed=seed)
    await bench.start()
    measured = []
    busy = [0]
    cocotb.start_soon(watch_engine(bench, measured, busy))
    channels = full_channels(bench, behind, slow_head)

    everything = []
    engine = await engine_time(bench, channels, everything)
    dut._log.info("clean run: the heavy PRB leaves the engine %d cycles after it was taken", engine)

    offsets = [int(share * engine) for share in shares] + [engine + extra for extra in after_done]
    hit_keys = set()
    results = []
    seq = 2
    for offset in offsets:
        offset = max(offset, RESUME_LEAD)
        point, _, clean_commit, clean_idle, _ = await run_point(bench, channels, seq, offset, False,
                                                                everything, busy)
        hit_keys.add((seq + 1, 0))
        decided, start, commit, idle, fate = await run_point(bench, channels, seq + 1, offset,
                                                             True, everything, busy)
        recompute = next(cycles for cycle, cycles, _ in measured if cycle > decided)
        added = (commit - decided) - (clean_commit - point)
        idle_added = (idle - decided) - (clean_idle - point)
        dut._log.info("hit %d cycles after the heavy PRB was taken, heavy PRB %s, recompute %d "
                      "engine cycles: last commit %d and idle %d cycles after the hit, %d and %d "
                      "cycles added", decided - start, fate, recompute, commit - decided,
                      idle - decided, added, idle_added)
        results.append((decided - start, max(added, idle_added), idle - decided, fate, recompute))
        seq += 2

    bench.check(everything, hit_keys)
    await bench.check_idle()
    return results


def summary(dut, results, name):
    worst = max(added for _, added, _, _, _ in results)
    longest = max(after for _, _, after, _, _ in results)
    dut._log.info("%s: worst delay added %d cycles, longest time from the hit to idle %d cycles", name,
                  worst, longest)
    assert worst <= RECOVERY_LIMIT, f"a parity hit with the buffer full added {worst} cycles"


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_full_buffer_heavy(dut):
    """A hit on the head entry with the buffer full, the writer holding a heavy PRB and the
    engine reducing the heaviest one, the job's last, at swap_cap 255, from halfway through its
    reduction to well after it is done."""
    results = await full_buffer(dut, 901, 0, (0.5, 0.9), (-4, 40, 400))
    summary(dut, results, "heavy PRB last")


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_full_buffer_busy_qr(dut):
    """The same with two light PRBs behind the heavy one, so that tdm_qr holds a result and
    drains a PRB when the recompute request comes."""
    results = await full_buffer(dut, 902, 2, (0.9,), (40,))
    summary(dut, results, "two PRBs behind")


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_full_buffer_slow_recompute(dut):
    """The same with the head PRB whose recompute takes the most engine cycles of the channels
    searched."""
    results = await full_buffer(dut, 903, 0, (0.9,), (40,), slow_head=True)
    summary(dut, results, "slowest recompute")
