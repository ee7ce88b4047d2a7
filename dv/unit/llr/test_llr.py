"""tdm_llr against the bit-true model's LLR function."""

import random
from dataclasses import replace

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tdm_model import Config, Job, bittrue as bt, stimulus
from tdm_model import constellation as con
import tdm_words as tw

CLOCK_NS = 2
SLOT_TIMEOUT = 200000


class Item:
    """One token with its y0 word and the output expected for it (None when dropped)."""

    def __init__(self, token, y0, expected):
        self.token = token
        self.y0 = y0
        self.expected = expected


class Prb:
    """One PRB: its bank words (None for a bank-less PRB) and its tokens."""

    def __init__(self, words=None, erase=False, tag=0, recomputed=False):
        self.words = words
        self.erase = erase
        self.recomputed = recomputed
        self.tag = tag
        self.items = []
        self.bank = 0
        self.loaded = False
        self.load_delay = 0


class Bench:
    def __init__(self, dut, seed, in_stall=0.3, out_stall=0.3, clip=127):
        self.dut = dut
        self.rng = random.Random(seed)
        self.in_stall = in_stall
        self.out_stall = out_stall
        self.clip = clip
        self.expected = []
        self.received = 0
        self.got = []

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await self.reset()

    async def reset(self):
        dut = self.dut
        for name in ("list_valid", "list_data", "y0_valid", "y0_data", "load_wr_valid",
                     "load_wr_bank", "load_wr_addr", "load_wr_data", "load_set_valid",
                     "load_set_erase", "load_set_recomputed", "load_set_tag", "llr_ready",
                     "abort", "ended"):
            getattr(dut, name).value = 0
        dut.llr_clip.value = self.clip
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def loader(self, prbs):
        dut = self.dut
        bank = 0
        for prb in prbs:
            if prb.words is None:
                continue
            prb.bank = bank
            for _ in range(prb.load_delay):
                await RisingEdge(dut.clk)
            while True:
                await ReadOnly()
                free = int(dut.load_bank_free.value)
                await RisingEdge(dut.clk)
                if (free >> bank) & 1:
                    break
            for addr, word in ([] if prb.erase else prb.words):
                dut.load_wr_valid.value = 1
                dut.load_wr_bank.value = bank
                dut.load_wr_addr.value = addr
                dut.load_wr_data.value = word
                await RisingEdge(dut.clk)
            dut.load_wr_valid.value = 0
            dut.load_wr_bank.value = bank
            dut.load_set_valid.value = 1
            dut.load_set_erase.value = int(prb.erase)
            dut.load_set_recomputed.value = int(prb.recomputed)
            dut.load_set_tag.value = prb.tag
            await RisingEdge(dut.clk)
            dut.load_set_valid.value = 0
            dut.load_set_erase.value = 0
            dut.load_set_recomputed.value = 0
            prb.loaded = True
            bank ^= 1

    async def drive(self, valid, ready, data, words):
        dut = self.dut
        for word in words:
            while self.rng.random() < self.in_stall:
                await RisingEdge(dut.clk)
            getattr(dut, valid).value = 1
            getattr(dut, data).value = word
            while True:
                await ReadOnly()
                taken = int(getattr(dut, ready).value)
                await RisingEdge(dut.clk)
                if taken:
                    break
            getattr(dut, valid).value = 0

    async def monitor(self, total):
        dut = self.dut
        idle = 0
        while self.received < total:
            dut.llr_ready.value = int(self.rng.random() >= self.out_stall)
            await ReadOnly()
            fire = int(dut.llr_valid.value) and int(dut.llr_ready.value)
            word = int(dut.llr_data.value) if fire else 0
            await RisingEdge(dut.clk)
            idle = 0 if fire else idle + 1
            assert idle < SLOT_TIMEOUT, f"no output for {SLOT_TIMEOUT} cycles after {self.received} REs"
            if fire:
                got = tw.llr_fields(word)
                self.got.append(got)
                self.check(got)
        dut.llr_ready.value = 0

    def check(self, got):
        expected = self.expected[self.received]
        index = self.received
        self.received += 1
        for name in ("prb", "re_idx", "clipped", "clip_count"):
            assert got[name] == expected[name], \
                f"RE {index}: {name} {got[name]} != {expected[name]}"
        for name, value in expected["flags"].items():
            assert got["flags"][name] == value, f"RE {index}: flag {name} {got['flags'][name]} != {value}"
        for name, value in expected["prb_flags"].items():
            assert got["prb_flags"][name] == value, \
                f"RE {index}: PRB flag {name} {got['prb_flags'][name]} != {value}"
        assert got["job"]["tag"] == expected["tag"], f"RE {index}: job tag"
        assert got["llr"] == expected["llr"], \
            f"RE {index}: LLR bytes\n got {got['llr']}\n exp {expected['llr']}"
        if index % 50 == 0:
            self.dut._log.info("RE %d matches the model", index)

    async def run(self, prbs, tokens_only_after=0):
        items = [item for prb in prbs for item in prb.items]
        self.expected = [item.expected for item in items if item.expected is not None]
        self.received = 0
        total = len(self.expected)
        self.dut._log.info("%d PRBs, %d tokens, %d outputs", len(prbs), len(items), total)
        cocotb.start_soon(self.loader(prbs))
        tokens = cocotb.start_soon(self.drive("list_valid", "list_ready", "list_data",
                                              [item.token for item in items]))
        sides = cocotb.start_soon(self.drive("y0_valid", "y0_ready", "y0_data",
                                             [item.y0 for item in items]))
        await self.monitor(total)
        await tokens
        await sides
        for _ in range(60):
            await RisingEdge(self.dut.clk)
        assert int(self.dut.llr_valid.value) == 0, "extra output"
        assert int(self.dut.busy.value) == 0, "unit still busy"
        assert int(self.dut.load_bank_free.value) == 3, "a bank was not released"


