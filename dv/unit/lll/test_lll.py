"""tdm_lll against the bit-true model."""

import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
for folder in (ROOT / "dv" / "model", Path(__file__).resolve().parent):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from tdm_model import bittrue  # noqa: E402
from tdm_model import stimulus  # noqa: E402
from tdm_model.job import Job  # noqa: E402

import lll_entry  # noqa: E402
import lll_ref  # noqa: E402

EV_LLL_CAP = 6
EV_LLL_OVERFLOW = 7
MOD_64QAM = 2


class Prb:
    """One stimulus PRB with its model results."""

    def __init__(self, job, prb, qr_state, recompute=0):
        self.job = job
        self.prb = prb
        self.qr_state = qr_state
        self.recompute = recompute
        self.reduced = bittrue.lll(qr_state, job, recomputed=bool(recompute))
        self.ref = check_against_reference(job, qr_state, self.reduced, recompute)
        self.packed = lll_entry.pack_qr_state(job, prb, qr_state, recompute)
        self.words = lll_entry.expected_words(job, prb, qr_state, self.reduced, recompute)


def as_pairs(array):
    return [[tuple(int(part) for part in entry) for entry in row] for row in array]


def check_against_reference(job, qr_state, reduced, recompute=0):
    """The model's LLL must agree with the testbench's own reading of the numerics."""
    ref = lll_ref.lll(as_pairs(qr_state.R), as_pairs(qr_state.Qh),
                      [tuple(int(part) for part in entry) for entry in qr_state.s],
                      [tuple(int(part) for part in entry) for entry in qr_state.rcp],
                      job.layers, job.delta, job.swap_cap,
                      enable=bool(job.lll_en), erased=bool(qr_state.erased), recompute=bool(recompute))
    assert as_pairs(reduced.R_red) == ref.r_red, "model and reference differ in R_red"
    assert as_pairs(reduced.Qh_red) == ref.qh_red, "model and reference differ in Qh_red"
    assert as_pairs(reduced.T) == ref.t, "model and reference differ in T"
    assert [tuple(int(part) for part in entry) for entry in reduced.s_red] == ref.s_red
    assert [tuple(int(part) for part in entry) for entry in reduced.rcp_red] == ref.rcp_red
    assert bool(reduced.capped) == ref.capped and bool(reduced.overflow) == ref.overflow
    if reduced.W_work is not None:
        size = job.layers
        assert [[tuple(entry) for entry in row] for row in reduced.W_work] == \
            [row[:size] for row in ref.w[:size]], "model and reference differ in the working W"
    check_half(job, ref)
    return ref


def check_half(job, ref):
    """Every part above the diagonal of the exact W is at most half its diagonal."""
    if ref.overflow or not job.lll_en:
        return
    for col in range(1, job.layers):
        for row in range(col):
            d = ref.w[row][row][0]
            for part in ref.w[row][col]:
                assert 2 * abs(part) <= d, (f"W[{row}][{col}] = {ref.w[row][col]} is above half of "
                                            f"W[{row}][{row}] = {d} after the final pass")


class Bench:
    def __init__(self, dut, ready_probability=1.0, seed=1):
        self.dut = dut
        self.ready_probability = ready_probability
        self.rng = random.Random(seed)
        self.entries = []
        self.drops = 0
        self.current = {}
        self.events = []
        self.cycles = []
        self.swaps = []
        self.prb_done = 0
        self.clock = 0
        self.first_input = None
        self.last_commit = None

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.qr_valid.value = 0
        dut.qr_data.value = 0
        dut.wr_ready.value = 0
        dut.ended.value = 0
        dut.abort_pulse.value = 0
        dut.flush.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.clock += 1
            if not int(dut.rst_n.value):
                self.current = {}
                continue
            valid = int(dut.wr_valid.value)
            ready = int(dut.wr_ready.value)
            if valid and ready:
                if int(dut.wr_drop.value):
                    self.drops += 1
                    self.current = {}
                else:
                    address = int(dut.wr_addr.value)
                    assert address not in self.current, f"word {address} written twice"
                    self.current[address] = int(dut.wr_data.value)
                    if int(dut.wr_commit.value):
                        self.entries.append((self.current, int(dut.wr_redo.value)))
                        self.current = {}
                        self.last_commit = self.clock
            hits = int(dut.event_hit.value)
            if hits:
                self.events.append((hits, int(dut.event_info.value)))
            if int(dut.prb_measured.value):
                self.cycles.append(int(dut.prb_cycles.value))
                self.swaps.append(int(dut.prb_swaps.value))
            if int(dut.prb_done.value):
                self.prb_done += 1
            dut.wr_ready.value = 1 if self.rng.random() < self.ready_probability else 0

    async def drain(self, count, limit=400000):
        waited = 0
        while len(self.entries) < count:
            await RisingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, f"only {len(self.entries)} of {count} entries after {limit} cycles"
        await ClockCycles(self.dut.clk, 8)


