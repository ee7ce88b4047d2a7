"""tdm_qr against the bit-true model's QR function."""

import inspect
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tdm_model import bittrue
from tdm_model.job import Job

NUM_ANT = 8
MAX_LAYERS = 8
CH_BEATS = 33
READ_LATENCY = 2
CYCLE_BUDGET = 400
EV_PARITY_CH = 2
EV_RANK_DEF = 5

# Field widths, most significant first, as in tdm_pkg
JOB_FIELDS = [("seq", 4), ("tag", 8), ("first_prb", 9), ("prb_count", 9), ("layers", 4),
              ("mods", 16), ("delta", 7), ("m", 4), ("c", 8), ("adaptive_en", 1), ("lll_en", 1),
              ("swap_cap", 8), ("llr_scale", 8)]
INFO_FIELDS = [("job", 87), ("prb", 9), ("chan_entry", 3), ("first_of_job", 1), ("last_of_job", 1),
               ("recompute", 1), ("flags", 4)]
FLAG_BITS = {"erased": 3, "rank_def": 2, "capped": 1, "recomputed": 0}
STATE_FIELDS = [("info", 106), ("perm", 24), ("r", 2304), ("rcp", 184), ("qh", 2304), ("s", 288),
                ("reg_c", 128), ("gain", 29)]
VAL_W = 18


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def complex_array(word, count):
    """Split packed tdm_cval_t elements, element 0 in the low bits."""
    out = []
    for index in range(count):
        element = (word >> (36 * index)) & ((1 << 36) - 1)
        out.append((signed(element & ((1 << VAL_W) - 1), VAL_W), signed(element >> VAL_W, VAL_W)))
    return out


class Prb:
    """One PRB of stimulus: job, channel words and the expected result."""

    def __init__(self, job, number, entry, H, nvar, erased=False, parity_word=None, seq=0, tag=0):
        self.job = job
        self.number = number
        self.entry = entry
        self.H = H
        self.nvar = nvar
        self.erased = erased
        self.parity_word = parity_word
        self.seq = seq
        self.tag = tag
        self.recompute = False
        self.replayed = False

    def words(self):
        words = []
        for beat in range(32):
            antenna = beat // 4
            layer = 2 * (beat % 4)
            parts = [self.H[antenna, layer, 0], self.H[antenna, layer, 1],
                     self.H[antenna, layer + 1, 0], self.H[antenna, layer + 1, 1]]
            word = 0
            for index, part in enumerate(parts):
                word |= (int(part) & 0xFFFF) << (16 * index)
            words.append(word)
        words.append(self.nvar & 0xFFFF)
        return words

    def info_word(self):
        mods = 0
        for layer in range(MAX_LAYERS):
            mods |= self.job.mods[layer] << (2 * layer)
        job = pack(JOB_FIELDS, {"seq": self.seq, "tag": self.tag, "first_prb": 0, "prb_count": 1,
                                "layers": self.job.layers, "mods": mods, "delta": 75, "m": 8,
                                "c": 64, "llr_scale": self.job.llr_scale})
        flags = (1 << FLAG_BITS["erased"]) if self.erased else 0
        return pack(INFO_FIELDS, {"job": job, "prb": self.number, "chan_entry": self.entry,
                                  "recompute": int(self.recompute), "flags": flags})

    def expected(self):
        erased = self.erased or self.parity_word is not None
        state = bittrue.qr(self.H, self.nvar, self.job, erased=erased)
        return state, erased


def random_job(rng, layers):
    mods = tuple(rng.randrange(4) for _ in range(MAX_LAYERS))
    return Job(layers=layers, mods=mods, llr_scale=rng.randrange(1, 256))


def rayleigh(rng, scale=0.7):
    values = np.zeros((NUM_ANT, MAX_LAYERS, 2), dtype=np.int64)
    for antenna in range(NUM_ANT):
        for layer in range(MAX_LAYERS):
            for part in range(2):
                value = int(round(rng.gauss(0.0, scale) * 4096))
                values[antenna, layer, part] = min(max(value, -32768), 32767)
    return values