def flags(**values):
    base = {name: 0 for name, _ in tw.RE_FLAGS}
    base.update(values)
    return base


def expected_of(job, prb, re_idx, token_flags, prb_flags, llr=None, clip_count=0, marked=0):
    out_flags = dict(token_flags)
    erased = token_flags["erased"] or token_flags["marker"] or token_flags["no_state"] or marked
    out_flags["erased"] = int(bool(erased))
    out_prb = dict(prb_flags)
    if marked:
        out_prb["erased"] = 1
    return {
        "tag": job.tag, "prb": prb, "re_idx": re_idx, "flags": out_flags, "prb_flags": out_prb,
        "llr": [0] * 64 if erased or llr is None else list(llr),
        "clip_count": 0 if erased else clip_count, "clipped": int(bool(clip_count)) if not erased else 0,
    }


def random_job(rng, **overrides):
    layers = overrides.pop("layers", rng.randint(1, 8))
    mods = tuple(rng.randint(0, 3) for _ in range(layers))
    values = dict(layers=layers, mods=mods, m=rng.choice([1, 2, 4, 8, rng.randint(1, 8)]),
                  c=rng.randint(16, 120), adaptive_en=0, lll_en=rng.randint(0, 1),
                  llr_scale=rng.choice([16, 16, 8, 40, 255]), tag=rng.randint(0, 255),
                  seq=rng.randint(0, 15))
    values.update(overrides)
    return Job(**values)


def channel_state(rng, job, ebn0):
    generator = np.random.default_rng(rng.randint(0, 1 << 30))
    H = stimulus.rayleigh_channel(generator, job.layers)
    case = stimulus.transmit(generator, H, job, ebn0, 64)
    state = bt.prepare(case.H_q, case.nvar_q, job)
    return state, case.y_q, case.nvar_q


def perturb(rng, symbols, layers, spread):
    """A list with extra candidates near or far from the search result, ties included."""
    result = [list(sym) for sym in symbols]
    while len(result) < 8 and rng.random() < 0.7:
        source = list(rng.choice(result))
        for level in range(2 * layers):
            if rng.random() < 0.3:
                source[level] += rng.randint(-spread, spread)
        result.append(source)
    if rng.random() < 0.3 and len(result) < 8:
        result.append(list(result[rng.randrange(len(result))]))
    rng.shuffle(result[1:])
    return result[:8]


def build_prb(rng, job, prb_index, count, clip, ebn0=20.0, spread=0, header_flags=None,
              token_prb_flags=None, erased_res=()):
    state, y, nvar = channel_state(rng, job, ebn0)
    words = tw.state_words(state, job, prb=prb_index, flags=header_flags)
    prb = Prb(tw.llr_words(words), tag=(job.seq << 9) | prb_index)
    header = {"erased": int(state.erased), "rank_def": int(state.rank_def),
              "capped": int(state.prb_capped), "recomputed": 0}
    header.update(header_flags or {})
    token_prb = token_prb_flags or {}
    out_prb = {name: int(header.get(name, 0) or token_prb.get(name, 0)) for name, _ in tw.PRB_FLAGS}
    cfg = Config(llr_clip=clip)
    for re_idx in range(count):
        y0, y_red = bt.frontend(state, y[re_idx % len(y)])
        result = bt.search(state, y_red, job, job.c, cfg.watchdog_limit)
        symbols = result.symbols
        if spread:
            symbols = perturb(rng, symbols, job.layers, spread)
        last = int(re_idx == count - 1)
        token_flags = flags(first_of_prb=int(re_idx == 0), last_of_prb=last,
                            erased=int(re_idx in erased_res))
        out = bt.llr(state, y0, [(0, sym) for sym in symbols], job, clip)
        token = tw.token_word(job, prb_index, re_idx, token_flags, token_prb,
                              count=len(symbols), symbols=symbols)
        prb.items.append(Item(token, tw.y0_word(y0),
                              expected_of(job, prb_index, re_idx, token_flags, out_prb,
                                          out.llr, out.clip_count)))
    return prb