async def send_all(bench, prbs, gap_probability=0.0):
    """Offer every PRB in turn, holding each until the unit takes it."""
    dut = bench.dut
    for item in prbs:
        while gap_probability and bench.rng.random() < gap_probability:
            dut.qr_valid.value = 0
            await RisingEdge(dut.clk)
        dut.qr_valid.value = 1
        dut.qr_data.value = item.packed
        if bench.first_input is None:
            bench.first_input = bench.clock
        while True:
            await ReadOnly()
            taken = int(dut.qr_ready.value)
            await RisingEdge(dut.clk)
            if taken:
                break
        dut.qr_valid.value = 0


def compare(log, prbs, entries):
    assert len(entries) == len(prbs), f"{len(entries)} entries for {len(prbs)} PRBs"
    for number, (item, (words, redo)) in enumerate(zip(prbs, entries)):
        assert len(words) == lll_entry.STATE_WORDS, f"PRB {number}: {len(words)} words"
        assert redo == item.recompute, f"PRB {number}: redo {redo}, expected {item.recompute}"
        for address in range(lll_entry.STATE_WORDS):
            got = words[address]
            want = item.words[address]
            assert got == want, (f"PRB {number} (layers {item.job.layers}, delta {item.job.delta}, "
                                 f"cap {item.job.swap_cap}): {lll_entry.describe_word(address)} "
                                 f"is {got:#011x}, model {want:#011x}")
    log.info("%d entries match the model word for word, with %d one-half corrections", len(entries),
             sum(item.ref.corrections for item in prbs))


def make_job(layers=8, delta=99, cap=255, lll_en=1, seq=0, tag=0x21, mods=None):
    return Job(layers=layers, mods=mods or (MOD_64QAM,) * 8, lll_en=lll_en, delta=delta,
               swap_cap=cap, seq=seq, tag=tag, prb_count=273)


def rayleigh_prb(rng, job, prb, ebn0_db=23.0):
    H = stimulus.rayleigh_channel(rng, job.layers)
    nvar = stimulus.quantize_nvar(stimulus.noise_variance(job, ebn0_db))
    return Prb(job, prb, bittrue.qr(stimulus.channel_words(H), nvar, job))