def saturations(prb):
    """Run the model on one PRB and name the source lines of the model whose saturation clipped."""
    clipped = set()
    original = bittrue.sat

    def logged(value, width):
        result = original(value, width)
        if np.any(np.asarray(result) != np.asarray(value)):
            caller = inspect.getframeinfo(inspect.currentframe().f_back)
            clipped.add(caller.code_context[0].strip())
        return result

    bittrue.sat = logged
    try:
        prb.expected()
    finally:
        bittrue.sat = original
    return clipped


def columns(vectors):
    """Channel matrix whose first layers are the given complex columns, rounded and limited to 16 bits."""
    H = np.zeros((NUM_ANT, MAX_LAYERS, 2), dtype=np.int64)
    for layer, vector in enumerate(vectors):
        for antenna in range(NUM_ANT):
            H[antenna, layer, 0] = min(max(int(round(vector[antenna].real)), -32768), 32767)
            H[antenna, layer, 1] = min(max(int(round(vector[antenna].imag)), -32768), 32767)
    return H


def compare(dut, prb, word, check_flags=True):
    """Compare one result word with the model, field by field."""
    state, erased = prb.expected()
    fields = unpack(STATE_FIELDS, word)
    info = unpack(INFO_FIELDS, fields["info"])
    flags = info["flags"]
    label = f"PRB {prb.number} ({prb.job.layers} layers)"
    assert info["prb"] == prb.number, f"{label}: result for PRB {info['prb']}"
    assert bool(flags >> FLAG_BITS["erased"] & 1) == erased, f"{label}: erased flag"
    assert bool(flags >> FLAG_BITS["recomputed"] & 1) == (prb.recompute or prb.replayed), \
        f"{label}: recomputed flag"
    assert info["recompute"] == int(prb.recompute), f"{label}: recompute bit"
    if check_flags:
        assert (flags >> FLAG_BITS["rank_def"] & 1) == (0 if erased else state.rank_def), \
            f"{label}: rank deficiency flag"

    perm = [(fields["perm"] >> (3 * index)) & 7 for index in range(MAX_LAYERS)]
    assert perm == list(state.perm), f"{label}: perm {perm}, model {list(state.perm)}"
    r = complex_array(fields["r"], 64)
    for row in range(MAX_LAYERS):
        for col in range(MAX_LAYERS):
            expected = tuple(int(v) for v in state.R[row, col])
            assert r[8 * row + col] == expected, f"{label}: R[{row}][{col}] {r[8 * row + col]}, model {expected}"
    qh = complex_array(fields["qh"], 64)
    for row in range(MAX_LAYERS):
        for ant in range(NUM_ANT):
            expected = tuple(int(v) for v in state.Qh[row, ant])
            assert qh[8 * row + ant] == expected, f"{label}: Qh[{row}][{ant}] {qh[8 * row + ant]}, model {expected}"
    s = complex_array(fields["s"], 8)
    for row in range(MAX_LAYERS):
        expected = tuple(int(v) for v in state.s[row])
        assert s[row] == expected, f"{label}: s[{row}] {s[row]}, model {expected}"
    for row in range(MAX_LAYERS):
        element = (fields["rcp"] >> (23 * row)) & ((1 << 23) - 1)
        got = (element & 0xFFFF, signed(element >> 16, 7))
        assert got == tuple(state.rcp[row]), f"{label}: rcp[{row}] {got}, model {state.rcp[row]}"
        reg = (fields["reg_c"] >> (16 * row)) & 0xFFFF
        assert reg == state.reg[row], f"{label}: reg[{row}] {reg}, model {state.reg[row]}"
    gain = (fields["gain"] & ((1 << 23) - 1), fields["gain"] >> 23)
    assert gain == tuple(state.gain), f"{label}: gain {gain}, model {state.gain}"
    return state