def set_bank_bits(prbs):
    """Give every token the bank of its PRB, the way the front end alternates them."""
    bank = 0
    for prb in prbs:
        if prb.words is None:
            continue
        for item in prb.items:
            fields = tw.unpack(tw.TOKEN, item.token)
            fields["flags"]["bank"] = bank
            item.token = tw.pack(tw.TOKEN, fields)
            if item.expected is not None:
                item.expected["flags"]["bank"] = bank
        bank ^= 1


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_model_lists(dut):
    """Search-result lists of random channels, every layer count, mixed modulations."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = random.Random(101)
    prbs = []
    for index in range(12):
        job = random_job(rng, layers=1 + index % 8)
        prbs.append(build_prb(rng, job, index, rng.randint(3, 8), 127))
        dut._log.info("PRB %d: %d layers, mods %s, M %d, LLL %d", index, job.layers,
                      job.mods[:job.layers], job.m, job.lll_en)
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_clipping_and_ties(dut):
    """Lists with far-off candidates (clipping), duplicates and equal metrics."""
    bench = Bench(dut, seed=12, in_stall=0.1, out_stall=0.1)
    await bench.start()
    rng = random.Random(202)
    prbs = []
    for index in range(10):
        job = random_job(rng, m=8)
        prbs.append(build_prb(rng, job, index, 8, 127, spread=rng.choice([1, 3, 12])))
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_clip_register_and_gain(dut):
    """A small LLR clip, a zero LLR scale and M = 1 (every counter-hypothesis missing)."""
    bench = Bench(dut, seed=13, clip=20)
    await bench.start()
    rng = random.Random(303)
    prbs = []
    for index, overrides in enumerate([dict(llr_scale=0), dict(m=1), dict(llr_scale=255, m=8),
                                       dict(llr_scale=1)]):
        job = random_job(rng, **overrides)
        prbs.append(build_prb(rng, job, index, 6, 20, spread=2))
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_erasures_and_markers(dut):
    """Erased REs, banks loaded as erased, markers and PRBs without state."""
    bench = Bench(dut, seed=14)
    await bench.start()
    rng = random.Random(404)
    prbs = []
    job = random_job(rng, layers=4)

    # Normal PRB with erased REs inside, first and last included
    prbs.append(build_prb(rng, job, 0, 6, 127, erased_res=(0, 3, 5)))

    # PRB whose bank was loaded as erased
    marked = build_prb(rng, job, 1, 5, 127)
    marked.erase = True
    for item in marked.items:
        fields = tw.unpack(tw.TOKEN, item.token)
        item.expected = expected_of(job, 1, fields["re_idx"], fields["flags"],
                                    {"erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0},
                                    marked=1)
    prbs.append(marked)

    # PRB without state: erased tokens that pass without a bank and release none
    bankless = Prb(None)
    for re_idx in range(4):
        token_flags = flags(first_of_prb=int(re_idx == 0), last_of_prb=int(re_idx == 3), erased=1,
                            no_state=1)
        bankless.items.append(Item(tw.token_word(job, 2, re_idx, token_flags), tw.y0_word(np.zeros((8, 2))),
                                   expected_of(job, 2, re_idx, token_flags, {})))
    prbs.append(bankless)

    # Job end marker
    end = Prb(None)
    end_flags = flags(marker=1, erased=1, no_state=1, last_of_job=1)
    end.items.append(Item(tw.token_word(job, 3, 0, end_flags), tw.y0_word(np.zeros((8, 2))),
                          expected_of(job, 3, 0, end_flags, {})))
    prbs.append(end)

    # Normal PRB afterwards reuses the banks
    prbs.append(build_prb(rng, random_job(rng), 4, 5, 127))
    prbs.append(build_prb(rng, random_job(rng), 5, 5, 127))
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_recomputed_banks(dut):
    """Banks loaded after a parity hit flag every RE of their PRB recomputed, erased or not."""
    bench = Bench(dut, seed=23)
    await bench.start()
    rng = random.Random(2323)
    prbs = []
    clear = {"erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0}

    # Mark the tokens sent after the hit recomputed, as the front end does
    def split_tokens(prb, job, hit_at, erased_bank):
        for item in prb.items:
            fields = tw.unpack(tw.TOKEN, item.token)
            late = fields["re_idx"] >= hit_at
            fields["prb_flags"]["recomputed"] = int(late)
            item.token = tw.pack(tw.TOKEN, fields)
            if erased_bank:
                item.expected = expected_of(job, fields["prb"], fields["re_idx"], fields["flags"],
                                            clear, marked=1)
            item.expected["prb_flags"]["recomputed"] = 1

    # Capped recompute: the bank is loaded as erased and the first 3 tokens predate the hit
    for index in range(2):
        job = random_job(rng, layers=8, mods=(2,) * 8)
        prb = build_prb(rng, job, index, 6, 127)
        prb.erase = True
        prb.recomputed = True
        split_tokens(prb, job, 3, erased_bank=True)
        prbs.append(prb)
        dut._log.info("PRB %d: erased bank after a recompute, REs 0 to 2 sent before the hit",
                      index)

    # Recompute that kept the result, loaded with a header whose flags are clear
    job = random_job(rng, layers=4)
    prb = build_prb(rng, job, 2, 5, 127, header_flags={"erased": 0, "rank_def": 0, "capped": 0})
    prb.recomputed = True
    split_tokens(prb, job, 2, erased_bank=False)
    prbs.append(prb)

    # Banks reused by PRBs without a hit keep the flag clear
    prbs.append(build_prb(rng, random_job(rng), 3, 4, 127))
    job = random_job(rng)
    erased = build_prb(rng, job, 4, 4, 127)
    erased.erase = True
    for item in erased.items:
        fields = tw.unpack(tw.TOKEN, item.token)
        item.expected = expected_of(job, 4, fields["re_idx"], fields["flags"], clear, marked=1)
    prbs.append(erased)
    prbs.append(build_prb(rng, random_job(rng), 5, 4, 127))
    set_bank_bits(prbs)
    await bench.run(prbs)
    dut._log.info("recomputed flag on every RE of the recomputed PRBs, clear on the others")


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_erased_before_bank(dut):
    """Erased REs of a PRB with state wait for its late bank, and the last one frees it."""
    bench = Bench(dut, seed=16, in_stall=0.1)
    await bench.start()
    rng = random.Random(606)
    prbs = [build_prb(rng, random_job(rng), 0, 4, 127)]
    job = random_job(rng)
    late = build_prb(rng, job, 1, 6, 127, erased_res=range(6))
    late.load_delay = 300
    prbs.append(late)
    for index in range(2, 5):
        prbs.append(build_prb(rng, random_job(rng), index, 4, 127))
    set_bank_bits(prbs)
    starts = {}

    async def watch():
        while True:
            await ReadOnly()
            if int(dut.list_valid.value) and int(dut.list_ready.value):
                fields = tw.unpack(tw.TOKEN, int(dut.list_data.value))
                starts.setdefault(fields["prb"], late.loaded)
            await RisingEdge(dut.clk)

    watcher = cocotb.start_soon(watch())
    await bench.run(prbs)
    watcher.cancel()
    assert starts[1], "an erased RE of the late PRB was taken before its bank was set"
    dut._log.info("late PRB held until its bank was set, later PRBs matched")


async def send_item(dut, item):
    """Offer one list token with its y0 word until the unit takes both."""
    dut.list_valid.value = 1
    dut.list_data.value = item.token
    dut.y0_valid.value = 1
    dut.y0_data.value = item.y0
    while True:
        await ReadOnly()
        taken = int(dut.list_ready.value)
        await RisingEdge(dut.clk)
        if taken:
            break
    dut.list_valid.value = 0
    dut.y0_valid.value = 0


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_abort(dut):
    """An abort with REs inside and a bank loaded for a PRB without REs, then a clean run."""
    bench = Bench(dut, seed=17, in_stall=0.0, out_stall=0.3)
    await bench.start()
    rng = random.Random(707)
    job = random_job(rng, layers=6, seq=9)
    dead = build_prb(rng, job, 0, 10, 127)
    preloaded = build_prb(rng, job, 1, 1, 127)
    preloaded.items = []
    cocotb.start_soon(bench.loader([dead, preloaded]))
    outputs = []
    taken_after = []
    state = {"aborted": False}

    async def collect():
        # The output is held until the abort, so that REs wait inside the unit
        while len(outputs) < len(dead.items):
            dut.llr_ready.value = int(state["aborted"] and bench.rng.random() >= bench.out_stall)
            await ReadOnly()
            if int(dut.llr_valid.value) and int(dut.llr_ready.value):
                outputs.append(tw.llr_fields(int(dut.llr_data.value)))
            await RisingEdge(dut.clk)

    collector = cocotb.start_soon(collect())
    aborted = False
    for index, item in enumerate(dead.items):
        if index == 5:
            while not preloaded.loaded:
                await RisingEdge(dut.clk)
            dut.abort.value = 1
            dut.ended.value = 1 << job.seq
            aborted = True
            state["aborted"] = True
            await RisingEdge(dut.clk)
            dut.abort.value = 0
            dut._log.info("abort after %d REs sent, %d out", index, len(outputs))
        await send_item(dut, item)
        taken_after.append(aborted)
    await collector

    # REs of the ended job leave in order, and those taken after the abort leave erased
    for index, got in enumerate(outputs):
        expected = dead.items[index].expected
        assert (got["prb"], got["re_idx"]) == (expected["prb"], expected["re_idx"]), f"RE {index} out of order"
        assert got["flags"]["last_of_prb"] == expected["flags"]["last_of_prb"], f"RE {index}: last_of_prb"
        if taken_after[index]:
            assert got["flags"]["erased"] and got["llr"] == [0] * 64 and got["clip_count"] == 0, \
                f"RE {index} taken after the abort is not erased"
    dut._log.info("%d REs of the ended job out, %d taken after the abort", len(outputs), sum(taken_after))
    await ClockCycles(dut.clk, 4)
    assert int(dut.load_bank_free.value) == 3, "banks not free after the abort"
    assert int(dut.busy.value) == 0, "unit busy after the ended REs left"
    dut.ended.value = 0

    # The next job loads bank 0 first and matches the model
    prbs = [build_prb(rng, random_job(rng, seq=10), index, 4, 127) for index in range(3)]
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_prb_flags(dut):
    """An abort inside a PRB whose bank alone carries its PRB flags. Every RE of that PRB must
    leave with the same tuser bits 5 to 8, and the next PRB of the ended job with its own."""
    bench = Bench(dut, seed=24, in_stall=0.2, out_stall=0.3)
    await bench.start()
    rng = random.Random(2424)
    clear = {"erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0}
    cases = [
        ("erased bank after a recompute", dict(erase=True, recomputed=True, header={}),
         dict(clear, erased=1, recomputed=1)),
        ("capped and rank-deficient header after a recompute",
         dict(erase=False, recomputed=True, header={"erased": 0, "rank_def": 1, "capped": 1}),
         dict(clear, rank_def=1, capped=1, recomputed=1)),
        ("capped header", dict(erase=False, recomputed=False,
                               header={"erased": 0, "rank_def": 0, "capped": 1}),
         dict(clear, capped=1)),
    ]

    for run, (name, bank, expected_flags) in enumerate(cases):
        job = random_job(rng, layers=4, seq=3 + run)
        prb = build_prb(rng, job, 2 * run, 10, 127, header_flags=bank["header"])
        prb.erase = bank["erase"]
        prb.recomputed = bank["recomputed"]
        abort_at = rng.randint(2, 6)

        # Next PRB of the same job, reaching the unit only after the abort
        next_flags = {"erased": 0, "rank_def": 1, "capped": 0, "recomputed": 0}
        later = []
        for re_idx in range(3):
            token_flags = flags(first_of_prb=int(re_idx == 0), last_of_prb=int(re_idx == 2))
            later.append(tw.token_word(job, 2 * run + 1, re_idx, token_flags, next_flags))
        total = len(prb.items) + len(later)
        outputs = []

        async def collect():
            while len(outputs) < total:
                dut.llr_ready.value = int(bench.rng.random() >= bench.out_stall)
                await ReadOnly()
                if int(dut.llr_valid.value) and int(dut.llr_ready.value):
                    outputs.append(tw.llr_fields(int(dut.llr_data.value)))
                await RisingEdge(dut.clk)
            dut.llr_ready.value = 0

        # Load the bank, then send REs up to the abort while the job is live
        dut._log.info("run %d: %s, abort after %d of %d REs", run, name, abort_at,
                      len(prb.items))
        await bench.loader([prb])
        collector = cocotb.start_soon(collect())
        for item in prb.items[:abort_at]:
            await send_item(dut, item)

        # Abort, then send the rest of the PRB and the next PRB as an ended job
        dut.abort.value = 1
        dut.ended.value = 1 << job.seq
        await RisingEdge(dut.clk)
        dut.abort.value = 0
        for item in prb.items[abort_at:]:
            await send_item(dut, item)
        for token in later:
            await send_item(dut, Item(token, tw.y0_word(np.zeros((8, 2))), None))
        await collector

        # Check order, the erased bit and the PRB flags of every RE
        for index, got in enumerate(outputs):
            in_prb = index < len(prb.items)
            prb_index = 2 * run if in_prb else 2 * run + 1
            re_idx = index if in_prb else index - len(prb.items)
            assert (got["prb"], got["re_idx"]) == (prb_index, re_idx), f"RE {index} out of order"
            if not in_prb or index >= abort_at:
                assert got["flags"]["erased"], f"RE {index} taken after the abort is not erased"
            want = expected_flags if in_prb else next_flags
            assert got["prb_flags"] == want, \
                f"run {run}: PRB {prb_index} RE {re_idx} has PRB flags {got['prb_flags']}, expected {want}"
        dut._log.info("run %d: %d REs of PRB %d and %d of PRB %d carry their PRB flags", run,
                      len(prb.items), 2 * run, len(later), 2 * run + 1)

        await ClockCycles(dut.clk, 4)
        assert int(dut.busy.value) == 0, "unit busy after the ended REs left"
        assert int(dut.load_bank_free.value) == 3, "banks not free after the abort"
        dut.ended.value = 0
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_py3gpp_mapping(dut):
    """Noise-free identity channel: LLR signs give back the bits mapped by py3gpp."""
    from py3gpp import nrSymbolModulate

    bench = Bench(dut, seed=15, in_stall=0.0, out_stall=0.0)
    await bench.start()
    rng = random.Random(505)
    names = {0: "QPSK", 1: "16QAM", 2: "64QAM", 3: "256QAM"}
    prbs = []
    sent_bits = []
    for index, mod in enumerate([0, 1, 2, 3, 3, 2]):
        layers = 1 if index < 4 else 2
        job = Job(layers=layers, mods=(mod,) * layers, m=4, c=64, lll_en=0, llr_scale=16,
                  tag=index, seq=index)
        H = np.zeros((8, layers), dtype=complex)
        for layer in range(layers):
            H[layer, layer] = 1.0
        nvar = 1e-3
        state = bt.prepare(stimulus.channel_words(H), stimulus.quantize_nvar(nvar), job)
        prb = Prb(tw.llr_words(tw.state_words(state, job, prb=index)), tag=(job.seq << 9) | index)
        for re_idx in range(4):
            bits = [rng.randint(0, 1) for _ in range(con.BITS[mod] * layers)]
            symbols = np.asarray(nrSymbolModulate(np.array(bits, dtype=np.int8), names[mod]))
            y = np.zeros(8, dtype=complex)
            y[:layers] = symbols
            y0, y_red = bt.frontend(state, stimulus.quantize(y))
            result = bt.search(state, y_red, job, job.c, 8)
            out = bt.llr(state, y0, result, job, 127)
            token_flags = flags(first_of_prb=int(re_idx == 0), last_of_prb=int(re_idx == 3))
            token = tw.token_word(job, index, re_idx, token_flags, count=result.count,
                                  symbols=result.symbols)
            prb.items.append(Item(token, tw.y0_word(y0),
                                  expected_of(job, index, re_idx, token_flags,
                                              {"erased": 0, "rank_def": 0, "capped": 0,
                                               "recomputed": 0}, out.llr, out.clip_count)))
            sent_bits.append(bits)
        prbs.append(prb)
    set_bank_bits(prbs)
    await bench.run(prbs)

    # Independent check of the signs against the transmitted bits
    assert len(bench.got) == len(sent_bits)
    for index, got in enumerate(bench.got):
        bits = sent_bits[index]
        signs = [int(value < 0) for value in got["llr"][:len(bits)]]
        assert signs == bits, f"RE {index}: LLR signs {signs} do not give the bits {bits}"
        assert all(value != 0 for value in got["llr"][:len(bits)])
    dut._log.info("py3gpp bits recovered from %d REs", len(sent_bits))


def synthetic_prb(job, prb_index, state, res, clip):
    """A PRB whose bank holds the given state, with one token per (y0, list) pair."""
    words = tw.state_words(state, job, prb=prb_index)
    prb = Prb(tw.llr_words(words), tag=(job.seq << 9) | prb_index)
    prb_flags = {"erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0}
    for re_idx, (y0, symbols) in enumerate(res):
        token_flags = flags(first_of_prb=int(re_idx == 0), last_of_prb=int(re_idx == len(res) - 1))
        out = bt.llr(state, y0, [(0, sym) for sym in symbols], job, clip)
        token = tw.token_word(job, prb_index, re_idx, token_flags, count=len(symbols),
                              symbols=symbols)
        prb.items.append(Item(token, tw.y0_word(y0),
                              expected_of(job, prb_index, re_idx, token_flags, prb_flags,
                                          out.llr, out.clip_count)))
    return prb


def base_state(rng, job):
    state, _, _ = channel_state(rng, job, 20.0)
    return replace(state, perm=list(range(8)), rank_def=0, capped=0, overflow=0, recomputed=0)


def identity_t():
    T = np.zeros((8, 8, 2), dtype=np.int64)
    for j in range(8):
        T[j, j, 0] = 1
    return T


def random_list(rng, count, choices):
    """A list of candidates, each part of each layer drawn from choices."""
    return [[rng.choice(choices) for _ in range(NUM_LEVELS_TB)] for _ in range(count)]


NUM_LEVELS_TB = 16
E_MAX = (1 << 19) - 1
E_MIN = -(1 << 19)


def error_parts(state, y0, symbols, layers):
    """Exact error parts y0 - R T v before the 20-bit saturation, for the stimulus log."""
    R = state.R[:layers, :layers, 0] + 1j * state.R[:layers, :layers, 1]
    T = state.T[:layers, :layers, 0] + 1j * state.T[:layers, :layers, 1]
    parts = []
    for sym in symbols:
        v = np.array([sym[2 * k] + 1j * sym[2 * k + 1] for k in range(layers)])
        e = (y0[:layers, 0] + 1j * y0[:layers, 1]) - np.triu(R) @ (T @ v)
        parts += list(e.real.astype(np.int64)) + list(e.imag.astype(np.int64))
    return parts


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_full_scale_metrics(dut):
    """Full-scale R, y0 and symbols drive the error past 20 bits both ways and d to its top."""
    bench = Bench(dut, seed=18, in_stall=0.1, out_stall=0.2)
    await bench.start()
    rng = random.Random(808)
    prbs = []
    high = low = 0
    for index, gain in enumerate([((1 << 23) - 1, 19), ((1 << 23) - 1, 33), (1, 19)]):
        job = random_job(rng, layers=8, mods=(3,) * 8, m=8)
        state = base_state(rng, job)
        R = np.zeros((8, 8, 2), dtype=np.int64)
        for j in range(8):
            for k in range(j, 8):
                full = [(1 << 17) - 1, -(1 << 17), rng.randint(-(1 << 17), (1 << 17) - 1)]
                R[j, k] = [rng.choice(full) for _ in range(2)]
        state = replace(state, R=R, T=identity_t(), reg=[0xFFFF] * 8, gain=gain)
        res = []
        for _ in range(6):
            y0 = np.array([[rng.choice([(1 << 17) - 1, -(1 << 17), 0]) for _ in range(2)]
                           for _ in range(8)], dtype=np.int64)
            symbols = random_list(rng, 6, [-8, 7]) + random_list(rng, 2, [-1, 0])
            parts = error_parts(state, y0, symbols, 8)
            high += sum(part > E_MAX for part in parts)
            low += sum(part < E_MIN for part in parts)
            res.append((y0, symbols))
        prbs.append(synthetic_prb(job, index, state, res, 127))
        dut._log.info("PRB %d: full-scale R and y0, gain mant %d shift %d", index, *gain)
    dut._log.info("error parts past 20 bits: %d high, %d low", high, low)
    assert high and low, "the stimulus does not saturate the error both ways"
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_gain_extremes(dut):
    """The largest mantissa at the smallest and largest shift of tdm_qr, and a shift of 0."""
    bench = Bench(dut, seed=19, in_stall=0.1, out_stall=0.1)
    await bench.start()
    rng = random.Random(909)
    prbs = []
    gains = [((1 << 23) - 1, 19), ((1 << 23) - 1, 33), (1 << 13, 33), (3, 0), (1000, 0), (0, 0)]
    for index, gain in enumerate(gains):
        layers = rng.randint(2, 8)
        job = random_job(rng, layers=layers, m=8)
        state = base_state(rng, job)
        if gain[1] == 0:
            # Tiny metrics, so that the distances stay near the rounding and saturation points
            R = np.zeros((8, 8, 2), dtype=np.int64)
            for j in range(8):
                R[j, j, 0] = 1
            state = replace(state, R=R, T=identity_t(), reg=[0] * 8)
        state = replace(state, gain=gain)
        res = []
        for _ in range(5):
            half = [job.pam(layer) // 2 for layer in range(layers)]
            symbols = []
            for _ in range(rng.randint(2, 8)):
                sym = [0] * 16
                for j in range(layers):
                    sym[2 * j] = rng.randint(-half[j], half[j] - 1)
                    sym[2 * j + 1] = rng.randint(-half[j], half[j] - 1)
                symbols.append(sym)
            y0 = np.zeros((8, 2), dtype=np.int64)
            if gain[1] != 0:
                y0[:layers] = [[rng.randint(-4000, 4000) for _ in range(2)] for _ in range(layers)]
            res.append((y0, symbols))
        prbs.append(synthetic_prb(job, index, state, res, 127))
        dut._log.info("PRB %d: %d layers, gain mant %d shift %d", index, layers, *gain)
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_clipped_components(dut):
    """Full-scale T and symbols clip every part of u on both sides, for every modulation."""
    bench = Bench(dut, seed=20, in_stall=0.2, out_stall=0.1)
    await bench.start()
    rng = random.Random(1010)
    prbs = []
    largest = 0
    for index, mod in enumerate([0, 1, 2, 3, 3]):
        job = random_job(rng, layers=8, mods=(mod,) * 8, m=8)
        state = base_state(rng, job)
        T = np.array([[[rng.choice([127, -128, 1, 0]) for _ in range(2)] for _ in range(8)]
                      for _ in range(8)], dtype=np.int64)
        state = replace(state, T=T)
        res = []
        for _ in range(4):
            y0 = np.array([[rng.randint(-2000, 2000) for _ in range(2)] for _ in range(8)],
                          dtype=np.int64)
            res.append((y0, random_list(rng, 8, [511, -512, 0, 1, -1])))
        prb = synthetic_prb(job, index, state, res, 127)
        largest = max([largest] + [item.expected["clip_count"] for item in prb.items])
        prbs.append(prb)
    dut._log.info("largest clip count of one RE: %d", largest)
    assert largest == 128, "no RE clips every part of every candidate"
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_missing_counter_hypothesis(dut):
    """Lists of duplicates, of one candidate, and of candidates apart in one bit only."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = random.Random(1111)
    prbs = []
    for index in range(3):
        job = random_job(rng, layers=1 + 3 * index, m=8)
        state = replace(base_state(rng, job), T=identity_t())
        res = []
        for count in (1, 2, 8):
            y0 = np.array([[rng.randint(-3000, 3000) for _ in range(2)] for _ in range(8)],
                          dtype=np.int64)
            first = [rng.randint(-1, 0) if level < 2 * job.layers else 0 for level in range(16)]
            res.append((y0, [list(first) for _ in range(count)]))
            other = list(first)
            other[0] = -1 - other[0]
            res.append((y0, [list(first)] + [list(other)] * (count - 1)))
        prbs.append(synthetic_prb(job, index, state, res, 127))
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_zero_clip(dut):
    """An LLR clip of zero gives zero bytes, missing counter-hypotheses included."""
    bench = Bench(dut, seed=22, clip=0)
    await bench.start()
    rng = random.Random(1212)
    prbs = []
    for index, overrides in enumerate([dict(m=1), dict(m=8), dict(llr_scale=0)]):
        job = random_job(rng, **overrides)
        prbs.append(build_prb(rng, job, index, 4, 0, spread=2))
    set_bank_bits(prbs)
    await bench.run(prbs)