def report_cycles(log, bench, prbs):
    cycles = np.array(bench.cycles)
    swaps = np.array(bench.swaps)
    log.info("reduction cycles per PRB: mean %.1f, min %d, max %d", cycles.mean(), cycles.min(),
             cycles.max())
    edges = [0, 100, 200, 300, 400, 600, 800, 1200, 100000]
    counts, _ = np.histogram(cycles, bins=edges)
    for low, high, count in zip(edges[:-1], edges[1:], counts):
        log.info("  %5d to %5d cycles: %d PRBs", low, high - 1, count)
    log.info("swaps per PRB: mean %.2f, max %d", swaps.mean(), swaps.max())
    span = bench.last_commit - bench.first_input
    log.info("first input to last commit: %d cycles, %.1f per PRB including the writes",
             span, span / len(prbs))
    return span / len(prbs)


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_rayleigh_8x8(dut):
    """8x8 64QAM at 23 dB, delta 0.99, against the model, with cycle figures."""
    bench = Bench(dut, ready_probability=1.0, seed=11)
    await bench.start()
    rng = np.random.default_rng(11)
    job = make_job()
    prbs = [rayleigh_prb(rng, job, prb) for prb in range(48)]
    dut._log.info("sending %d PRBs of 8x8 64QAM at 23 dB", len(prbs))
    await send_all(bench, prbs)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)
    per_prb = report_cycles(dut._log, bench, prbs)
    assert bench.prb_done == len(prbs), f"prb_done pulsed {bench.prb_done} times"
    assert per_prb <= 800, f"{per_prb:.1f} cycles per PRB is over the budget of 800"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_layers_and_delta(dut):
    """Every layer count at delta 0.50 and 0.99 with random backpressure."""
    bench = Bench(dut, ready_probability=0.6, seed=12)
    await bench.start()
    rng = np.random.default_rng(12)
    prbs = []
    for layers in range(1, 9):
        for delta in (50, 99):
            job = make_job(layers=layers, delta=delta, seq=layers % 16)
            prbs += [rayleigh_prb(rng, job, prb) for prb in range(4)]
    dut._log.info("sending %d PRBs over every layer count", len(prbs))
    await send_all(bench, prbs, gap_probability=0.3)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)
    report_cycles(dut._log, bench, prbs)


def find_prbs(rng, job, count, wanted, tries=4000):
    """Model-selected channels for which wanted(reduced state) holds."""
    found = []
    for _ in range(tries):
        item = rayleigh_prb(rng, job, len(found), ebn0_db=30.0)
        if wanted(item.reduced):
            found.append(item)
            if len(found) == count:
                break
    assert len(found) == count, f"found {len(found)} of {count} stimuli"
    return found


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_swap_cap(dut):
    """Cap 0 and a cap of 1 on channels that need more swaps."""
    bench = Bench(dut, ready_probability=0.8, seed=13)
    await bench.start()
    rng = np.random.default_rng(13)
    prbs = []
    for cap in (0, 1):
        job = make_job(cap=cap, delta=99, seq=cap)
        prbs += find_prbs(rng, job, 6, lambda state: state.capped)
    job = make_job(cap=2, delta=99, seq=2)
    prbs += find_prbs(rng, job, 2, lambda state: state.swaps == 2 and not state.capped)
    dut._log.info("sending %d PRBs that reach their swap cap", len(prbs))
    await send_all(bench, prbs)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)
    cap_events = [info for hits, info in bench.events if hits & (1 << EV_LLL_CAP)]
    expected = [(item.job.tag << 9) | item.prb for item in prbs if item.reduced.capped]
    assert cap_events == expected, f"cap events {cap_events}, expected {expected}"
    assert all(swaps <= 2 for swaps in bench.swaps)
    dut._log.info("%d cap events with the right tag and PRB", len(cap_events))


