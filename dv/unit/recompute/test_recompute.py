"""tdm_qr, tdm_lll and tdm_state_buf on the recompute path against the bit-true model."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
for folder in (ROOT / "dv" / "model", ROOT / "dv" / "unit" / "lll"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

from tdm_model import bittrue  # noqa: E402
from tdm_model import stimulus  # noqa: E402
from tdm_model.job import Job  # noqa: E402

import lll_entry  # noqa: E402

CH_ENTRIES = 8
CH_BEATS = 33
READ_LATENCY = 2
STATE_WORDS = lll_entry.STATE_WORDS
HDR_WORDS = lll_entry.HDR_WORDS
SWORD_W = lll_entry.SWORD_W
HDR_TAIL_BITS = 24 + 29
INFO_BITS = 106
RECOMPUTE_BIT = 4
RECOMPUTED_BIT = 0
MOD_64QAM = 2


def decode_info(info):
    """Job sequence number, PRB number and recompute bit of a packed tdm_prb_info_t."""
    return info >> (INFO_BITS - 4), (info >> 10) & 0x1FF, (info >> RECOMPUTE_BIT) & 1


def header_info(words):
    header = 0
    for index in range(HDR_WORDS):
        header |= words[lll_entry.SA_HDR + index] << (SWORD_W * index)
    return (header >> HDR_TAIL_BITS) & ((1 << INFO_BITS) - 1)


class Prb:
    """One PRB with its channel words and the model's state entries."""

    def __init__(self, job, prb, entry, H, nvar):
        self.job = job
        self.prb = prb
        self.entry = entry
        self.H = H
        self.nvar = nvar
        self.qr_state = bittrue.qr(H, nvar, job)
        self.reduced = bittrue.lll(self.qr_state, job)

    @property
    def key(self):
        return (self.job.seq, self.prb)

    def channel_words(self):
        words = []
        for beat in range(CH_BEATS - 1):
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
        packer = lll_entry.Packer()
        lll_entry.pack_info(packer, self.job, self.prb, chan_entry=self.entry)
        return packer.value

    def entry_words(self, recompute, replayed=False):
        """The 384 words of the state entry, with the header as tdm_lll writes it. A recompute
        and a PRB replayed behind one are both reduced with the recompute cap."""
        recomputed = int(bool(recompute) or replayed)
        reduced = bittrue.lll(self.qr_state, self.job, recomputed=True) if recomputed else self.reduced
        words = lll_entry.expected_words(self.job, self.prb, self.qr_state, reduced, recompute,
                                         recomputed)
        capped = int(reduced.capped or reduced.overflow)
        header = lll_entry.Packer()
        lll_entry.pack_info(header, self.job, self.prb, erased=self.qr_state.erased,
                            rank_def=self.qr_state.rank_def, capped=capped, recompute=recompute,
                            recomputed=recomputed, chan_entry=self.entry)
        for k in range(lll_entry.MAX_LAYERS - 1, -1, -1):
            header.put(self.qr_state.perm[k], 3)
        header.put(self.qr_state.gain[1], 6)
        header.put(self.qr_state.gain[0], 23)
        header.value |= lll_entry.recompute_capped(self.job, reduced, recomputed) << lll_entry.HDR_BITS
        for index in range(HDR_WORDS):
            words[lll_entry.SA_HDR + index] = (header.value >> (SWORD_W * index)) & ((1 << SWORD_W) - 1)
        return words


def make_job(seq, tag, layers=8, delta=99):
    return Job(layers=layers, mods=(MOD_64QAM,) * 8, lll_en=1, delta=delta, swap_cap=255,
               seq=seq, tag=tag, prb_count=273)