@cocotb.test(timeout_time=50, timeout_unit="us")
async def test_distance_saturation(dut):
    """Distances on both sides of the 27-bit saturation, at gains where it lowers the LLR."""
    bench = Bench(dut, seed=23, in_stall=0.1, out_stall=0.1)
    await bench.start()
    rng = random.Random(1313)
    limit = (1 << 27) - 1
    corners = [[-1, -1], [-1, 0], [0, -1], [0, 0]]
    prbs = []
    above = below = 0
    for index, gain in enumerate([(1, 21), (3, 23), (7, 24)]):
        job = random_job(rng, layers=1, mods=(0,), m=4)
        r = rng.randint(1 << 14, (1 << 17) - 1)
        R = np.zeros((8, 8, 2), dtype=np.int64)
        R[0, 0, 0] = r
        state = replace(base_state(rng, job), R=R, T=identity_t(), reg=[0] * 8, gain=gain)
        res = []
        for _ in range(6):
            y0 = np.zeros((8, 2), dtype=np.int64)
            y0[0] = [rng.randint(-(1 << 17), (1 << 17) - 1) for _ in range(2)]
            for part in range(2):
                # Count the distance of each part between its two values of u
                near, far = sorted(((int(y0[0, part]) + r * u) ** 2) >> 4 for u in (0, 1))
                above += far - near > limit
                below += far - near <= limit
            symbols = [corner + [0] * (NUM_LEVELS_TB - 2) for corner in corners]
            res.append((y0, symbols))
        prbs.append(synthetic_prb(job, index, state, res, 127))
        dut._log.info("PRB %d: diagonal %d, gain mant %d shift %d", index, r, *gain)
    dut._log.info("part distances above the limit: %d, at or below it: %d", above, below)
    assert above and below, "the stimulus does not straddle the saturation of the distance"
    set_bank_bits(prbs)
    await bench.run(prbs)