def ill_conditioned_prb(rng, job, prb, spread):
    """Columns that nearly repeat, so the reduction needs large multiples."""
    base = stimulus.rayleigh_channel(rng, 1)[:, 0]
    H = np.zeros((8, job.layers), dtype=complex)
    for layer in range(job.layers):
        H[:, layer] = base * (1 + 0.3 * layer) + spread * stimulus.rayleigh_channel(rng, 1)[:, 0]
    return Prb(job, prb, bittrue.qr(stimulus.channel_words(H), 0, job))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_overflow(dut):
    """Badly conditioned channels that push T past s8."""
    bench = Bench(dut, ready_probability=0.7, seed=14)
    await bench.start()
    rng = np.random.default_rng(14)
    job = make_job(layers=8, delta=99, seq=3)
    prbs = []
    for attempt in range(400):
        item = ill_conditioned_prb(rng, job, len(prbs), spread=10 ** rng.uniform(-3.5, -2))
        if item.reduced.overflow:
            prbs.append(item)
        if len(prbs) == 4:
            break
    assert len(prbs) == 4, "no overflowing stimulus found"
    prbs.append(rayleigh_prb(rng, job, len(prbs)))
    dut._log.info("sending %d PRBs, %d of them overflow T", len(prbs), len(prbs) - 1)
    await send_all(bench, prbs)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)
    overflow_events = [info for hits, info in bench.events if hits & (1 << EV_LLL_OVERFLOW)]
    expected = [(item.job.tag << 9) | item.prb for item in prbs if item.reduced.overflow]
    assert overflow_events == expected, f"overflow events {overflow_events}, expected {expected}"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_disabled_and_erased(dut):
    """LLL off gives T = I, an erased PRB writes only its header, a recompute sets redo."""
    bench = Bench(dut, ready_probability=0.5, seed=15)
    await bench.start()
    rng = np.random.default_rng(15)
    prbs = []
    for layers in (1, 4, 8):
        job = make_job(layers=layers, lll_en=0, seq=5)
        prbs.append(rayleigh_prb(rng, job, len(prbs)))
    job = make_job(layers=6, seq=6)
    prbs.append(Prb(job, len(prbs), bittrue.zero_state(6)))
    item = rayleigh_prb(rng, job, len(prbs))
    prbs.append(Prb(job, item.prb, item.qr_state, recompute=1))
    for item in prbs[:3]:
        identity = np.zeros((8, 8, 2), dtype=np.int64)
        for k in range(item.job.layers):
            identity[k, k, 0] = 1
        assert (item.reduced.T == identity).all()
    await send_all(bench, prbs, gap_probability=0.5)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_ended_job(dut):
    """A job that ends while its entry is written is dropped, the next job is intact."""
    bench = Bench(dut, ready_probability=0.3, seed=16)
    await bench.start()
    rng = np.random.default_rng(16)
    dead_job = make_job(seq=7, tag=0x70)
    live_job = make_job(seq=8, tag=0x80)
    dead = [rayleigh_prb(rng, dead_job, prb) for prb in range(3)]
    live = [rayleigh_prb(rng, live_job, prb) for prb in range(3)]
    cocotb.start_soon(send_all(bench, dead + live))

    # End the first job once its first entry is part written
    waited = 0
    while len(bench.current) < 40:
        await RisingEdge(dut.clk)
        waited += 1
        assert waited < 20000, "first entry never started"
    dut.ended.value = 1 << dead_job.seq
    dut._log.info("job %d ended after %d words of its first entry", dead_job.seq, len(bench.current))
    await ClockCycles(dut.clk, 50)
    dut.ended.value = 0
    await bench.drain(len(live))
    assert bench.drops == 1, f"{bench.drops} drop words"
    compare(dut._log, live, bench.entries)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_recompute_cap(dut):
    """A recomputed PRB gets at most 16 swaps, with the cap event, and its cycles are measured."""
    bench = Bench(dut, ready_probability=1.0, seed=17)
    await bench.start()
    rng = np.random.default_rng(17)
    job = make_job(cap=255, delta=99, seq=9, tag=0x90)
    candidates = [rayleigh_prb(rng, job, prb) for prb in range(160)]
    heavy = sorted(candidates, key=lambda item: item.reduced.swaps, reverse=True)[:6]
    assert heavy[-1].reduced.swaps > lll_ref.RECOMPUTE_SWAP_CAP, "too few heavy channels"
    dut._log.info("heaviest channels need %s swaps without the recompute cap",
                  [item.reduced.swaps for item in heavy])
    small_job = make_job(cap=3, delta=99, seq=10, tag=0xA0)
    prbs = [Prb(job, item.prb, item.qr_state, recompute=1) for item in heavy]
    prbs += [Prb(job, item.prb, item.qr_state) for item in heavy[:2]]
    prbs += [Prb(small_job, item.prb, item.qr_state, recompute=1) for item in heavy[:2]]
    await send_all(bench, prbs)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)

    # Cap of 16 for a recompute, the descriptor's cap below it, and the cap event
    for item, swaps in zip(prbs, bench.swaps):
        limit = min(item.job.swap_cap, lll_ref.RECOMPUTE_SWAP_CAP) if item.recompute else item.job.swap_cap
        assert swaps == item.ref.swaps, f"PRB {item.prb}: {swaps} swaps, reference {item.ref.swaps}"
        assert swaps <= limit, f"PRB {item.prb}: {swaps} swaps, cap {limit}"
        assert bool(item.reduced.capped) == (item.recompute == 1 or item.job.swap_cap < 255)
    cap_events = [info for hits, info in bench.events if hits & (1 << EV_LLL_CAP)]
    expected = [(item.job.tag << 9) | item.prb for item in prbs if item.reduced.capped]
    assert cap_events == expected, f"cap events {cap_events}, expected {expected}"
    recomputes = [cycles for item, cycles in zip(prbs, bench.cycles) if item.recompute and item.job is job]
    normal = [cycles for item, cycles in zip(prbs, bench.cycles) if not item.recompute]
    dut._log.info("engine cycles of a recompute capped at 16 swaps: max %d, mean %.1f",
                  max(recomputes), sum(recomputes) / len(recomputes))
    dut._log.info("engine cycles of the same channels without the cap: %s", normal)


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """A reset while the engine reduces and the writer writes, then a PRB in the first cycle after it."""
    bench = Bench(dut, ready_probability=0.7, seed=18)
    await bench.start()
    rng = np.random.default_rng(18)
    job = make_job(seq=11, tag=0xB0)
    before = [rayleigh_prb(rng, job, prb) for prb in range(4)]
    after = [rayleigh_prb(rng, job, prb) for prb in range(4, 10)]
    sender = cocotb.start_soon(send_all(bench, before))

    # Wait for an entry that is part written while the engine reduces the next PRB
    waited = 0
    while not (len(bench.current) >= 40 and int(dut.engine_busy.value)):
        await RisingEdge(dut.clk)
        waited += 1
        assert waited < 40000, "never had the engine and the writer busy at once"
    sender.cancel()
    kept = len(bench.entries)
    dut._log.info("reset with %d words of entry %d written and the engine busy", len(bench.current), kept)
    dut.rst_n.value = 0
    dut.qr_valid.value = 0
    await ClockCycles(dut.clk, 3)

    # Offer the next PRB in the first cycle after reset
    dut.rst_n.value = 1
    await send_all(bench, after)
    await bench.drain(kept + len(after))
    compare(dut._log, before[:kept] + after, bench.entries)
    assert bench.drops == 0, f"{bench.drops} drop words"


