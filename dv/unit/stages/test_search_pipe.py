"""Search pipeline against the bit-true model."""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tdm_model import bittrue as bt
from tdm_model.job import Job

import search_tokens as st

LEVELS = 16
M_MAX = 8
MAX_LAYERS = 8


def configure(dut):
    """Take the instance size from the testbench top."""
    global LEVELS, M_MAX, MAX_LAYERS
    LEVELS = len(dut.bank_free) // 2
    M_MAX = int(dut.m_max.value)
    MAX_LAYERS = LEVELS // 2
    dut._log.info("instance: %d levels, M up to %d", LEVELS, M_MAX)


class Prb:
    """One PRB: its job, state, bank and tokens."""

    def __init__(self, job, state, bank, erase=False):
        self.job = job
        self.state = state
        self.bank = bank
        self.erase = erase
        self.tokens = []
        self.load_delay = 0
        self.loaded_at = None

    def tag(self):
        prb = self.tokens[0]["prb"] if self.tokens else getattr(self, "number", 0)
        return (self.job.seq << 9) | prb


class Bench:
    """Token source, sink, loader and scoreboard around the pipeline."""

    def __init__(self, dut, seed, in_rate=1.0, out_rate=1.0, watchdog_limit=8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.in_rate = in_rate
        self.out_rate = out_rate
        self.watchdog_limit = watchdog_limit
        self.prbs = []
        self.expected = deque()
        self.received = 0
        self.loads = []
        self.watchdog_pulses = 0
        self.cycle = 0
        self.first_out = None
        self.last_out = None
        self.stage_times = []

    def add_prb(self, prb):
        self.prbs.append(prb)
        for token in prb.tokens:
            expected, loads = st.expected_token(token, prb.state, prb.job, self.watchdog_limit,
                                                bank_erased=prb.erase)
            if prb.load_delay:
                expected["waits_for"] = prb
            self.expected.append(expected)
            if loads is not None:
                self.loads.append(loads)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tok_i_valid.value = 0
        dut.tok_i_data.value = 0
        dut.tok_o_ready.value = 0
        dut.load_valid.value = 0
        dut.load_bank.value = 0
        dut.load_level.value = 0
        dut.load_addr.value = 0
        dut.load_data.value = 0
        dut.load_set_valid.value = 0
        dut.load_set_erase.value = 0
        dut.load_tag.value = 0
        dut.abort.value = 0
        dut.ended.value = 0
        dut.watchdog_limit.value = self.watchdog_limit
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        configure(dut)
        self.stage_times = [[] for _ in range(LEVELS)]

    async def loader(self):
        """Load every PRB into every stage in pipeline order, each bank once it is free."""
        dut = self.dut
        for prb in self.prbs:
            for _ in range(prb.load_delay):
                await RisingEdge(dut.clk)
            for level in reversed(range(LEVELS)):
                while True:
                    await ReadOnly()
                    free = int(dut.bank_free.value)
                    if (free >> (2 * level + prb.bank)) & 1:
                        break
                    await RisingEdge(dut.clk)
                await RisingEdge(dut.clk)
                if not prb.erase:
                    for address, word in st.bank_words(prb.state, level):
                        dut.load_valid.value = 1
                        dut.load_bank.value = prb.bank
                        dut.load_level.value = level
                        dut.load_addr.value = address
                        dut.load_data.value = word
                        await RisingEdge(dut.clk)
                    dut.load_valid.value = 0
                dut.load_set_valid.value = 1
                dut.load_set_erase.value = int(prb.erase)
                dut.load_tag.value = prb.tag()
                dut.load_bank.value = prb.bank
                dut.load_level.value = level
                await RisingEdge(dut.clk)
                dut.load_set_valid.value = 0
                dut.load_set_erase.value = 0
            prb.loaded_at = self.cycle

    async def source(self):
        dut = self.dut
        sent = 0
        last_of_seq = {}
        for prb in self.prbs:
            # Reuse a sequence number only once the tokens of its last job have left, as the
            # job queue does
            seq = prb.job.seq
            while self.received < last_of_seq.get(seq, 0):
                await RisingEdge(dut.clk)
            sent += len(prb.tokens)
            last_of_seq[seq] = sent
            for token in prb.tokens:
                word = st.pack_token(token)
                while self.rng.random() >= self.in_rate:
                    await RisingEdge(dut.clk)
                dut.tok_i_valid.value = 1
                dut.tok_i_data.value = word
                while True:
                    await RisingEdge(dut.clk)
                    if int(dut.tok_i_ready.value):
                        break
                dut.tok_i_valid.value = 0

    async def sink(self, total, timeout):
        dut = self.dut
        idle = 0
        while self.received < total:
            await RisingEdge(dut.clk)
            self.cycle += 1
            dut.tok_o_ready.value = int(self.rng.random() < self.out_rate)
            await ReadOnly()
            self.watchdog_pulses += int(dut.watchdog_hit.value)
            self.sample_stages()
            if int(dut.tok_o_valid.value) and int(dut.tok_o_ready.value):
                got = st.unpack_token(int(dut.tok_o_data.value))
                self.check(got)
                idle = 0
                if self.first_out is None:
                    self.first_out = self.cycle
                self.last_out = self.cycle
            else:
                idle += 1
                assert idle < timeout, f"no output for {timeout} cycles after {self.received} tokens"

    def sample_stages(self):
        try:
            valid = int(self.dut.u_pipe.link_valid.value)
            ready = int(self.dut.u_pipe.link_ready.value)
        except (AttributeError, ValueError):
            return
        for level in range(LEVELS):
            if (valid >> level) & (ready >> level) & 1:
                self.stage_times[level].append(self.cycle)

    def check(self, got):
        assert self.expected, "output token with nothing expected"
        expected = self.expected.popleft()
        index = self.received
        waits_for = expected.pop("waits_for", None)
        if waits_for is not None:
            assert waits_for.loaded_at is not None, f"token {index} left before its banks were loaded"
        st.check_list(got, min(expected["job"]["m"], M_MAX))
        for field in ("prb", "re_idx", "flags", "count", "c_eff", "yred"):
            assert got[field] == expected[field], (
                f"token {index}: {field} {got[field]} != {expected[field]}")
        assert got["job"] == expected["job"], f"token {index}: job fields differ"
        assert got["metric"] == expected["metric"], (
            f"token {index}: metrics {got['metric']} != {expected['metric']}")
        assert got["sym"] == expected["sym"], (
            f"token {index}: symbols {got['sym'][:expected['count']]} != "
            f"{expected['sym'][:expected['count']]}")
        self.received += 1
        if self.received % 50 == 0:
            self.dut._log.info("%d tokens checked", self.received)

    async def run(self, timeout=4000):
        total = len(self.expected)
        cocotb.start_soon(self.loader())
        cocotb.start_soon(self.source())
        await self.sink(total, timeout)
        assert not self.expected
        self.dut._log.info("%d tokens matched the model", total)
        await RisingEdge(self.dut.clk)


def make_job(rng, layers, mods, m, c, adaptive, lll=0, seq=0):
    return Job(layers=layers, mods=tuple(mods), m=m, c=c, adaptive_en=adaptive, lll_en=lll,
               seq=seq, tag=rng.integers(0, 256))


def random_prb(rng, bank, layers, mods, m, c, adaptive, lll, count, ebn0_db, prb_number):
    job = make_job(rng, layers, mods, m, c, adaptive, lll, seq=prb_number % 16)
    state, H = st.random_state(rng, job, ebn0_db)
    prb = Prb(job, state, bank)
    targets = st.received(rng, state, H, job, ebn0_db, count)
    for index, yred in enumerate(targets):
        prb.tokens.append(st.new_token(job, prb_number, index, bank, yred,
                                       first_of_prb=int(index == 0),
                                       last_of_prb=int(index == count - 1)))
    return prb


def random_mods(rng, layers):
    return [int(rng.integers(0, 4)) for _ in range(layers)]


# A stuck pipeline fails the test after 50,000 cycles, about four times the longest test
@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_layers_and_modulations(dut):
    """Every layer count with random modulation mixes, adaptive on and off, M = 1 and M_MAX."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(21)
    bench = Bench(dut, 21, in_rate=0.7, out_rate=0.7)
    await bench.reset()
    number = 0
    for layers in range(1, MAX_LAYERS + 1):
        for adaptive in (0, 1):
            for m in (1, M_MAX):
                mods = random_mods(rng, layers)
                c = int(rng.integers(8, 200))
                prb = random_prb(rng, number % 2, layers, mods, m, c, adaptive, int(rng.integers(0, 2)),
                                 3, float(rng.uniform(8, 25)), number)
                dut._log.info("PRB %d: L=%d mods=%s M=%d C=%d adaptive=%d", number, layers, mods, m, c,
                              adaptive)
                bench.add_prb(prb)
                number += 1
    await bench.run()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_prb_switches(dut):
    """Short PRBs with different job parameters and banks, so several PRBs share the pipeline."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(5)
    bench = Bench(dut, 5, in_rate=1.0, out_rate=0.9)
    await bench.reset()
    for number in range(10):
        layers = int(rng.integers(1, MAX_LAYERS + 1))
        m = int(rng.integers(1, M_MAX + 1))
        prb = random_prb(rng, number % 2, layers, random_mods(rng, layers), m, int(rng.integers(0, 256)),
                         int(rng.integers(0, 2)), 1, int(rng.integers(1, 6)), 15.0, number)
        bench.add_prb(prb)
    await bench.run()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_watchdog(dut):
    """Watchdog limits that cut the enumeration, zero included."""
    Clock(dut.clk, 2, unit="ns").start()
    await RisingEdge(dut.clk)
    configure(dut)
    for limit in ((1, 0, 2) if M_MAX > 2 else (1, 0)):
        rng = np.random.default_rng(100 + limit)
        bench = Bench(dut, 100 + limit, in_rate=0.8, out_rate=0.8, watchdog_limit=limit)
        await bench.reset()
        layers = MAX_LAYERS
        for number in range(2):
            prb = random_prb(rng, number % 2, layers, [2] * layers, M_MAX, 255, number, 0, 4, 10.0, number)
            bench.add_prb(prb)
        fired = sum(1 for token in bench.expected if token["flags"]["watchdog"])
        dut._log.info("watchdog limit %d: %d of %d REs cut in the model", limit, fired, len(bench.expected))
        assert fired > 0, "stimulus does not reach the watchdog"
        await bench.run()
        assert bench.watchdog_pulses > 0, "watchdog_hit never pulsed"


def half_state(rng, job):
    """Diagonal 1.0 with reciprocal exactly 1.0 and small integer couplings."""
    qr_state = bt.zero_state(job.layers, erased=0)
    for j in range(job.layers):
        qr_state.R[j, j] = (4096, 0)
        qr_state.rcp[j] = (1 << 15, 0)
        for k in range(j + 1, job.layers):
            qr_state.R[j, k] = (4096 * int(rng.integers(-1, 2)), 4096 * int(rng.integers(-1, 2)))
    return bt.lll(qr_state, job)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ties_and_halves(dut):
    """Centres at exactly .5 and equal metrics, resolved by the enumeration index."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(77)
    bench = Bench(dut, 77, in_rate=0.6, out_rate=0.6)
    await bench.reset()
    for number in range(4):
        layers = [MAX_LAYERS, 1, 2, MAX_LAYERS][number]
        adaptive = number % 2
        job = make_job(rng, layers, [int(rng.integers(0, 4)) for _ in range(layers)],
                       [M_MAX, 1, M_MAX, 2 if M_MAX >= 2 else 1][number], 64, adaptive, seq=number)
        prb = Prb(job, half_state(rng, job), number % 2)
        for index in range(4):
            yred = [0] * st.NUM_LEVELS
            for level in range(2 * layers):
                yred[level] = 2048 * int(rng.integers(-9, 9) * 2 + 1)
            prb.tokens.append(st.new_token(job, number, index, number % 2, yred,
                                           last_of_prb=int(index == 3)))
        bench.add_prb(prb)
    ties = sum(1 for token in bench.expected
               if len(set(token["metric"][:token["count"]])) < token["count"])
    dut._log.info("%d of %d REs carry tied metrics", ties, len(bench.expected))
    assert ties > 0, "stimulus has no tie"
    await bench.run()


def fixed_state(job, couplings, reciprocals):
    """PRB state with the given entries of R and reciprocals, the rest zero."""
    qr_state = bt.zero_state(job.layers, erased=0)
    for (row, column), value in couplings.items():
        qr_state.R[row, column] = value
    for row, value in reciprocals.items():
        qr_state.rcp[row] = value
    return bt.lll(qr_state, job)


SATURATIONS = ("b_high", "b_low", "shift_left_clamp", "shift_right_clamp", "centre_high",
               "centre_low", "symbol_high", "symbol_low", "error_high", "error_low", "metric_high")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_saturation(dut):
    """Banks and targets that drive every saturation and shift clamp of the stages."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(61)
    bench = Bench(dut, 61, in_rate=0.8, out_rate=0.8)
    await bench.reset()
    top = (1 << 17) - 1
    cases = [
        # Tiny diagonal and full-scale couplings: centre, symbol and interference saturate
        ({(1, 1): (16, 0), (0, 0): (4096, 0), (0, 1): (top, -(1 << 17))},
         {1: (1 << 15, -8), 0: (1 << 15, 0)},
         [[0, 0, top, -top], [5000, -5000, -top, top]]),
        # Diagonals far above their reciprocals: the error and the metric saturate
        ({(1, 1): (top, 0), (0, 0): (top, 0), (0, 1): (4096, 0)},
         {1: (1 << 15, 0), 0: (1 << 15, 0)},
         [[100000, -100000, 100000, -100000], [-70000, 3000, 90000, 20000]]),
        # Reciprocal exponents past both shift limits
        ({(1, 1): (4096, 0), (0, 0): (4096, 0), (0, 1): (4096, 0)},
         {1: (1 << 15, -40), 0: (1 << 15, 30)},
         [[1000, -1000, 50, -50], [-3, 7, -20000, 20000]]),
    ]
    hits = dict.fromkeys(SATURATIONS, 0)
    for number, (couplings, reciprocals, targets) in enumerate(cases):
        job = make_job(rng, 2, [3, 3], M_MAX, 64, 0, seq=number)
        state = fixed_state(job, couplings, reciprocals)
        prb = Prb(job, state, number % 2)
        targets = targets + [[int(v) for v in rng.integers(-top, top, 4)] for _ in range(2)]
        for index, levels in enumerate(targets):
            yred = list(levels) + [0] * (st.NUM_LEVELS - 4)
            prb.tokens.append(st.new_token(job, number, index, number % 2, yred,
                                           last_of_prb=int(index == len(targets) - 1)))
            for name, value in st.saturation_hits(state, yred, job, job.c, bench.watchdog_limit).items():
                hits[name] += value
        bench.add_prb(prb)
    dut._log.info("saturations in the model: %s", hits)
    missing = [name for name, value in hits.items() if value == 0]
    assert not missing, f"stimulus reaches no {missing}"
    await bench.run()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_erased_and_markers(dut):
    """Erased and marker tokens pass without a bank, and a bank loaded as erased erases its REs."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(9)
    bench = Bench(dut, 9, in_rate=0.8, out_rate=0.5)
    await bench.reset()
    layers = min(4, MAX_LAYERS)
    live = random_prb(rng, 0, layers, random_mods(rng, layers), M_MAX, 64, 1, 0, 6, 15.0, 0)
    live.tokens[2]["flags"]["erased"] = 1
    live.tokens[4]["flags"]["marker"] = 1
    live.tokens[4]["flags"]["erased"] = 1
    bench.add_prb(live)
    dead = random_prb(rng, 1, layers, random_mods(rng, layers), M_MAX, 64, 0, 0, 4, 15.0, 1)
    dead.erase = True
    bench.add_prb(dead)
    after = random_prb(rng, 0, layers, random_mods(rng, layers), 1, 64, 0, 0, 4, 15.0, 2)
    bench.add_prb(after)
    await bench.run()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_mid_traffic(dut):
    """Reset with tokens in every stage, then a clean run from the first cycle after reset."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(44)
    bench = Bench(dut, 44, in_rate=1.0, out_rate=0.5)
    await bench.reset()
    for number in range(3):
        layers = MAX_LAYERS
        bench.add_prb(random_prb(rng, number % 2, layers, random_mods(rng, layers), M_MAX, 128, 1, 0, 8,
                                 15.0, number))
    tasks = [cocotb.start_soon(bench.loader()), cocotb.start_soon(bench.source())]
    await ClockCycles(dut.clk, 150)
    for task in tasks:
        task.cancel()
    dut._log.info("reset after 150 cycles with the pipeline busy")

    bench = Bench(dut, 45, in_rate=0.9, out_rate=0.9)
    await bench.reset()
    await ReadOnly()
    assert not int(dut.tok_o_valid.value), "output valid right after reset"
    assert int(dut.bank_free.value) == (1 << (2 * LEVELS)) - 1, "banks not free after reset"
    await RisingEdge(dut.clk)
    for number in range(2):
        layers = int(rng.integers(1, MAX_LAYERS + 1))
        bench.add_prb(random_prb(rng, number % 2, layers, random_mods(rng, layers), M_MAX, 96, 1, 1, 5,
                                 18.0, number))
    await bench.run()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_throughput(dut):
    """Cycles per RE per stage at the measured candidate load, no stalls."""
    Clock(dut.clk, 2, unit="ns").start()
    if MAX_LAYERS < 8:
        dut._log.info("throughput is measured on the full instance only")
        return
    # 64QAM 8x8 at 23 dB adaptive, then fixed expansion at exactly 40 and 64 candidates
    for adaptive, c, m, ebn0_db in ((1, 64, 8, 23.0), (1, 255, 8, 23.0), (1, 255, 8, 8.0),
                                    (0, 64, 5, 23.0), (0, 64, 8, 23.0)):
        rng = np.random.default_rng(300 + c + adaptive + m)
        bench = Bench(dut, 300 + c, in_rate=1.0, out_rate=1.0)
        await bench.reset()
        count = 60
        prb = random_prb(rng, 0, 8, [2] * 8, m, c, adaptive, 1, count, ebn0_db, 0)
        bench.add_prb(prb)
        await bench.run()
        loads = np.array(bench.loads)
        mean_load = loads.mean(axis=0)
        worst_interval = 0.0
        for level in reversed(range(LEVELS)):
            times = bench.stage_times[level]
            interval = (times[-1] - times[len(times) // 4]) / (len(times) - 1 - len(times) // 4) \
                if len(times) > 8 else float("nan")
            worst_interval = max(worst_interval, interval)
            dut._log.info("adaptive=%d C=%d M=%d %.0f dB level %2d: %5.1f candidates, %4.2f cycles per RE",
                          adaptive, c, m, ebn0_db, level, mean_load[level], interval)
        overall = (bench.last_out - bench.first_out) / (count - 1)
        dut._log.info("adaptive=%d C=%d M=%d %.0f dB: mean stage load %.1f, max %.1f candidates, "
                      "pipeline %.2f cycles per RE, slowest stage %.2f",
                      adaptive, c, m, ebn0_db, mean_load.mean(), mean_load.max(), overall, worst_interval)
        if loads.max() <= 40:
            assert worst_interval <= 5.05, (
                f"{worst_interval:.2f} cycles per RE in a stage with at most {loads.max()} candidates")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_erased_before_bank(dut):
    """Erased REs of a PRB with state wait for its late banks, and the last one frees them."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(12)
    bench = Bench(dut, 12, in_rate=1.0, out_rate=0.8)
    await bench.reset()
    layers = min(3, MAX_LAYERS)
    bench.add_prb(random_prb(rng, 0, layers, random_mods(rng, layers), M_MAX, 80, 1, 0, 4, 15.0, 0))
    late = random_prb(rng, 1, layers, random_mods(rng, layers), M_MAX, 80, 1, 0, 5, 15.0, 1)
    for token in late.tokens:
        token["flags"]["erased"] = 1
    late.load_delay = 300
    bench.add_prb(late)
    for number in range(2, 5):
        bench.add_prb(random_prb(rng, number % 2, layers, random_mods(rng, layers), M_MAX, 80, 1, 0, 4,
                                 15.0, number))
    await bench.run()
    dut._log.info("late banks set by cycle %d, every later PRB matched", late.loaded_at)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_mid_prb(dut):
    """An abort with REs in the stages and banks loaded for a PRB without REs, then a clean job."""
    Clock(dut.clk, 2, unit="ns").start()
    rng = np.random.default_rng(31)
    bench = Bench(dut, 31, in_rate=1.0, out_rate=0.5)
    await bench.reset()
    layers = MAX_LAYERS
    dead = random_prb(rng, 0, layers, random_mods(rng, layers), M_MAX, 128, 1, 0, 12, 15.0, 5)
    preloaded = Prb(dead.job, st.random_state(rng, dead.job, 15.0)[0], 1)
    preloaded.number = 6
    bench.prbs = [dead, preloaded]
    cocotb.start_soon(bench.loader())
    words = [st.pack_token(token) for token in dead.tokens]
    sent_after = set()
    outputs = []
    aborted = False

    async def sink():
        while len(outputs) < len(words):
            dut.tok_o_ready.value = int(bench.rng.random() < 0.5)
            await ReadOnly()
            if int(dut.tok_o_valid.value) and int(dut.tok_o_ready.value):
                outputs.append(st.unpack_token(int(dut.tok_o_data.value)))
            await RisingEdge(dut.clk)

    collector = cocotb.start_soon(sink())
    for index, word in enumerate(words):
        if index == 8:
            # Abort once the other PRB's banks are loaded too, with REs spread over the stages
            while preloaded.loaded_at is None:
                await RisingEdge(dut.clk)
            dut.abort.value = 1
            dut.ended.value = 1 << dead.job.seq
            aborted = True
            await RisingEdge(dut.clk)
            dut.abort.value = 0
            dut._log.info("abort with %d REs sent and %d out", index, len(outputs))
        dut.tok_i_valid.value = 1
        dut.tok_i_data.value = word
        while True:
            await RisingEdge(dut.clk)
            if int(dut.tok_i_ready.value):
                break
        if aborted:
            sent_after.add(index)
        dut.tok_i_valid.value = 0
    await collector

    # Every RE of the ended job leaves in order; those sent after the abort pass untouched, erased
    for index, got in enumerate(outputs):
        token = dead.tokens[index]
        assert (got["prb"], got["re_idx"]) == (token["prb"], token["re_idx"]), f"RE {index} out of order"
        if index in sent_after:
            expected = dict(token, yred=[0] * st.NUM_LEVELS)
            expected["flags"] = dict(token["flags"], erased=1)
            for field in ("flags", "count", "metric", "sym", "yred"):
                assert got[field] == expected[field], f"RE {index} after the abort: {field} differs"
    dut._log.info("%d REs of the ended job left, %d of them sent after the abort", len(outputs), len(sent_after))
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert int(dut.bank_free.value) == (1 << (2 * LEVELS)) - 1, "banks not free after the abort"
    await RisingEdge(dut.clk)
    dut.ended.value = 0

    # The next job starts at bank 0 again and matches the model
    bench = Bench(dut, 32, in_rate=0.9, out_rate=0.9)
    bench.stage_times = [[] for _ in range(LEVELS)]
    for number in range(3):
        layers = int(rng.integers(1, MAX_LAYERS + 1))
        bench.add_prb(random_prb(rng, number % 2, layers, random_mods(rng, layers), M_MAX, 96, 1, 1, 5,
                                 18.0, 7 + number))
    await bench.run()