class ClipWriteBench(Bench):
    """Writes a new LLR clip once a given number of REs have left. Every byte must then equal the
    model's byte under the old clip or under the new one."""

    def __init__(self, dut, seed, clip, new_clip, write_after):
        super().__init__(dut, seed, in_stall=0.1, out_stall=0.2, clip=clip)
        self.new_clip = new_clip
        self.write_after = write_after
        self.alternative = []
        self.old_after_write = 0

    def check(self, got):
        index = self.received
        expected = self.expected[index]
        other = self.alternative[index]
        self.received += 1
        for name in ("prb", "re_idx", "clipped", "clip_count"):
            assert got[name] == expected[name], f"RE {index}: {name} {got[name]} != {expected[name]}"
        assert got["job"]["tag"] == expected["tag"], f"RE {index}: job tag"
        for byte, (value, old, new) in enumerate(zip(got["llr"], expected["llr"], other)):
            assert value in (old, new), \
                f"RE {index} byte {byte}: {value}, model {old} with clip {self.clip}, {new} with {self.new_clip}"
        if index > self.write_after and any(abs(value) > self.new_clip for value in got["llr"]):
            self.old_after_write += 1
        if index == self.write_after:
            self.dut.llr_clip.value = self.new_clip
            self.dut._log.info("LLR_CLIP %d written after RE %d", self.new_clip, index)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_clip_write_during_job(dut):
    """LLR_CLIP lowered to c/2 + 1 while REs are inside, for two clips and write points. Each
    byte is checked against the clip with which it was formed, so the sign checker must hold."""
    rng = random.Random(2323)
    for run, (clip, write_after) in enumerate([(127, 20), (90, 61)]):
        new_clip = clip // 2 + 1
        bench = ClipWriteBench(dut, seed=23 + run, clip=clip, new_clip=new_clip,
                               write_after=write_after)
        if run == 0:
            await bench.start()
        else:
            await bench.reset()
        prbs = []
        for index in range(2):
            job = random_job(rng, layers=8, m=8, llr_scale=rng.randint(64, 255), seq=index)
            state, y, _ = channel_state(rng, job, 14.0)
            words = tw.state_words(state, job, prb=index)
            prb = Prb(tw.llr_words(words), tag=(job.seq << 9) | index)
            header = {"erased": int(state.erased), "rank_def": int(state.rank_def),
                      "capped": int(state.prb_capped), "recomputed": 0}
            for re_idx in range(48):
                y0, y_red = bt.frontend(state, y[re_idx])
                symbols = bt.search(state, y_red, job, job.c, 8).symbols
                symbols = perturb(rng, symbols, job.layers, 3)
                token_flags = flags(first_of_prb=int(re_idx == 0), last_of_prb=int(re_idx == 47))
                old = bt.llr(state, y0, [(0, sym) for sym in symbols], job, clip)
                new = bt.llr(state, y0, [(0, sym) for sym in symbols], job, new_clip)
                token = tw.token_word(job, index, re_idx, token_flags, {}, count=len(symbols),
                                      symbols=symbols)
                prb.items.append(Item(token, tw.y0_word(y0),
                                      expected_of(job, index, re_idx, token_flags, header, old.llr,
                                                  old.clip_count)))
                bench.alternative.append(list(new.llr))
            prbs.append(prb)
            dut._log.info("PRB %d: llr_scale %d, clip %d then %d", index, job.llr_scale, clip, new_clip)
        set_bank_bits(prbs)
        await bench.run(prbs)
        dut._log.info("%d REs after the write carry bytes above the new clip", bench.old_after_write)
        assert bench.old_after_write, "no RE formed under the old clip left after the write"