class Bench:
    """Drives the PRB stream, serves the channel buffer and collects results."""

    def __init__(self, dut, rng, gnt_rate=1.0, ready_rate=1.0):
        self.dut = dut
        self.rng = rng
        self.gnt_rate = gnt_rate
        self.ready_rate = ready_rate
        self.buffer = {}
        self.pending = deque()
        self.recompute = deque()
        self.results = []
        self.cycle = 0
        self.accepted = {}
        self.accepted_prbs = {}
        self.committed = {}
        self.finished = {}
        self.events = []
        self.ended = 0
        self.prb_done = 0
        self.auto_commit = 1
        self.script = deque()

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        for name in ("prb_valid", "prb_data", "recompute_valid", "recompute_data", "chan_gnt",
                     "chan_rvalid", "chan_rdata", "chan_perr", "qr_ready", "ended"):
            getattr(dut, name).value = 0
        dut.auto_commit.value = 1
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def store(self, prb):
        words = prb.words()
        parity = {prb.parity_word} if prb.parity_word is not None else set()
        self.buffer[prb.entry] = (words, parity)

    async def run(self):
        dut = self.dut
        returns = deque([None] * READ_LATENCY)
        offered = None
        offered_recompute = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Channel buffer returns and a random grant
            word = returns.popleft()
            if word is None:
                dut.chan_rvalid.value = 0
            else:
                dut.chan_rvalid.value = 1
                dut.chan_rdata.value = word[0]
                dut.chan_perr.value = int(word[1])
            dut.chan_gnt.value = int(self.rng.random() < self.gnt_rate)

            # Input streams
            if offered is None and self.pending:
                offered = self.pending.popleft()
                self.store(offered)
            dut.prb_valid.value = int(offered is not None)
            dut.prb_data.value = offered.info_word() if offered is not None else 0
            if offered_recompute is None and self.recompute and self.recompute[0][0] <= self.cycle:
                offered_recompute = self.recompute.popleft()[1]
                offered_recompute.recompute = True
            dut.recompute_valid.value = int(offered_recompute is not None)
            dut.recompute_data.value = offered_recompute.info_word() if offered_recompute is not None else 0
            if self.script:
                ready, self.auto_commit, self.ended = self.script.popleft()
            else:
                ready = int(self.rng.random() < self.ready_rate)
            dut.qr_ready.value = ready
            dut.auto_commit.value = self.auto_commit
            dut.ended.value = self.ended

            await ReadOnly()
            granted = None
            if int(dut.chan_req.value) and int(dut.chan_gnt.value):
                words, parity = self.buffer[int(dut.chan_entry.value)]
                address = int(dut.chan_addr.value)
                granted = (words[address], address in parity)
            returns.append(granted)
            if offered is not None and int(dut.prb_ready.value):
                self.accepted[offered.number] = self.cycle
                self.accepted_prbs[offered.number] = offered
                offered = None
            if offered_recompute is not None and int(dut.recompute_ready.value):
                # Every PRB taken without a committed result is replayed behind the recompute
                for number, prb in self.accepted_prbs.items():
                    if not self.committed.get(number, False):
                        prb.replayed = True
                offered_recompute = None
            if int(dut.qr_valid.value) and int(dut.qr_ready.value):
                data = int(dut.qr_data.value)
                number = unpack(INFO_FIELDS, unpack(STATE_FIELDS, data)["info"])["prb"]
                self.finished[number] = self.cycle
                self.committed[number] = bool(self.auto_commit)
                self.results.append(data)
            hit = int(dut.event_hit.value)
            if hit:
                self.events.append((hit, int(dut.event_info.value)))
            self.prb_done += int(dut.prb_done.value)

    async def wait_results(self, count, limit=200000):
        waited = 0
        while len(self.results) < count:
            await RisingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, f"only {len(self.results)} of {count} results after {limit} cycles"

    async def wait_idle(self):
        for _ in range(50):
            await RisingEdge(self.dut.clk)
        await ReadOnly()
        assert not int(self.dut.busy.value), "busy stays high with no work"