class Bench:
    """Feeds PRBs, models the channel buffer and the front end, and watches every link."""

    def __init__(self, dut, seed, gnt_rate=0.8):
        self.dut = dut
        self.rng = random.Random(seed)
        self.nprng = np.random.default_rng(seed)
        self.gnt_rate = gnt_rate
        self.cycle = 0
        self.ended = 0
        self.ended_applied = 0
        self.next_entry = 0

        # Channel buffer
        self.channel = {}
        self.entry_busy = [False] * CH_ENTRIES
        self.returns = deque([None] * READ_LATENCY)

        # PRB stream
        self.queue = deque()
        self.offered = None
        self.sent = []

        # Front end
        self.reading = True
        self.hits = {}
        self.hit_done = set()
        self.fe_state = "idle"
        self.fe_addr = 0
        self.fe_pending = deque()
        self.fe_words = [0] * STATE_WORDS
        self.fe_received = 0
        self.fe_perr = False
        self.fe_key = None
        self.fe_info = 0
        self.fe_condition = None
        self.loaded = []
        self.dead_popped = []
        self.requests = []

        # Links
        self.qr_sent = []
        self.flushes = []
        self.replayed = set()
        self.replay_starts = {}
        self.lll_starts = {}
        self.commit_cycles = {}
        self.reducing_last = 0
        self.expect_recompute = None
        self.writing = {}
        self.writing_redo = False
        self.commits = []
        self.drops = 0

        # Next cycle's drive
        self.drive = {}

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        for name in ("prb_valid", "prb_data", "recompute_valid", "recompute_data", "chan_gnt",
                     "chan_rvalid", "chan_rdata", "chan_perr", "rd_en", "rd_addr", "rd_pop",
                     "rd_invalidate", "ended", "inject"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def new_prbs(self, job, count, first=0):
        prbs = []
        for number in range(first, first + count):
            H = stimulus.channel_words(stimulus.rayleigh_channel(self.nprng, job.layers))
            nvar = stimulus.quantize_nvar(stimulus.noise_variance(job, 23.0))
            prbs.append(Prb(job, number, self.next_entry, H, nvar))
            self.next_entry = (self.next_entry + 1) % CH_ENTRIES
        return prbs

    def send(self, prbs):
        self.queue.extend(prbs)

    def end_job(self, seq):
        """End a job as tdm_ctl would, and free its channel entries as tdm_ingest would."""
        self.ended |= 1 << seq
        self.queue = deque(item for item in self.queue if item.job.seq != seq)
        for item in self.sent:
            if item.job.seq == seq:
                self.entry_busy[item.entry] = False

    def is_ended(self, seq):
        return bool(self.ended_applied >> seq & 1)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.apply_drive()
            await ReadOnly()
            self.sample_channel()
            self.sample_stream()
            self.watch_links()
            self.front_end()

    def apply_drive(self):
        dut = self.dut

        # Channel returns and a random grant
        word = self.returns.popleft()
        dut.chan_rvalid.value = int(word is not None)
        dut.chan_rdata.value = word if word is not None else 0
        dut.chan_perr.value = 0
        dut.chan_gnt.value = int(self.rng.random() < self.gnt_rate)

        # PRB stream, each PRB waits for its channel entry
        if self.offered is None and self.queue and not self.entry_busy[self.queue[0].entry]:
            self.offered = self.queue.popleft()
            self.channel[self.offered.entry] = self.offered.channel_words()
            self.entry_busy[self.offered.entry] = True
        dut.prb_valid.value = int(self.offered is not None)
        dut.prb_data.value = self.offered.info_word() if self.offered is not None else 0
        dut.ended.value = self.ended
        self.ended_applied = self.ended

        # Front end
        dut.rd_en.value = self.drive.get("rd_en", 0)
        dut.rd_addr.value = self.drive.get("rd_addr", 0)
        dut.rd_pop.value = self.drive.get("pop", 0)
        dut.rd_invalidate.value = self.drive.get("invalidate", 0)
        dut.recompute_valid.value = self.drive.get("recompute_valid", 0)
        dut.recompute_data.value = self.drive.get("recompute_data", 0)
        dut.inject.value = self.drive.get("inject", 0)
        self.drive = {key: value for key, value in self.drive.items()
                      if key in ("recompute_valid", "recompute_data")}

    def sample_channel(self):
        dut = self.dut
        granted = None
        if int(dut.chan_req.value) and int(dut.chan_gnt.value):
            granted = self.channel[int(dut.chan_entry.value)][int(dut.chan_addr.value)]
        self.returns.append(granted)

    def sample_stream(self):
        if self.offered is not None and int(self.dut.prb_ready.value):
            self.sent.append(self.offered)
            if self.is_ended(self.offered.job.seq):
                self.entry_busy[self.offered.entry] = False
            self.offered = None

    def watch_links(self):
        dut = self.dut

        # Flushes, with what each one found
        flushed = int(dut.flush.value)
        if flushed:
            self.flushes.append({
                "cycle": self.cycle,
                "waiting": int(dut.qr_valid.value) and not int(dut.qr_ready.value),
                "reducing": int(dut.lll_reducing.value),
                "count": int(dut.state_count.value),
                "stalled": int(dut.wr_valid.value) and not int(dut.wr_ready.value),
                "replaying": int(dut.qr_replaying.value),
                "uncommitted": self.uncommitted(),
            })
            self.expect_recompute = self.requests[-1][0][0]

        # The first result after a flush is the recompute
        if int(dut.qr_valid.value) and int(dut.qr_ready.value):
            seq, prb, recompute = decode_info(int(dut.qr_info.value))
            expected = self.expect_recompute
            if expected is not None and not self.is_ended(expected):
                assert recompute, f"PRB {prb} of job {seq} left tdm_qr ahead of the recompute"
            self.expect_recompute = None
            if int(dut.qr_info.value) >> RECOMPUTED_BIT & 1 and not recompute:
                self.replayed.add((seq, prb))
                self.replay_starts.setdefault((seq, prb), []).append(self.cycle)
            self.qr_sent.append((seq, prb, recompute))
            self.lll_starts.setdefault((seq, prb), []).append(self.cycle)

        if int(dut.lll_reducing.value):
            self.reducing_last = self.cycle

        # Entry writes, commits and drops
        if int(dut.wr_drop.value):
            self.drops += 1
            self.writing = {}
        elif int(dut.wr_valid.value) and int(dut.wr_ready.value):
            address = int(dut.wr_addr.value)
            assert address not in self.writing, f"entry word {address} written twice"
            self.writing[address] = int(dut.wr_data.value)
            self.writing_redo = bool(int(dut.wr_redo.value))
            if int(dut.wr_commit.value):
                words = [self.writing.get(index, 0) for index in range(STATE_WORDS)]
                assert len(self.writing) == STATE_WORDS, f"commit after {len(self.writing)} words"
                seq, prb, recompute = decode_info(header_info(words))
                self.commits.append((seq, prb, int(dut.wr_redo.value), words))
                self.commit_cycles[(seq, prb, int(dut.wr_redo.value))] = self.cycle
                self.writing = {}

        # PRBs still without a committed entry after the flush cycle, and the one that is kept
        # because the buffer has taken a word of its entry
        if flushed:
            waiting = self.uncommitted()
            self.flushes[-1]["candidates"] = waiting
            self.flushes[-1]["kept"] = (waiting[0] if waiting and self.writing and not self.writing_redo
                                        else None)

    def taken_after(self, key, cycle):
        """Whether tdm_lll took the PRB from tdm_qr as a replay after the cycle."""
        return any(start > cycle for start in self.replay_starts.get(key, []))

    def uncommitted(self):
        committed = {(seq, prb) for seq, prb, redo, _ in self.commits if not redo}
        return [item.key for item in self.sent
                if item.key not in committed and not self.is_ended(item.job.seq)]

    def front_end(self):
        """Loads the head entry, or finds a parity hit and asks for a recompute."""
        dut = self.dut
        if int(dut.rd_rvalid.value):
            address = self.fe_pending.popleft()
            self.fe_words[address] = int(dut.rd_rdata.value)
            self.fe_perr = self.fe_perr or bool(int(dut.rd_perr.value))
            self.fe_received += 1

        state = self.fe_state
        if state == "idle":
            if self.reading and int(dut.rd_avail.value):
                self.start_read()
        elif state == "read":
            self.drive["rd_en"] = 1
            self.drive["rd_addr"] = self.fe_addr
            self.fe_pending.append(self.fe_addr)
            self.fe_addr += 1
            if self.fe_addr == STATE_WORDS:
                self.fe_state = "wait"
        elif state == "wait":
            if self.fe_received == STATE_WORDS:
                self.decide()
        elif state == "hold":
            if self.fe_condition is None or self.fe_condition(self):
                self.drive["invalidate"] = 1
                self.drive["recompute_valid"] = 1
                self.drive["recompute_data"] = self.fe_info | (1 << RECOMPUTE_BIT)
                self.requests.append((self.fe_key, self.cycle))
                self.fe_state = "request"
        elif state == "request":
            if int(dut.recompute_valid.value) and int(dut.recompute_ready.value):
                self.drive.pop("recompute_valid")
                self.drive.pop("recompute_data")
                self.fe_state = "redo_wait"
        elif state == "redo_wait":
            if self.is_ended(self.fe_key[0]):
                self.drive["pop"] = 1
                self.dead_popped.append(self.fe_key)
                self.fe_state = "settle"
            elif int(dut.rd_avail.value):
                self.start_read()
        elif state == "settle":
            self.fe_state = "idle"

    def start_read(self):
        self.fe_state = "read"
        self.fe_addr = 0
        self.fe_received = 0
        self.fe_perr = False
        self.drive["rd_en"] = 1
        self.drive["rd_addr"] = 0
        self.fe_pending.append(0)
        self.fe_addr = 1

    def decide(self):
        words = list(self.fe_words)
        self.fe_info = header_info(words)
        seq, prb, _ = decode_info(self.fe_info)
        key = (seq, prb)
        self.fe_key = key
        item = next((item for item in self.sent if item.key == key), None)
        assert item is not None, f"entry of PRB {prb} of job {seq} that was never sent"

        # Entries of ended jobs leave without a load
        if self.is_ended(seq):
            self.drive["pop"] = 1
            self.dead_popped.append(key)
            self.fe_state = "settle"
            return

        # A parity hit, real or planned, asks for a recompute once
        planned = key in self.hits and key not in self.hit_done
        if self.fe_perr or planned:
            assert key not in self.hit_done, f"second parity hit on PRB {prb} of job {seq}"
            self.hit_done.add(key)
            self.fe_condition = self.hits.get(key)
            self.fe_state = "hold"
            self.dut._log.info("cycle %d: parity hit on PRB %d of job %d%s", self.cycle, prb, seq,
                               " (injected)" if self.fe_perr else "")
            return

        # Check every word against the model
        recompute = int(key in self.hit_done)
        want = item.entry_words(recompute, key in self.replayed)
        for address in range(STATE_WORDS):
            assert words[address] == want[address], (
                f"PRB {prb} of job {seq}: {lll_entry.describe_word(address)} is "
                f"{words[address]:#011x}, model {want[address]:#011x}")
        self.loaded.append((key, recompute))
        self.entry_busy[item.entry] = False
        self.drive["pop"] = 1
        self.fe_state = "settle"

    async def wait_loaded(self, keys, limit):
        """Watchdog: every live PRB must load within the limit."""
        waited = 0
        while len(self.loaded) < len(keys):
            await RisingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, (f"deadlock: {len(self.loaded)} of {len(keys)} entries loaded after "
                                    f"{limit} cycles, {len(self.flushes)} flushes, {self.snapshot()}")
        await ClockCycles(self.dut.clk, 20)

    def snapshot(self):
        dut = self.dut
        names = ("prb_valid", "prb_ready", "recompute_valid", "recompute_ready", "qr_valid", "qr_ready",
                 "wr_valid", "wr_ready", "rd_avail", "state_count", "qr_busy", "lll_busy")
        values = {name: int(getattr(dut, name).value) for name in names}
        values["front end"] = self.fe_state
        values["offered"] = self.offered.key if self.offered is not None else None
        values["queue"] = [item.key for item in self.queue]
        return values

    async def wait_cycles_until(self, condition, limit, what):
        waited = 0
        while not condition():
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            waited += 1
            assert waited < limit, f"{what} not reached within {limit} cycles"

    def check(self, live, recomputed):
        """Order of loads and commits, and no work left behind."""
        log = self.dut._log
        keys = [item.key for item in live]
        loaded_keys = [key for key, _ in self.loaded]
        assert loaded_keys == keys, f"load order {loaded_keys}, expected {keys}"
        for key, recompute in self.loaded:
            assert recompute == int(key in recomputed), f"PRB {key}: recomputed {recompute}"
        log.info("%d entries loaded in order and equal to the model, %d of them recomputed",
                 len(keys), len(recomputed))

        # A flush replays every PRB without a committed entry, apart from the one being written and
        # the one after it, which tdm_lll may keep reducing
        engine_kept = []
        for record in self.flushes:
            kept = record["kept"]
            rest = [key for key in record["candidates"] if key != kept]
            if kept is not None:
                assert not self.taken_after(kept, record["cycle"]), f"PRB {kept} replayed while kept"
            if rest and not self.is_ended(rest[0][0]) and not self.taken_after(rest[0], record["cycle"]):
                engine_kept.append(rest[0])
            for key in rest[1:]:
                assert self.is_ended(key[0]) or self.taken_after(key, record["cycle"]), \
                    f"PRB {key} not replayed after the flush in cycle {record['cycle']}"
        log.info("entries kept by the writer %s, PRBs kept in the engine %s",
                 [record["kept"] for record in self.flushes if record["kept"]], engine_kept)

        # New entries commit once each, in order, and redo entries only for recomputes
        order = {item.key: index for index, item in enumerate(self.sent)}
        new = [(seq, prb) for seq, prb, redo, _ in self.commits if not redo]
        redo = [(seq, prb) for seq, prb, redo, _ in self.commits if redo]
        assert len(set(new)) == len(new), f"an entry committed twice: {new}"
        positions = [order[key] for key in new]
        assert positions == sorted(positions), f"commit order {new}"
        for item in live:
            assert item.key in new, f"PRB {item.key} never committed"
        assert sorted(redo) == sorted(key for key in recomputed if not self.is_ended(key[0])), \
            f"redo commits {redo}, recomputes {sorted(recomputed)}"

        # Every committed entry is the model's, live or not
        by_key = {item.key: item for item in self.sent}
        for seq, prb, flag, words in self.commits:
            want = by_key[(seq, prb)].entry_words(flag, (seq, prb) in self.replayed)
            assert words == want, f"committed entry of PRB {prb} of job {seq} differs from the model"
        log.info("%d new and %d redo commits in order, %d drops, %d flushes", len(new), len(redo),
                 self.drops, len(self.flushes))

    async def check_idle(self):
        await ClockCycles(self.dut.clk, 50)
        await ReadOnly()
        for name in ("qr_busy", "lll_busy", "state_busy"):
            assert not int(getattr(self.dut, name).value), f"{name} stays high with no work"
        assert self.fe_state == "idle", f"front end left in {self.fe_state}"


def pipe_full(bench):
    dut = bench.dut
    return (int(dut.state_count.value) == 4 and int(dut.wr_valid.value) and not int(dut.wr_ready.value)
            and int(dut.qr_valid.value) and not int(dut.qr_ready.value))


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_full_buffer(dut):
    """A recompute while the buffer is full and tdm_lll holds two PRBs with no slot."""
    bench = Bench(dut, seed=701)
    await bench.start()
    job = make_job(seq=1, tag=0x11)
    prbs = bench.new_prbs(job, 10)
    bench.reading = False
    bench.hits[prbs[0].key] = None
    bench.send(prbs)

    await bench.wait_cycles_until(lambda: pipe_full(bench), 40000, "a full buffer")
    dut._log.info("cycle %d: buffer full, tdm_lll writer stalled, a result waits in tdm_qr",
                  bench.cycle)
    await ClockCycles(dut.clk, 200)
    bench.reading = True
    await bench.wait_loaded(prbs, 60000)

    assert len(bench.flushes) == 1, f"{len(bench.flushes)} flushes"
    found = bench.flushes[0]
    assert found["count"] == 4 and found["stalled"] and found["waiting"], f"flush found {found}"
    bench.check(prbs, {prbs[0].key})
    await bench.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_waiting_result(dut):
    """A recompute while a finished result waits in tdm_qr's output register."""
    bench = Bench(dut, seed=702)
    await bench.start()
    job = make_job(seq=2, tag=0x22)
    prbs = bench.new_prbs(job, 8)
    target = prbs[1]
    bench.hits[target.key] = lambda bench: (int(bench.dut.qr_valid.value)
                                            and not int(bench.dut.qr_ready.value)
                                            and int(bench.dut.state_count.value) < 4)
    bench.send(prbs)
    await bench.wait_loaded(prbs, 60000)

    assert len(bench.flushes) == 1, f"{len(bench.flushes)} flushes"
    assert bench.flushes[0]["waiting"], f"no result was waiting: {bench.flushes[0]}"
    after = [entry for entry in bench.qr_sent if entry[2]]
    assert after == [(job.seq, target.prb, 1)], f"recompute results {after}"
    bench.check(prbs, {target.key})
    await bench.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_mid_reduction(dut):
    """A recompute while tdm_lll is in the middle of a reduction."""
    bench = Bench(dut, seed=703)
    await bench.start()
    job = make_job(seq=3, tag=0x33)
    prbs = bench.new_prbs(job, 8)
    target = prbs[2]
    bench.hits[target.key] = lambda bench: (int(bench.dut.lll_reducing.value)
                                            and int(bench.dut.state_count.value) < 4)
    bench.send(prbs)
    await bench.wait_loaded(prbs, 60000)

    assert len(bench.flushes) == 1, f"{len(bench.flushes)} flushes"
    assert bench.flushes[0]["reducing"], f"no reduction was running: {bench.flushes[0]}"
    bench.check(prbs, {target.key})
    await bench.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_two_recomputes(dut):
    """Recomputes of two PRBs in a row, the second while PRBs of the first wait to be redone."""
    bench = Bench(dut, seed=704)
    await bench.start()
    first_job = make_job(seq=4, tag=0x44, layers=6)
    second_job = make_job(seq=5, tag=0x55, layers=8, delta=50)
    prbs = bench.new_prbs(first_job, 5) + bench.new_prbs(second_job, 6)
    for item in (prbs[3], prbs[4], prbs[8]):
        bench.hits[item.key] = None
    bench.send(prbs)
    await bench.wait_loaded(prbs, 80000)

    assert len(bench.flushes) == 3, f"{len(bench.flushes)} flushes"
    twice = set(bench.flushes[0]["uncommitted"]) & set(bench.flushes[1]["uncommitted"])
    assert twice, f"no PRB of the first flush was still uncommitted at the second: {bench.flushes[:2]}"
    dut._log.info("PRBs %s were dropped by both flushes", sorted(twice))
    bench.check(prbs, {prbs[3].key, prbs[4].key, prbs[8].key})
    await bench.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_ended_job(dut):
    """The job of a recomputed PRB ends while it is redone, the next job is intact."""
    bench = Bench(dut, seed=705)
    await bench.start()
    dead_job = make_job(seq=6, tag=0x66)
    live_job = make_job(seq=7, tag=0x77)
    dead = bench.new_prbs(dead_job, 6)
    live = bench.new_prbs(live_job, 5)
    bench.hits[dead[1].key] = None
    bench.send(dead + live)

    await bench.wait_cycles_until(lambda: bench.requests and int(bench.dut.qr_busy.value), 60000,
                                  "the recompute request")
    await ClockCycles(dut.clk, 40)
    bench.end_job(dead_job.seq)
    dut._log.info("cycle %d: job %d ended while its PRB %d is redone", bench.cycle, dead_job.seq,
                  dead[1].prb)
    await bench.wait_loaded(dead[:1] + live, 80000)

    assert dead[1].key in bench.dead_popped, "the invalidated entry was not popped"
    assert not [entry for entry in bench.qr_sent if entry[2] and entry[0] == dead_job.seq], \
        "tdm_qr sent the recompute of an ended job"
    bench.check(dead[:1] + live, {dead[1].key})
    await bench.check_idle()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_injected_parity(dut):
    """A real parity flip in the buffer leads to a recompute of that PRB."""
    bench = Bench(dut, seed=706)
    await bench.start()
    job = make_job(seq=8, tag=0x88, layers=4)
    prbs = bench.new_prbs(job, 6)
    bench.send(prbs)

    # Flip the parity of a word of the third entry
    await bench.wait_cycles_until(lambda: len(bench.commits) == 2 and len(bench.writing) > 100, 60000,
                                  "the third entry")
    bench.drive["inject"] = 1
    await bench.wait_loaded(prbs, 60000)

    assert len(bench.requests) == 1, f"{len(bench.requests)} recompute requests"
    assert bench.requests[0][0] == prbs[2].key, f"recompute of {bench.requests[0][0]}"
    bench.check(prbs, {prbs[2].key})
    await bench.check_idle()



def draw_channels(bench, job, draws):
    """Channels at 23 dB with the swaps that tdm_lll needs for each, heaviest first."""
    found = []
    for _ in range(draws):
        H = stimulus.channel_words(stimulus.rayleigh_channel(bench.nprng, job.layers))
        nvar = stimulus.quantize_nvar(stimulus.noise_variance(job, 23.0))
        swaps = bittrue.lll(bittrue.qr(H, nvar, job), job).swaps
        found.append((swaps, H, nvar))
    found.sort(key=lambda item: -item[0])
    return found


async def heavy_replay(dut, seed, points):
    """Runs a job whose last PRB is heavy once clean, then once per point with a hit on the
    second-last PRB. A point is a function of the last PRB's clean engine and commit times
    that gives the cycle, counted from when tdm_lll took that PRB, at which the hit is
    requested. Returns the requested offset, the delay added to the last PRB and whether the
    flush replayed the last PRB or kept its entry, for every point."""
    bench = Bench(dut, seed=seed)
    await bench.start()
    model_job = make_job(seq=0, tag=0)
    found = draw_channels(bench, model_job, 60)
    heavy = found[0]
    channels = found[len(found) // 2:len(found) // 2 + 2] + [found[len(found) // 4], heavy]
    dut._log.info("swaps of the job's PRBs at swap_cap 255: %s", [item[0] for item in channels])
    assert heavy[0] > 16, f"heaviest channel needs only {heavy[0]} swaps"

    def send_job(seq):
        job = make_job(seq=seq, tag=0x90 + seq)
        prbs = []
        for number, (_, H, nvar) in enumerate(channels):
            prbs.append(Prb(job, number, bench.next_entry, H, nvar))
            bench.next_entry = (bench.next_entry + 1) % CH_ENTRIES
        bench.send(prbs)
        return prbs

    # Run the job clean
    everything = send_job(1)
    await bench.wait_loaded(everything, 80000)
    last = everything[-1]
    start = bench.lll_starts[last.key][0]
    clean = bench.commit_cycles[(last.job.seq, last.prb, 0)] - start
    engine = bench.reducing_last - start
    dut._log.info("clean run: last PRB leaves the engine after %d cycles and commits after %d",
                  engine, clean)

    # Hit the second-last PRB once per point
    hit_keys = set()
    results = []
    for seq, point in enumerate(points, start=2):
        prbs = send_job(seq)
        target, last = prbs[-2], prbs[-1]
        offset = point(engine, clean)

        def late_enough(bench, key=last.key, offset=offset):
            starts = bench.lll_starts.get(key)
            return bool(starts) and bench.cycle - starts[0] >= offset

        bench.hits[target.key] = late_enough
        hit_keys.add(target.key)
        everything += prbs
        await bench.wait_loaded(everything, 80000)
        first = bench.lll_starts[last.key][0]
        requested = bench.requests[-1][1] - first
        flushed = bench.flushes[-1]
        assert last.key in flushed["candidates"], f"a hit {requested} cycles in came after the last PRB committed"
        fate = "replayed" if bench.taken_after(last.key, flushed["cycle"]) else "kept"
        added = bench.commit_cycles[(seq, last.prb, 0)] - first - clean
        results.append((requested, added, fate))
        dut._log.info("hit %d cycles after the last PRB was taken, last PRB %s: %d cycles added",
                      requested, fate, added)

    bench.check(everything, hit_keys)
    await bench.check_idle()
    return results


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_heavy_replay(dut):
    """A hit on the second-last PRB while the heavy last PRB is in the engine. The last PRB is
    replayed with the recompute cap unless it finishes before the recompute result, and the delay
    that the hit adds to it is measured."""
    points = [lambda engine, clean, share=share: int(share * engine) for share in (0.5, 0.75, 0.9)]
    points += [lambda engine, clean: engine - 380, lambda engine, clean: engine - 4]
    results = await heavy_replay(dut, 707, points)
    worst = max(added for _, added, _ in results)
    dut._log.info("worst delay added by a hit while the last PRB is in the engine: %d cycles",
                  worst)
    assert worst <= 2000, f"a parity hit added {worst} cycles"