def diagonal_entry(value):
    """A diagonal of value/4096 and its reciprocal, by the rule of tdm_qr for the norm 16 value^2."""
    mant, exponent, normalized = lll_ref.rsqrt(16 * value * value)
    return lll_ref.sat(lll_ref.rnd(normalized * mant, 31 - exponent), 18), (mant, exponent - 14)


def crafted_state(seed):
    """An upper triangular R near the limits of its format, with diagonals down to 1 LSB."""
    rng = random.Random(seed)
    layers = rng.randrange(2, 9)
    style = rng.choice(["tiny", "floor"])
    top = (1 << 17) - 1
    r = np.zeros((8, 8, 2), dtype=np.int64)
    rcp = [(0, 0)] * 8
    for row in range(layers):
        if style == "tiny":
            value = rng.choice([1, 2, 3, 8, 9, rng.randrange(8, 200), rng.randrange(1000, top)])
        else:
            value = rng.choice([8, rng.randrange(8, 64), rng.randrange(64, 4096), rng.randrange(4096, top), top])
        r[row, row, 0], rcp[row] = diagonal_entry(value)
        for col in range(row + 1, layers):
            scale = rng.choice([top, top, 1 << rng.randrange(4, 17), 50 * value])
            r[row, col] = (max(-top - 1, min(top, rng.randrange(-scale, scale + 1))),
                           max(-top - 1, min(top, rng.randrange(-scale, scale + 1))))
    qh = np.zeros((8, 8, 2), dtype=np.int64)
    s = np.zeros((8, 2), dtype=np.int64)
    for row in range(layers):
        for antenna in range(8):
            qh[row, antenna] = (rng.randrange(-top - 1, top + 1), rng.randrange(-top - 1, top + 1))
        s[row] = (rng.randrange(-top - 1, top + 1), rng.randrange(-top - 1, top + 1))
    state = bittrue.zero_state(layers, erased=0)
    state.R, state.Qh, state.s, state.rcp = r, qh, s, rcp
    return state