async def run_prbs(dut, bench, prbs, check_flags=True):
    first = len(bench.results)
    for prb in prbs:
        bench.pending.append(prb)
    await bench.wait_results(first + len(prbs))
    for prb, word in zip(prbs, bench.results[first:]):
        compare(dut, prb, word, check_flags)


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_every_layer_count(dut):
    """Random Rayleigh channels, mixed modulations, random grants and output stalls."""
    rng = random.Random(101)
    bench = Bench(dut, rng, gnt_rate=0.6, ready_rate=0.5)
    await bench.start()
    number = 0
    for layers in range(1, MAX_LAYERS + 1):
        prbs = []
        for _ in range(4):
            nvar = rng.choice([rng.randrange(1, 65536), rng.randrange(1, 2000), rng.randrange(20000, 65536)])
            prbs.append(Prb(random_job(rng, layers), number, number % 8, rayleigh(rng), nvar))
            number += 1
        await run_prbs(dut, bench, prbs)
        dut._log.info("%d layers: %d PRBs match the model", layers, len(prbs))
    await bench.wait_idle()
    assert bench.prb_done == number, f"prb_done pulsed {bench.prb_done} times for {number} PRBs"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_corner_channels(dut):
    """Duplicate columns, a dead antenna, full scale, zero and extreme noise variance."""
    rng = random.Random(202)
    bench = Bench(dut, rng, gnt_rate=0.8, ready_rate=0.7)
    await bench.start()
    cases = []

    for layers in (2, 4, 8):
        H = rayleigh(rng)
        H[:, 1] = H[:, 0]
        cases.append(("duplicate columns", layers, H, rng.randrange(50, 5000)))
        H = rayleigh(rng)
        H[:, 1] = H[:, 0]
        cases.append(("duplicate columns, zero noise", layers, H, 0))
        H = rayleigh(rng)
        H[rng.randrange(NUM_ANT)] = 0
        cases.append(("dead antenna", layers, H, rng.randrange(50, 5000)))
        H = np.array([[[rng.choice([-32768, 32767]) for _ in range(2)] for _ in range(8)] for _ in range(8)])
        cases.append(("full scale, minimum noise", layers, H, 1))
        cases.append(("full scale, zero noise", layers, H, 0))
        cases.append(("random, zero noise", layers, rayleigh(rng), 0))
        cases.append(("random, largest noise", layers, rayleigh(rng), 65535))
        cases.append(("zero channel", layers, np.zeros((8, 8, 2), dtype=np.int64), rng.randrange(1, 65536)))
        cases.append(("weak channel", layers, rayleigh(rng, 0.002), rng.randrange(1, 20)))

    prbs = [Prb(random_job(rng, layers), index, index % 8, H, nvar)
            for index, (_, layers, H, nvar) in enumerate(cases)]
    await run_prbs(dut, bench, prbs)
    for (name, layers, _, _), prb in zip(cases, prbs):
        state, _ = prb.expected()
        dut._log.info("%-30s %d layers: match, rank deficient %d", name, layers, state.rank_def)
    rank_events = sum(1 for hit, _ in bench.events if hit >> EV_RANK_DEF & 1)
    expected_events = sum(prb.expected()[0].rank_def for prb in prbs)
    assert expected_events > 0, "no case was rank deficient"
    assert rank_events == expected_events, f"{rank_events} rank events, expected {expected_events}"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_cycle_budget(dut):
    """Cycles per PRB for every layer count, without stalls."""
    rng = random.Random(303)
    bench = Bench(dut, rng)
    await bench.start()
    number = 0
    worst = 0
    for layers in range(1, MAX_LAYERS + 1):
        prbs = []
        for _ in range(4):
            prbs.append(Prb(random_job(rng, layers), number, number % 8, rayleigh(rng), rng.randrange(1, 65536)))
            number += 1
        await run_prbs(dut, bench, prbs)
        numbers = [prb.number for prb in prbs]
        latency = max(bench.finished[n] - bench.accepted[n] for n in numbers)
        interval = (bench.finished[numbers[-1]] - bench.finished[numbers[0]]) / (len(numbers) - 1)
        dut._log.info("%d layers: %.1f cycles per PRB back to back, %d cycles from accept to result",
                      layers, interval, latency)
        worst = max(worst, interval, latency)
        assert interval <= CYCLE_BUDGET, f"{layers} layers take {interval} cycles per PRB"
    dut._log.info("worst case %d cycles per PRB, budget %d", worst, CYCLE_BUDGET)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_erasure(dut):
    """Erased PRBs pass with zero state, a channel parity error erases its PRB."""
    rng = random.Random(404)
    bench = Bench(dut, rng, gnt_rate=0.7, ready_rate=0.6)
    await bench.start()
    prbs = []
    for index in range(12):
        layers = rng.randrange(1, MAX_LAYERS + 1)
        prb = Prb(random_job(rng, layers), index, index % 8, rayleigh(rng), rng.randrange(1, 65536),
                  tag=rng.randrange(256))
        if index % 4 == 1:
            prb.erased = True
        if index % 4 == 2:
            prb.parity_word = rng.randrange(CH_BEATS)
        prbs.append(prb)
    await run_prbs(dut, bench, prbs)
    parity_events = [info for hit, info in bench.events if hit >> EV_PARITY_CH & 1]
    expected = [(prb.tag << 9) | prb.number for prb in prbs if prb.parity_word is not None]
    assert parity_events == expected, f"parity events {parity_events}, expected {expected}"
    dut._log.info("%d erased and %d parity PRBs passed as zero state", 3, len(expected))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ended_jobs(dut):
    """PRBs of an ended job are dropped, in the queue or in flight."""
    rng = random.Random(505)
    bench = Bench(dut, rng, gnt_rate=0.7, ready_rate=0.8)
    await bench.start()
    live = [Prb(random_job(rng, 8), index, index % 8, rayleigh(rng), rng.randrange(1, 65536), seq=1)
            for index in range(3)]
    dead = [Prb(random_job(rng, 8), 10 + index, index % 8, rayleigh(rng), rng.randrange(1, 65536), seq=5)
            for index in range(3)]

    # End the job while its first PRB is being computed
    for prb in dead:
        bench.pending.append(prb)
    while dead[0].number not in bench.accepted:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 100)
    bench.ended = 1 << 5
    await ClockCycles(dut.clk, 20)
    await run_prbs(dut, bench, live)
    assert len(bench.results) == len(live), f"{len(bench.results)} results, ended PRBs leaked"
    bench.ended = 0
    await bench.wait_idle()
    dut._log.info("3 PRBs of an ended job dropped, %d live PRBs match", len(live))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_recompute(dut):
    """A recompute request preempts the PRB in progress, which then resumes in order."""
    rng = random.Random(606)
    bench = Bench(dut, rng, gnt_rate=0.8, ready_rate=1.0)
    await bench.start()
    prbs = [Prb(random_job(rng, rng.randrange(1, 9)), index, index % 8, rayleigh(rng),
                rng.randrange(1, 65536)) for index in range(4)]
    redo = Prb(random_job(rng, 6), 40, 7, rayleigh(rng), rng.randrange(1, 65536))
    bench.store(redo)
    for prb in prbs:
        bench.pending.append(prb)
    while prbs[1].number not in bench.accepted:
        await RisingEdge(dut.clk)
    bench.recompute.append((bench.cycle + 60, redo))
    await bench.wait_results(len(prbs) + 1)
    order = [unpack(INFO_FIELDS, unpack(STATE_FIELDS, word)["info"])["prb"] for word in bench.results]
    assert order == [0, 40, 1, 2, 3], f"result order {order}"
    for prb in prbs:
        compare(dut, prb, bench.results[order.index(prb.number)])
    compare(dut, redo, bench.results[1])
    await bench.wait_idle()
    dut._log.info("recompute went first, result order %s", order)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_commit_behind_ended_head(dut):
    """A commit for the second list entry in the cycle in which the head entry's job ends."""
    rng = random.Random(707)
    bench = Bench(dut, rng, ready_rate=0.0)
    await bench.start()
    head = Prb(random_job(rng, 4), 0, 0, rayleigh(rng), rng.randrange(1, 65536), seq=3)
    second = Prb(random_job(rng, 4), 1, 1, rayleigh(rng), rng.randrange(1, 65536), seq=4)
    redo = Prb(random_job(rng, 4), 2, 2, rayleigh(rng), rng.randrange(1, 65536), seq=6)
    bench.store(redo)
    bench.pending.extend([head, second])

    # Hold both results until the second one waits behind the first
    while second.number not in bench.accepted:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 3 * CYCLE_BUDGET)
    assert not bench.results, "a result was taken while the output stalled"

    # Take the head result uncommitted, then commit the second as the head's job ends
    bench.script.extend([(1, 0, 0), (1, 1, 1 << head.seq)])
    await bench.wait_results(2)
    bench.ready_rate = 1.0
    compare(dut, head, bench.results[0])
    compare(dut, second, bench.results[1])
    dut._log.info("second PRB committed in the cycle the head job ended")

    # A recompute replays every uncommitted entry, and there must be none
    bench.recompute.append((bench.cycle + 10, redo))
    await bench.wait_results(3)
    await ClockCycles(dut.clk, 3 * CYCLE_BUDGET)
    numbers = [unpack(INFO_FIELDS, unpack(STATE_FIELDS, word)["info"])["prb"] for word in bench.results]
    assert numbers == [0, 1, 2], f"results for PRBs {numbers}, expected 0, 1 and the recompute 2"
    compare(dut, redo, bench.results[2])
    bench.ended = 0
    await bench.wait_idle()
    dut._log.info("recompute after the commit replayed nothing, results %s", numbers)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_saturation(dut):
    """Channels that drive the column update and the shift vector into saturation."""
    rng = random.Random(808)
    bench = Bench(dut, rng, gnt_rate=0.8, ready_rate=0.7)
    await bench.start()

    # The pivot has the smallest norm, and the rest of the column it projects from is full scale
    pivot = np.array([-10000.0] + [4472.0] * 7)
    parallel = np.full(NUM_ANT, 1000.0 + 1000.0j)
    cases = [
        ("full scale", 2, [np.full(NUM_ANT, 32767 + 32767j)] * 2, "shift vector"),
        ("parallel at +45 degrees", 3, [parallel] + [parallel * 32 * np.exp(0.25j * np.pi)] * 2, "shift vector"),
        ("parallel at +135 degrees", 3, [parallel] + [parallel * 32 * np.exp(0.75j * np.pi)] * 2, "shift vector"),
        ("parallel at -135 degrees", 3, [parallel] + [parallel * 32 * np.exp(-0.75j * np.pi)] * 2, "shift vector"),
        ("residual above, real", 2, [pivot, np.full(NUM_ANT, 32767.0)], "update"),
        ("residual below, real", 2, [pivot, np.full(NUM_ANT, -32768.0)], "update"),
        ("residual above, imaginary", 2, [pivot * 1j, np.full(NUM_ANT, 32767j)], "update"),
        ("residual below, imaginary", 2, [pivot * 1j, np.full(NUM_ANT, -32768j)], "update"),
        ("residual, eight layers", 8, [pivot, np.full(NUM_ANT, 32767.0)] + [np.full(NUM_ANT, 20000j)] * 6, "update"),
    ]
    sites = {"update": "- rnd(prod", "shift vector": "np.sum(R[k, k:"}

    prbs = []
    for index, (name, layers, vectors, site) in enumerate(cases):
        job = Job(layers=layers, mods=(0,) * MAX_LAYERS, llr_scale=rng.randrange(1, 256))
        prb = Prb(job, index, index % 8, columns(vectors), 1)
        clipped = saturations(prb)
        assert any(sites[site] in line for line in clipped), f"{name}: the model does not saturate the {site}"
        prbs.append(prb)
    await run_prbs(dut, bench, prbs)
    for (name, layers, _, site), prb in zip(cases, prbs):
        dut._log.info("%-28s %d layers: %s saturated, match", name, layers, site)
    await bench.wait_idle()