# Seeds of crafted_state whose reduction saturates mu (with an overflow of T), an update of
# W, a rotation and the output, found by a search over the reference
SATURATING_SEEDS = (0, 7, 32, 254, 2666, 3847)


def full_scale_prb(rng, job, prb, nvar):
    """Every channel part at plus or minus full scale."""
    signs = rng.choice([-1.0, 1.0], size=(8, job.layers)) + 1j * rng.choice([-1.0, 1.0], size=(8, job.layers))
    words = stimulus.channel_words(signs * 7.9998)
    return Prb(job, prb, bittrue.qr(words, nvar, job))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_saturation(dut):
    """Crafted states that saturate mu, W updates, rotations and outputs, and full-scale channels."""
    bench = Bench(dut, ready_probability=0.8, seed=19)
    await bench.start()
    rng = np.random.default_rng(19)
    prbs = []
    for seed in SATURATING_SEEDS:
        state = crafted_state(seed)
        job = make_job(layers=state.layers, seq=12, tag=0xC0)
        prbs.append(Prb(job, len(prbs), state))
    for layers in (2, 8):
        job = make_job(layers=layers, seq=13, tag=0xD0)
        for nvar in (0, 1):
            prbs.append(full_scale_prb(rng, job, len(prbs), nvar))
    hits = {name: sum(item.ref.hits[name] for item in prbs) for name in prbs[0].ref.hits}
    dut._log.info("saturating steps by branch: %s", hits)
    for name, count in hits.items():
        assert count > 0, f"no PRB saturates the {name} branch"
    await send_all(bench, prbs)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)


def correlated_prb(rng, job, prb):
    """Layers that share a common part, which leaves diagonals close to their parts above."""
    H = stimulus.rayleigh_channel(rng, job.layers)
    H[:, 1:] = H[:, 1:] + rng.uniform(0, 3) * H[:, :1]
    return Prb(job, prb, bittrue.qr(stimulus.channel_words(H / 4), int(rng.integers(0, 4)), job))


def near_copy_prb(rng, job, prb):
    """A second column that is almost 300 times the first, to overflow T in a correction."""
    H = stimulus.rayleigh_channel(rng, 3) / 64
    H[:, 1] = 300 * H[:, 0] + 1e-4 * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
    return Prb(job, prb, bittrue.qr(stimulus.channel_words(H), 5, job))


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_half_correction(dut):
    """PRBs whose final pass needs one-half corrections, one of them overflowing T."""
    bench = Bench(dut, ready_probability=0.8, seed=20)
    await bench.start()
    rng = np.random.default_rng(20)
    prbs = []
    for attempt in range(600):
        layers = int(rng.integers(2, 9))
        job = make_job(layers=layers, delta=int(rng.integers(50, 100)), seq=14, tag=0xE0)
        item = correlated_prb(rng, job, len(prbs))
        if item.ref.corrections:
            prbs.append(item)
        if len(prbs) == 4:
            break
    assert len(prbs) == 4, f"found {len(prbs)} of 4 PRBs with corrections"
    job = make_job(layers=3, mods=(0, 1, 0, 0, 0, 0, 0, 0), seq=15, tag=0xF0)
    copy_rng = np.random.default_rng(3071)
    for attempt in range(400):
        item = near_copy_prb(copy_rng, job, len(prbs))
        if item.reduced.trace and item.reduced.trace[-1][0] == "correction overflow":
            prbs.append(item)
            break
    assert len(prbs) == 5, "no correction that overflows T"
    dut._log.info("sending %d PRBs with %d corrections", len(prbs), sum(item.ref.corrections for item in prbs))
    await send_all(bench, prbs)
    await bench.drain(len(prbs))
    compare(dut._log, prbs, bench.entries)
    overflow_events = [info for hits, info in bench.events if hits & (1 << EV_LLL_OVERFLOW)]
    assert overflow_events == [(job.tag << 9) | prbs[-1].prb], f"overflow events {overflow_events}"
