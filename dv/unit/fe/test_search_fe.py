"""Search front end against the bit-true model's front end and the backlog rule."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tdm_model import Job, bittrue as bt, stimulus
import tdm_words as tw
from chan_order import ChannelOrder

LEVELS = 16
RE_PER_PRB = 144
CFG = [("watchdog_limit", 4), ("re_interval", 16), ("watermark", 16), ("tight_shift", 3),
       ("llr_clip", 7)]
EV_PARITY_STATE = 4
EV_TIGHTENED = 9
TIMEOUT = 20000

# Header bit above tdm_state_hdr_t that tdm_lll sets when the recompute cap ended the loop
RECOMPUTE_CAPPED_BIT = 159


class Entry:
    """One state entry with the parity hits to inject, one set of word offsets per load."""

    def __init__(self, words, hits=(), seq=0, hold=0, first_re=0, tag=0, prb=0, chan_entry=0,
                 job=None, erased=False):
        self.words = words
        self.hits = [set(hit) for hit in hits]
        self.attempt = 0
        self.complete = True
        self.seq = seq
        self.tag = tag
        self.prb = prb
        self.chan_entry = chan_entry
        self.job = job
        self.erased = erased
        self.shown = None
        self.reported = None
        self.hold = hold
        self.first_re = first_re
        self.release_at = None
        self.available_at = None


class Bench:
    def __init__(self, dut, seed, re_stall=0.2, tok_stall=0.2, y0_stall=0.2, interval=1953,
                 watermark=192, shift=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.re_stall = re_stall
        self.tok_stall = tok_stall
        self.y0_stall = y0_stall
        self.cfg = {"watchdog_limit": 8, "re_interval": interval, "watermark": watermark,
                    "tight_shift": shift, "llr_clip": 127}
        self.entries = []
        self.res = []
        self.expected_tokens = []
        self.expected_y0 = []
        self.expected_loads = {}
        self.expected_free = []
        self.ended = 0
        self.starts = []
        self.y0_cycles = []
        self.events = []
        self.expected_parity = []
        self.recomputes = []
        self.lenient = set()
        self.passed_flags = {}
        self.no_state_tokens = set()
        self.abort_when = None
        self.abort_mask = 0
        self.aborted_at = None
        self.after_abort = []
        self.hold_res_from = None
        self.end_ended_after = None
        self.busy_cycles = 0
        self.order = ChannelOrder()

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        for name in ("re_valid", "re_data", "state_avail", "state_rvalid", "state_rdata",
                     "state_perr", "state_repaired",
                     "chan_free_ready", "chan_oldest", "recompute_ready",
                     "llr_bank_free", "stage_free", "tok_ready", "y0_ready", "ended", "abort"):
            getattr(dut, name).value = 0
        dut.cfg.value = tw.pack(CFG, self.cfg)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1

    async def run(self, limit=TIMEOUT):
        dut = self.dut
        self.reads = [None, None]
        self.read_word = None
        stage_valid = [[0, 0] for _ in range(LEVELS)]
        llr_valid = [0, 0]
        stage_words = [[{}, {}] for _ in range(LEVELS)]
        llr_words = [{}, {}]
        releases = [[[0, 0] for _ in range(LEVELS)], [0, 0]]
        pipe = []
        re_index = 0
        re_valid = 0
        tok_index = 0
        y0_index = 0
        free_index = 0
        cycle = 0
        idle = 0
        while (tok_index < len(self.expected_tokens) or y0_index < len(self.expected_y0)
               or free_index < len(self.expected_free) or self.entries):
            await ReadOnly()
            cycle += 1
            idle += 1
            assert idle < limit, f"stuck at token {tok_index}, y0 {y0_index}, RE {re_index}"

            # Busy while a taken RE has not left as a token and a y0 word
            if re_index > tok_index or tok_index > y0_index:
                assert int(dut.busy.value), (f"busy low in cycle {cycle} with {re_index - tok_index} "
                                             f"tokens and {tok_index - y0_index} y0 words inside")
                self.busy_cycles += 1

            # RE source
            if re_valid and int(dut.re_ready.value):
                self.starts.append(cycle)
                re_index += 1
                re_valid = 0
                idle = 0

            # State buffer: reads, pops, invalidation and recompute requests
            self.sample_state(cycle)

            # Channel entries freed
            if int(dut.chan_free_valid.value) and int(dut.chan_free_ready.value):
                assert free_index < len(self.expected_free), "extra channel entry freed"
                assert int(dut.chan_free_data.value) == self.expected_free[free_index][0], \
                    f"freed channel entry {int(dut.chan_free_data.value)}"
                free_index += 1
                self.release_channel(int(dut.chan_free_data.value))

            # Stage and LLR banks
            if int(dut.load_valid.value):
                level = int(dut.load_level.value)
                bank = int(dut.load_bank.value)
                assert not stage_valid[level][bank], f"write into valid bank {bank} of level {level}"
                stage_words[level][bank][int(dut.load_addr.value)] = int(dut.load_data.value)
            if int(dut.load_set_valid.value):
                level = int(dut.load_level.value)
                bank = int(dut.load_bank.value)
                assert not stage_valid[level][bank]
                stage_valid[level][bank] = 1
                self.check_load(("stage", level), stage_words[level][bank],
                                int(dut.load_set_erase.value), bank, int(dut.load_tag.value))
                stage_words[level][bank] = {}
            if int(dut.llr_wr_valid.value):
                bank = int(dut.llr_wr_bank.value)
                assert not llr_valid[bank]
                llr_words[bank][int(dut.llr_wr_addr.value)] = int(dut.llr_wr_data.value)
            if int(dut.llr_set_valid.value):
                bank = int(dut.llr_wr_bank.value)
                assert not llr_valid[bank]
                llr_valid[bank] = 1
                self.check_load(("llr",), llr_words[bank], int(dut.llr_set_erase.value), bank,
                                int(dut.llr_set_tag.value), int(dut.llr_set_recomputed.value))
                llr_words[bank] = {}

            # Tokens into a model of the stages, which releases the banks in order
            if int(dut.tok_valid.value) and int(dut.tok_ready.value):
                word = int(dut.tok_data.value)
                got = tw.unpack(tw.TOKEN, word, signed_fields=("yred",))
                self.check_token(tok_index, got)
                flags = got["flags"]
                pipe.append((cycle + self.rng.randint(3, 30), flags, got["job"]["seq"]))
                tok_index += 1
                idle = 0
            if int(dut.y0_valid.value) and int(dut.y0_ready.value):
                got = tw.unpack(tw.Y0, int(dut.y0_data.value), signed_fields=("y0",))
                expected = self.expected_y0[y0_index]
                if y0_index in self.no_state_tokens:
                    expected = {"y0": [0] * 16}
                assert got == expected, f"y0 word {y0_index}: {got} != {expected}"
                y0_index += 1
                self.y0_cycles.append(cycle)
                idle = 0
            # A closing token with state releases its bank at each consumer once that one holds it
            while pipe and pipe[0][0] <= cycle:
                _, flags, seq = pipe.pop(0)
                if flags["last_of_prb"] and not flags["no_state"] and not (self.ended >> seq) & 1:
                    for level in range(LEVELS):
                        releases[0][level][flags["bank"]] += 1
                    releases[1][flags["bank"]] += 1
            for bank in range(2):
                for level in range(LEVELS):
                    if releases[0][level][bank] and stage_valid[level][bank]:
                        releases[0][level][bank] -= 1
                        stage_valid[level][bank] = 0
                if releases[1][bank] and llr_valid[bank]:
                    releases[1][bank] -= 1
                    llr_valid[bank] = 0

            hits = int(dut.event_hit.value)
            if hits:
                self.events.append((cycle, hits, int(dut.event_info.value)))

            await RisingEdge(dut.clk)

            # Abort: the state buffer and every bank are flushed in the same cycle
            abort = 0
            if self.abort_when is not None and self.aborted_at is None \
                    and self.abort_when(cycle, tok_index, stage_valid, llr_valid):
                abort = 1
                self.aborted_at = cycle
                self.ended |= self.abort_mask
                self.entries = list(self.after_abort)
                self.order.restart(self.after_abort)
                stage_valid = [[0, 0] for _ in range(LEVELS)]
                llr_valid = [0, 0]
                releases = [[[0, 0] for _ in range(LEVELS)], [0, 0]]
                stage_words = [[{}, {}] for _ in range(LEVELS)]
                llr_words = [{}, {}]
                for consumer, queue in self.expected_loads.items():
                    queue[:] = [load for load in queue if not (self.abort_mask >> (load[3] >> 9)) & 1]
                self.expected_free = self.expected_free[:free_index] + [
                    item for item in self.expected_free[free_index:]
                    if not (self.abort_mask >> item[1]) & 1]
                self.dut._log.info("abort at cycle %d after %d tokens", cycle, tok_index)
                idle = 0
            dut.abort.value = abort

            # The job record is written once its last token has left
            if self.end_ended_after is not None and tok_index >= self.end_ended_after \
                    and self.aborted_at is not None:
                self.ended &= ~self.abort_mask
                self.end_ended_after = None

            # Next inputs
            held = self.hold_res_from is not None and re_index >= self.hold_res_from \
                and self.aborted_at is None
            if not re_valid and not held and re_index < len(self.res) \
                    and self.rng.random() >= self.re_stall:
                re_valid = 1
                dut.re_data.value = self.res[re_index]
                for entry in self.entries:
                    if entry.hold and entry.first_re == re_index and entry.release_at is None:
                        entry.release_at = cycle + entry.hold
            dut.re_valid.value = re_valid
            self.drive_state(cycle)
            dut.chan_free_ready.value = int(self.rng.random() < 0.7)
            dut.recompute_ready.value = int(self.rng.random() < 0.5)
            dut.tok_ready.value = int(self.rng.random() >= self.tok_stall)
            dut.y0_ready.value = int(self.rng.random() >= self.y0_stall)
            free = 0
            for level in range(LEVELS):
                for bank in range(2):
                    if not stage_valid[level][bank]:
                        free |= 1 << (2 * level + bank)
            dut.stage_free.value = free
            dut.llr_bank_free.value = (0 if llr_valid[0] else 1) | (0 if llr_valid[1] else 2)
            dut.ended.value = self.ended
            self.order.drive(dut)
        assert free_index == len(self.expected_free), f"{free_index} channel entries freed"
        for _ in range(40):
            await RisingEdge(dut.clk)
        assert int(dut.busy.value) == 0, "front end still busy"
        self.dut._log.info("%d tokens and y0 words match", tok_index)
        self.check_parity_events()

    def check_parity_events(self):
        """Each parity event names the job tag and PRB of the entry whose word the bench hit."""
        if self.expected_parity is None:
            return
        seen = [(info >> 9, info & 0x1FF) for _, hits, info in self.events
                if hits >> EV_PARITY_STATE & 1]
        assert seen == self.expected_parity, \
            f"parity events name (tag, PRB) {seen}, expected {self.expected_parity}"
        if seen:
            self.dut._log.info("%d parity events name the PRB hit: %s", len(seen), seen)

    def release_channel(self, word):
        """Free the channel entry that a release names, as the channel buffer does."""
        if word >> 16 & 1:
            found = self.order.release(word >> 12 & 0xF, word >> 3 & 0x1FF)
        else:
            found = self.order.release_entry(word & 0x7)
        if not found:
            self.dut._log.info("release %#x matches no live channel entry", word)

    def sample_state(self, cycle):
        """Model of the state buffer: the read port, pops, invalidation and recompute requests."""
        dut = self.dut
        head = self.entries[0] if self.entries else None
        returned = self.reads.pop(0)
        rd_en = int(dut.state_rd_en.value)
        self.reads.append(int(dut.state_rd_addr.value) if rd_en else None)
        if rd_en:
            assert head is not None and head.complete, "read without an available entry"
        pop = int(dut.state_pop.value)
        invalidate = int(dut.state_invalidate.value)
        self.read_word = None
        if returned is not None and head is None:
            self.read_word = (0, 0, 0)
        elif returned is not None:
            hit = head.attempt < len(head.hits) and returned in head.hits[head.attempt]
            # One event per load attempt, for its first word read with an error
            if hit and head.reported != head.attempt:
                head.reported = head.attempt
                self.expected_parity.append((head.tag, head.prb))
            word = head.words.get(returned, 0)
            # A header word read with an error comes back from the buffer's intact copy
            repaired = int(hit and returned < tw.SA_HDR + tw.HDR_WORDS_USED)
            self.read_word = (word, int(hit), repaired)
        if invalidate:
            head.complete = False
        if pop:
            self.order.popped(head, self.ended)
            self.entries.pop(0)
        if int(dut.recompute_valid.value) and int(dut.recompute_ready.value):
            request = tw.unpack(tw.PRB_INFO, int(dut.recompute_data.value))
            self.recomputes.append(request)
            check_request(request, head, request_flags(head, head.attempt))
            head.attempt += 1
            head.redo_at = cycle + 20
            if getattr(head, "redo_words", None) is not None:
                head.words = head.redo_words

    def drive_state(self, cycle):
        dut = self.dut
        for entry in self.entries[:1]:
            if not entry.complete and getattr(entry, "redo_at", None) and cycle >= entry.redo_at:
                entry.complete = True
                entry.redo_at = None
        available = bool(self.entries) and self.entries[0].complete
        if available and self.entries[0].hold:
            entry = self.entries[0]
            available = entry.release_at is not None and cycle >= entry.release_at
            if available and entry.available_at is None:
                entry.available_at = cycle
        dut.state_avail.value = int(available)
        dut.state_rvalid.value = int(self.read_word is not None)
        dut.state_rdata.value = self.read_word[0] if self.read_word else 0
        dut.state_perr.value = self.read_word[1] if self.read_word else 0
        dut.state_repaired.value = self.read_word[2] if self.read_word else 0

    def check_load(self, consumer, words, erase, bank, tag, recomputed=None):
        queue = self.expected_loads.setdefault(consumer, [])
        assert queue, f"unexpected load of {consumer}"
        load = queue.pop(0)
        expected, expected_erase, expected_bank, expected_tag = load[:4]
        assert tag == expected_tag, f"{consumer}: tag {tag:#x} != {expected_tag:#x}"
        assert erase == expected_erase, f"{consumer}: erase mark {erase}"
        if recomputed is not None:
            assert recomputed == load[4], f"{consumer}: recompute mark {recomputed} for tag {tag:#x}"
        assert bank == expected_bank, f"{consumer}: bank {bank} != {expected_bank}"
        if not erase:
            assert words == expected, f"{consumer}: words differ"

    def check_token(self, index, got):
        expected = self.expected_tokens[index]
        prb_name = (expected["tag"], expected["prb"])
        if expected["tag"] in self.lenient and got["flags"]["no_state"]:
            # Taken after the abort: passes as a token without state, with the PRB flags of the
            # PRB's tokens that passed before it
            self.no_state_tokens.add(index)
            flags = self.passed_flags.get(prb_name, zero_prb_flags())
            for name in ("prb", "re_idx"):
                assert got[name] == expected[name], f"token {index}: {name} {got[name]} != {expected[name]}"
            for name in ("first_of_prb", "last_of_prb", "first_of_job", "last_of_job", "marker"):
                assert got["flags"][name] == expected["flags"][name], f"token {index}: flag {name}"
            assert got["flags"]["erased"] and not got["flags"]["bank"] and not got["flags"]["tightened"], \
                f"token {index} without state: {got['flags']}"
            assert got["yred"] == [0] * 16, f"token {index}: data"
            assert got["prb_flags"] == flags, \
                f"token {index} without state: PRB flags {got['prb_flags']}, earlier tokens {flags}"
            return
        for name in ("prb", "re_idx", "count", "c_eff", "metric", "sym"):
            assert got[name] == expected[name], f"token {index}: {name} {got[name]} != {expected[name]}"
        for name, value in expected["flags"].items():
            assert got["flags"][name] == value, \
                f"token {index}: flag {name} {got['flags'][name]} != {value}"
        for name, value in expected["prb_flags"].items():
            assert got["prb_flags"][name] == value, f"token {index}: PRB flag {name}"
        assert got["yred"] == expected["yred"], f"token {index}: yred {got['yred']} != {expected['yred']}"
        assert got["job"]["tag"] == expected["tag"]
        self.passed_flags[prb_name] = got["prb_flags"]
        if index % 40 == 0:
            self.dut._log.info("token %d matches the model", index)


def check_request(request, entry, flags):
    """A recompute request names the PRB and job of its REs and the PRB's own channel entry,
    which is the oldest live one when the request is made."""
    got = (request["job"], request["prb"], request["chan_entry"], request["recompute"],
           request["flags"])
    expected = (entry.job, entry.prb, entry.chan_entry, 1, flags)
    assert got == expected, f"recompute request {got} != {expected}"


def header_flags(words):
    header = 0
    for index in range(tw.HDR_WORDS_USED):
        header |= words[tw.SA_HDR + index] << (tw.SWORD_W * index)
    return tw.unpack(tw.STATE_HDR, header)["info"]["flags"]


def request_flags(entry, attempt):
    """Flags of the recompute request for one load attempt. A header repaired from its copy
    gives erased from the channel side and no other flag, and any other hit gives the flags of
    the stored header."""
    hits = entry.hits[attempt] if attempt < len(entry.hits) else set()
    if any(word < tw.SA_HDR + tw.HDR_WORDS_USED for word in hits):
        return {**zero_prb_flags(), "erased": int(entry.erased)}
    return header_flags(entry.words)


def zero_prb_flags():
    return {"erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0}


def name_free(seq, prb):
    """Channel entry release by the PRB's name, as tdm_chan_free_t packs it."""
    return (1 << 16) | (seq << 12) | (prb << 3)


def add_prb(bench, rng, job, prb, count, bank, chan_entry, first_prb=False, last_prb=False,
            header_erased=False, erased_res=(), hits=(), second_hit=False, erase_from=None,
            hold=0, after_abort=False, with_res=True, adjust=None, ys=None, heavy=None):
    """Queue one PRB: its state entry, REs and every expected output. adjust may change the
    state before it is stored, and ys replaces the received vectors. heavy draws a channel
    whose reduction the recompute cap ends, and a recompute then rewrites the entry with the
    capped result. With heavy set to "redo" every output comes from that result."""
    generator = np.random.default_rng(rng.randint(0, 1 << 30))
    H = stimulus.rayleigh_channel(generator, job.layers)
    case = stimulus.transmit(generator, H, job, 20.0, count)
    state = bt.prepare(case.H_q, case.nvar_q, job, erased=header_erased)
    if adjust is not None:
        adjust(state)
    flags = {"erased": int(header_erased), "rank_def": int(state.rank_def),
             "capped": int(state.prb_capped), "recomputed": 0}
    words = tw.state_words(state, job, prb=prb, chan_entry=chan_entry, flags=flags)
    entries = bench.after_abort if after_abort else bench.entries
    entries.append(Entry(words, hits, seq=job.seq, hold=hold, first_re=len(bench.res),
                         tag=job.tag, prb=prb, chan_entry=chan_entry, job=tw.job_fields(job),
                         erased=header_erased))
    if not after_abort:
        bench.order.add(entries[-1])

    # Draw again until the recompute cap changes the reduction
    if heavy is not None:
        redo = bt.prepare(case.H_q, case.nvar_q, job, recomputed=True)
        while not redo.capped:
            generator = np.random.default_rng(rng.randint(0, 1 << 30))
            H = stimulus.rayleigh_channel(generator, job.layers)
            case = stimulus.transmit(generator, H, job, 20.0, count)
            redo = bt.prepare(case.H_q, case.nvar_q, job, recomputed=True)
        state = bt.prepare(case.H_q, case.nvar_q, job)
        flags = {"erased": 0, "rank_def": int(state.rank_def), "capped": int(state.prb_capped),
                 "recomputed": 0}
        words = tw.state_words(state, job, prb=prb, chan_entry=chan_entry, flags=flags)
        redo_flags = {"erased": 0, "rank_def": int(redo.rank_def), "capped": int(redo.prb_capped),
                      "recomputed": 1}
        redo_words = tw.state_words(redo, job, prb=prb, chan_entry=chan_entry, recompute=1,
                                    flags=redo_flags)
        bit = RECOMPUTE_CAPPED_BIT - tw.SA_HDR
        redo_words[tw.SA_HDR + bit // tw.SWORD_W] |= 1 << (bit % tw.SWORD_W)
        entries[-1].words = words
        entries[-1].redo_words = redo_words
        bench.dut._log.info("PRB %d: %d swaps in the first reduction, capped at 16 when recomputed",
                            prb, state.swaps)
        if heavy == "redo":
            state, flags, words = redo, redo_flags, redo_words
    bench.expected_free.append((name_free(job.seq, prb), job.seq))
    tag = (job.seq << 9) | prb
    erase_banks = header_erased or second_hit
    prb_flags = dict(flags)
    if hits:
        prb_flags["recomputed"] = 1
    if second_hit:
        prb_flags["erased"] = 1
    if erase_from is not None:
        # The hit came after the front end was loaded, so its tokens may or may not see it
        prb_flags.pop("recomputed")
    for level in range(LEVELS):
        j = (LEVELS - 1 - level) // 2
        expected = {tw.SA_RRED + 8 * j + k: words[tw.SA_RRED + 8 * j + k] for k in range(8)}
        expected[tw.SA_RCP_RED + j] = words[tw.SA_RCP_RED + j]
        erase_level = erase_banks or (erase_from is not None and LEVELS - 1 - level <= erase_from)
        bench.expected_loads.setdefault(("stage", LEVELS - 1 - level), []).append(
            (expected, int(erase_level), bank, tag))
    bench.expected_loads.setdefault(("llr",), []).append(
        (dict(tw.llr_words(words)), int(erase_banks or erase_from is not None), bank, tag,
         int(bool(hits))))
    for re_idx in range(count if with_res else 0):
        y = case.y_q[re_idx] if ys is None else ys[re_idx]
        erased = re_idx in erased_res or erase_banks
        y0, y_red = bt.frontend(state, y)
        first = re_idx == 0
        last = re_idx == count - 1
        bench.res.append(tw.pack(tw.RE, {
            "job": tw.job_fields(job), "prb": prb, "re_idx": re_idx, "first_of_prb": int(first),
            "last_of_prb": int(last), "first_of_job": int(first and first_prb),
            "last_of_job": int(last and last_prb), "erased": int(re_idx in erased_res),
            "y": [int(v) for pair in y for v in pair]}))
        bench.expected_tokens.append({
            "tag": job.tag, "prb": prb, "re_idx": re_idx, "count": 1, "c_eff": job.c,
            "metric": [0] * 8, "sym": [0] * 128,
            "flags": {"first_of_prb": int(first), "last_of_prb": int(last),
                      "first_of_job": int(first and first_prb), "last_of_job": int(last and last_prb),
                      "erased": int(erased), "no_state": 0, "marker": 0, "watchdog": 0,
                      "bank": bank},
            "prb_flags": prb_flags,
            "yred": [0] * 16 if erased else [int(v) for v in np.asarray(y_red).reshape(-1)],
            "erased": erased})
        bench.expected_y0.append({
            "y0": [0] * 16 if erased else [int(v) for v in np.asarray(y0).reshape(-1)]})


def expect_backlog(bench):
    """Tightened flags from the documented backlog rule and the cycles in which REs started."""
    interval = max(bench.cfg["re_interval"], 256)
    tight_prb = False
    count = 0
    for index, token in enumerate(bench.expected_tokens):
        cycle = bench.starts[index]
        flags = token["flags"]
        if flags["first_of_job"]:
            start_cycle, accepted, started = cycle, 0, 0
        if flags["first_of_prb"]:
            accepted += RE_PER_PRB
        released = min(1 + (cycle - start_cycle) * 256 // interval, 0xFFFF)
        backlog = min(released, accepted) - started
        over = backlog > bench.cfg["watermark"]
        tight_prb = over or (tight_prb and not flags["first_of_prb"] and not flags["first_of_job"])
        started += 1
        tight = tight_prb and not token["erased"]
        count += int(tight)
        yield index, tight, None
    bench.dut._log.info("%d REs tightened by the rule", count)


# A stuck design fails each test in simulated time, at several times its longest run
@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_prb_switches(dut):
    """Back-to-back jobs and PRBs with bank reloads, erased REs and an erased PRB, random stalls."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = random.Random(2101)
    bank = 0
    entry = 0
    for number, layers in enumerate((8, 3, 1)):
        job = Job(layers=layers, mods=tuple(rng.randint(0, 3) for _ in range(layers)), m=8,
                  c=rng.randint(16, 100), lll_en=number % 2, tag=10 + number, seq=number)
        for prb in range(3):
            add_prb(bench, rng, job, prb, rng.randint(4, 12), bank, entry % 8,
                    first_prb=prb == 0, last_prb=prb == 2, header_erased=(number == 1 and prb == 1),
                    erased_res=(0, 2) if prb == 2 else ())
            bank ^= 1
            entry += 1
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_backlog_watermark(dut):
    """A slow output with a low watermark and a short RE interval tightens REs by the rule."""
    bench = Bench(dut, seed=22, re_stall=0.0, tok_stall=0.85, y0_stall=0.3, interval=600,
                  watermark=4, shift=2)
    await bench.start()
    rng = random.Random(2202)
    job = Job(layers=2, mods=(1, 2), m=4, c=99, tag=7, seq=3)
    for prb in range(3):
        add_prb(bench, rng, job, prb, 30, prb % 2, prb, first_prb=prb == 0, last_prb=prb == 2)
    for token in bench.expected_tokens:
        token["flags"].pop("tightened", None)
        token["c_eff_any"] = True
    saved = {name: [] for name in ("c_eff",)}
    for token in bench.expected_tokens:
        saved["c_eff"].append(token.pop("c_eff"))
        token["c_eff"] = None
    # The flags depend on timing, so they are checked after the run against the recorded starts
    original = bench.check_token
    seen = []

    def check(index, got):
        seen.append((got["flags"]["tightened"], got["c_eff"]))
        bench.expected_tokens[index]["c_eff"] = got["c_eff"]
        original(index, got)

    bench.check_token = check
    await bench.run()
    for index, tight, _ in expect_backlog(bench):
        flag, got_c = seen[index]
        assert flag == int(tight), f"RE {index}: tightened {flag}, rule says {int(tight)}"
        expected_c = saved["c_eff"][index] >> bench.cfg["tight_shift"] if tight else saved["c_eff"][index]
        assert got_c == expected_c, f"RE {index}: c_eff {got_c} != {expected_c}"
    tightened = sum(flag for flag, _ in seen)
    assert tightened > 0, "the slow output never tightened an RE"
    events = [event for event in bench.events if event[1] >> EV_TIGHTENED & 1]
    dut._log.info("%d REs tightened, %d tightening events", tightened, len(events))
    assert events, "no tightening event"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_state_parity(dut):
    """A parity hit asks for a recompute and reloads, and a second hit erases the PRB."""
    bench = Bench(dut, seed=23)
    await bench.start()
    rng = random.Random(2303)
    job = Job(layers=4, mods=(2, 2, 1, 0), m=8, c=64, tag=33, seq=5)
    add_prb(bench, rng, job, 0, 6, 0, 0, first_prb=True)
    add_prb(bench, rng, job, 1, 6, 1, 1, hits=[{20}])
    add_prb(bench, rng, job, 2, 6, 0, 2, hits=[{3}, {40}], second_hit=True)
    add_prb(bench, rng, job, 3, 6, 1, 3, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run()
    assert len(bench.recomputes) == 2, f"{len(bench.recomputes)} recompute requests"
    assert [request["prb"] for request in bench.recomputes] == [1, 2]
    assert all(request["recompute"] for request in bench.recomputes)
    parity = [event for event in bench.events if event[1] >> EV_PARITY_STATE & 1]
    assert len(parity) == 3, f"{len(parity)} parity events"


def add_dead_prb(bench, rng, job, prb, count, first_prb=False, cut=False, with_entry=True):
    """A PRB of an ended job: a stale entry, if any, and erased tokens that own no bank."""
    if with_entry:
        generator = np.random.default_rng(rng.randint(0, 1 << 30))
        H = stimulus.rayleigh_channel(generator, job.layers)
        case = stimulus.transmit(generator, H, job, 20.0, 1)
        state = bt.prepare(case.H_q, case.nvar_q, job)
        bench.entries.append(Entry(tw.state_words(state, job, prb=prb, chan_entry=7),
                                   seq=job.seq, tag=job.tag, prb=prb, chan_entry=7,
                                   job=tw.job_fields(job)))
        bench.order.add(bench.entries[-1])
    for re_idx in range(count):
        first = re_idx == 0
        last = re_idx == count - 1 and not cut
        bench.res.append(tw.pack(tw.RE, {
            "job": tw.job_fields(job), "prb": prb, "re_idx": re_idx, "first_of_prb": int(first),
            "last_of_prb": int(last), "first_of_job": int(first and first_prb), "erased": 1,
            "no_state": 1}))
        bench.expected_tokens.append({
            "tag": job.tag, "prb": prb, "re_idx": re_idx, "count": 1, "c_eff": job.c,
            "metric": [0] * 8, "sym": [0] * 128,
            "flags": {"first_of_prb": int(first), "last_of_prb": int(last),
                      "first_of_job": int(first and first_prb), "last_of_job": 0, "erased": 1,
                      "no_state": 1, "marker": 0, "tightened": 0, "watchdog": 0, "bank": 0},
            "prb_flags": zero_prb_flags(), "yred": [0] * 16, "erased": True})
        bench.expected_y0.append({"y0": [0] * 16})


def add_marker(bench, job, prb):
    bench.res.append(tw.pack(tw.RE, {
        "job": tw.job_fields(job), "prb": prb, "last_of_job": 1, "erased": 1, "no_state": 1,
        "marker": 1}))
    bench.expected_tokens.append({
        "tag": job.tag, "prb": prb, "re_idx": 0, "count": 1, "c_eff": job.c,
        "metric": [0] * 8, "sym": [0] * 128,
        "flags": {"first_of_prb": 0, "last_of_prb": 0, "first_of_job": 0, "last_of_job": 1,
                  "erased": 1, "no_state": 1, "marker": 1, "tightened": 0, "watchdog": 0,
                  "bank": 0},
        "prb_flags": zero_prb_flags(), "yred": [0] * 16, "erased": True})
    bench.expected_y0.append({"y0": [0] * 16})


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_busy_without_state(dut):
    """Tokens of an ended job pass one at a time with no context, and busy stays high for each."""
    bench = Bench(dut, seed=30, re_stall=0.9, tok_stall=0.3, y0_stall=0.3)
    await bench.start()
    rng = random.Random(3010)
    dead = Job(layers=4, mods=(1, 2, 3, 0), m=8, c=60, tag=95, seq=11)
    bench.ended = 1 << dead.seq
    add_dead_prb(bench, rng, dead, 0, 6, first_prb=True, with_entry=False)
    add_dead_prb(bench, rng, dead, 1, 4, cut=True, with_entry=False)
    add_marker(bench, dead, 1)
    await bench.run()
    dut._log.info("busy high in all %d cycles with a token or y0 word inside", bench.busy_cycles)
    stays = [leave - start for start, leave in zip(bench.starts, bench.y0_cycles)]
    dut._log.info("each RE stayed %d to %d cycles from its start to its y0 word", min(stays), max(stays))
    assert len(stays) == len(bench.expected_tokens), f"{len(stays)} of {len(bench.expected_tokens)} REs timed"
    assert min(stays) >= 8, "an RE did not stay inside long enough"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ended_job(dut):
    """An ended job's stale entries are dropped and its tokens pass erased without a bank."""
    bench = Bench(dut, seed=24)
    await bench.start()
    rng = random.Random(2404)
    dead = Job(layers=2, mods=(0, 1), m=4, c=50, tag=90, seq=9)
    live = Job(layers=3, mods=(2, 2, 2), m=8, c=70, tag=91, seq=10)
    bench.ended = 1 << dead.seq
    add_dead_prb(bench, rng, dead, 0, 5, first_prb=True)
    add_dead_prb(bench, rng, dead, 1, 3, cut=True, with_entry=False)
    add_marker(bench, dead, 1)
    add_prb(bench, rng, live, 0, 6, 0, 1, first_prb=True)
    add_prb(bench, rng, live, 1, 6, 1, 2, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"].setdefault("tightened", 0)
    await bench.run()
    assert not bench.entries, "an entry was left in the buffer"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_erased_before_state(dut):
    """An all-erased PRB whose REs arrive before its state entry waits, and its last RE frees the bank."""
    bench = Bench(dut, seed=25, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(2505)
    job = Job(layers=3, mods=(1, 2, 3), m=4, c=48, tag=44, seq=6)
    add_prb(bench, rng, job, 0, 5, 0, 0, first_prb=True)
    waiting = len(bench.entries)
    add_prb(bench, rng, job, 1, 7, 1, 1, erased_res=range(7), hold=400)
    first_re = bench.entries[waiting].first_re
    add_prb(bench, rng, job, 2, 5, 0, 2)
    add_prb(bench, rng, job, 3, 5, 1, 3, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    held = bench.entries[waiting]
    await bench.run()
    dut._log.info("state entry available at cycle %s, first erased RE taken at cycle %d",
                  held.available_at, bench.starts[first_re])
    assert held.available_at is not None, "the held entry never became available"
    assert bench.starts[first_re] > held.available_at, "erased RE passed before its state entry"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_second_hit_late(dut):
    """A second parity hit on a stage word after the front end and the first stages were loaded."""
    bench = Bench(dut, seed=26)
    await bench.start()
    rng = random.Random(2606)
    job = Job(layers=8, mods=(2,) * 8, m=8, c=64, tag=55, seq=7)
    word = tw.SA_RRED + 8 * 6 + 2
    add_prb(bench, rng, job, 0, 6, 0, 0, first_prb=True)
    add_prb(bench, rng, job, 1, 6, 1, 1, hits=[{word}, {word}], erase_from=LEVELS - 3)
    add_prb(bench, rng, job, 2, 6, 0, 2)
    add_prb(bench, rng, job, 3, 6, 1, 3, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run()
    assert [request["prb"] for request in bench.recomputes] == [1], "one recompute request for PRB 1"
    parity = [event for event in bench.events if event[1] >> EV_PARITY_STATE & 1]
    assert len(parity) == 2, f"{len(parity)} parity events"


def heavy_job(tag, seq):
    return Job(layers=8, mods=(2,) * 8, m=8, c=64, tag=tag, seq=seq, lll_en=1, delta=99,
               swap_cap=255)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_recompute_cap_late(dut):
    """A hit on the stage 7 row of a PRB that the recompute cap changes, after the front end
    and stages 15 to 8 were loaded, erases the PRB from stage 7 on."""
    bench = Bench(dut, seed=31)
    await bench.start()
    rng = random.Random(3101)
    job = heavy_job(tag=61, seq=11)
    word = tw.SA_RRED + 8 * 3 + 5
    add_prb(bench, rng, job, 0, 6, 0, 0, first_prb=True)
    add_prb(bench, rng, job, 1, 6, 1, 1, hits=[{word}], erase_from=7, heavy="late")
    add_prb(bench, rng, job, 2, 6, 0, 2)
    add_prb(bench, rng, job, 3, 6, 1, 3, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run()
    assert [request["prb"] for request in bench.recomputes] == [1], "one recompute request for PRB 1"
    parity = [event for event in bench.events if event[1] >> EV_PARITY_STATE & 1]
    assert len(parity) == 1, f"{len(parity)} parity events"
    dut._log.info("PRB 1 erased from stage 7 on, PRBs 0, 2 and 3 exact")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_recompute_cap_first(dut):
    """A header hit on a PRB that the recompute cap changes, before any consumer was loaded,
    uses the recomputed entry for every consumer."""
    bench = Bench(dut, seed=32)
    await bench.start()
    rng = random.Random(3202)
    job = heavy_job(tag=62, seq=12)
    add_prb(bench, rng, job, 0, 6, 0, 0, first_prb=True, hits=[{1}], heavy="redo")
    add_prb(bench, rng, job, 1, 6, 1, 1, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run()
    assert [request["prb"] for request in bench.recomputes] == [0], "one recompute request for PRB 0"
    dut._log.info("PRB 0 loaded from the recomputed entry everywhere, PRB 1 exact")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_preloaded(dut):
    """An abort while every bank holds a PRB that has no RE, then a job that starts at bank 0."""
    bench = Bench(dut, seed=27)
    await bench.start()
    rng = random.Random(2707)
    dead = Job(layers=2, mods=(1, 1), m=4, c=40, tag=70, seq=2)
    live = Job(layers=4, mods=(0, 1, 2, 3), m=8, c=60, tag=71, seq=3)
    add_prb(bench, rng, dead, 0, 5, 0, 0, first_prb=True)
    add_prb(bench, rng, dead, 1, 5, 1, 1, with_res=False)
    bench.hold_res_from = len(bench.res)
    add_marker(bench, dead, 1)
    for prb in range(3):
        add_prb(bench, rng, live, prb, 5, prb % 2, 2 + prb, first_prb=prb == 0, last_prb=prb == 2,
                after_abort=True)
    for token in bench.expected_tokens:
        token["flags"].setdefault("tightened", 0)
    bench.lenient = {dead.tag}
    bench.abort_mask = 1 << dead.seq
    bench.end_ended_after = 6
    bench.abort_when = lambda cycle, tokens, stages, llr: tokens >= 5 and llr[1]
    await bench.run()
    assert bench.aborted_at is not None, "the abort was never given"
    dut._log.info("abort at cycle %d with PRB 1 loaded everywhere, next job matched", bench.aborted_at)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_mid_prb(dut):
    """An abort in the middle of a PRB while the next PRB is being loaded, then a clean job."""
    bench = Bench(dut, seed=28, re_stall=0.0)
    await bench.start()
    rng = random.Random(2808)
    dead = Job(layers=8, mods=(2,) * 8, m=8, c=80, tag=80, seq=4)
    live = Job(layers=3, mods=(1, 0, 2), m=4, c=50, tag=81, seq=5)
    add_prb(bench, rng, dead, 0, 20, 0, 0, first_prb=True)
    add_prb(bench, rng, dead, 1, 20, 1, 1, last_prb=True)
    dead_tokens = len(bench.expected_tokens)
    bench.hold_res_from = len(bench.res)
    for prb in range(3):
        add_prb(bench, rng, live, prb, 6, prb % 2, 2 + prb, first_prb=prb == 0, last_prb=prb == 2,
                after_abort=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    bench.lenient = {dead.tag}
    bench.abort_mask = 1 << dead.seq
    bench.end_ended_after = dead_tokens
    bench.abort_when = lambda cycle, tokens, stages, llr: tokens >= 8
    await bench.run()
    after = len(bench.no_state_tokens)
    dut._log.info("abort at cycle %d, %d REs of the ended job passed without state", bench.aborted_at, after)
    assert after > 0, "no RE of the ended job passed after the abort"
    assert all(index < dead_tokens for index in bench.no_state_tokens)


def set_prb_flags(**flags):
    """Header flags of a PRB, set on the model's state before the entry is written."""
    def adjust(state):
        for name, value in flags.items():
            setattr(state, name, value)
    return adjust


async def abort_in_flagged_prb(dut, seed, flags, name):
    """An abort in the middle of a PRB whose header sets one flag. The REs that the abort ends
    carry the PRB flags of the REs of their PRB that passed before it."""
    bench = Bench(dut, seed=seed, re_stall=0.0)
    await bench.start()
    rng = random.Random(100 * seed + 3)
    dead = Job(layers=8, mods=(0,) * 8, m=8, c=80, tag=seed + 90, seq=9)
    live = Job(layers=2, mods=(1, 1), m=4, c=50, tag=seed + 100, seq=11)
    add_prb(bench, rng, dead, 0, 30, 0, 0, first_prb=True, adjust=set_prb_flags(**flags))
    add_prb(bench, rng, dead, 1, 10, 1, 1, last_prb=True, adjust=set_prb_flags(**flags))
    dead_tokens = len(bench.expected_tokens)
    bench.hold_res_from = len(bench.res)
    for prb in range(2):
        add_prb(bench, rng, live, prb, 5, prb % 2, 2 + prb, first_prb=prb == 0, last_prb=prb == 1,
                after_abort=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    bench.lenient = {dead.tag}
    bench.abort_mask = 1 << dead.seq
    bench.end_ended_after = dead_tokens
    bench.abort_when = lambda cycle, tokens, stages, llr: tokens >= 10
    await bench.run()
    ended = [index for index in bench.no_state_tokens if bench.expected_tokens[index]["prb"] == 0]
    dut._log.info("%s PRB: abort at cycle %d, %d of its REs passed without state", name,
                  bench.aborted_at, len(ended))
    assert ended, "no RE of the interrupted PRB passed after the abort"
    assert bench.passed_flags[(dead.tag, 0)][name], f"the {name} flag never reached a token"


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_in_capped_prb(dut):
    """The REs of a capped PRB that an abort ends keep the capped flag."""
    await abort_in_flagged_prb(dut, 33, {"capped": 1}, "capped")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_abort_in_rank_deficient_prb(dut):
    """The REs of a rank-deficient PRB that an abort ends keep the rank-deficient flag."""
    await abort_in_flagged_prb(dut, 34, {"rank_def": 1}, "rank_def")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_header_hit_first(dut):
    """A parity hit on the first header word of the first entry still names the PRB in the request."""
    bench = Bench(dut, seed=29)
    await bench.start()
    rng = random.Random(2909)
    job = Job(layers=2, mods=(3, 1), m=4, c=70, tag=99, seq=8)
    add_prb(bench, rng, job, 5, 4, 0, 3, first_prb=True, hits=[{0}])
    add_prb(bench, rng, job, 6, 4, 1, 4, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run()
    assert len(bench.recomputes) == 1, f"{len(bench.recomputes)} recompute requests"
    request = bench.recomputes[0]
    dut._log.info("recompute request for seq %d tag %d PRB %d entry %d", request["job"]["seq"],
                  request["job"]["tag"], request["prb"], request["chan_entry"])
    assert (request["job"]["seq"], request["job"]["tag"], request["prb"], request["chan_entry"]) == \
        (job.seq, job.tag, 5, 3), "recompute request does not name the PRB"
    assert request["recompute"]


Q_MAX = (1 << 17) - 1
Y_MAX = (1 << 15) - 1
Y_MIN = -(1 << 15)


def full_scale_state(qh, qh_red, s, s_red):
    """Every coefficient of Qh and Qh_red set to one value, and s and s_red to another."""
    def adjust(state):
        state.Qh = np.tile(np.array(qh, dtype=np.int64), (8, 8, 1))
        state.Qh_red = np.tile(np.array(qh_red, dtype=np.int64), (8, 8, 1))
        state.s = np.tile(np.array(s, dtype=np.int64), (8, 1))
        state.s_red = np.tile(np.array(s_red, dtype=np.int64), (8, 1))
    return adjust


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_full_scale(dut):
    """Full-scale coefficients and received vectors drive every row of y0 and y_red into both
    saturation bounds, in the real and the imaginary part."""
    bench = Bench(dut, seed=31, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(3111)
    job = Job(layers=8, mods=(3,) * 8, m=8, c=64, tag=12, seq=1)
    vectors = [
        [(Y_MAX, 0)] * 8, [(Y_MIN, 0)] * 8, [(0, Y_MAX)] * 8, [(0, Y_MIN)] * 8,
        [(Y_MAX, Y_MAX)] * 8, [(Y_MIN, Y_MIN)] * 8, [(Y_MAX, Y_MIN)] * 8,
        [(rng.choice((Y_MIN, Y_MAX)), rng.choice((Y_MIN, Y_MAX))) for _ in range(8)],
    ]
    cases = [
        ((Q_MAX, 0), (-Q_MAX - 1, 0), (0, 0), (0, 0)),
        ((Q_MAX, Q_MAX), (-Q_MAX - 1, Q_MAX), (Q_MAX, -Q_MAX - 1), (-Q_MAX - 1, Q_MAX)),
        ((-Q_MAX - 1, -Q_MAX - 1), (0, Q_MAX), (0, 0), (Q_MAX, Q_MAX)),
    ]
    for prb, (qh, qh_red, s, s_red) in enumerate(cases):
        add_prb(bench, rng, job, prb, len(vectors), prb % 2, prb, first_prb=prb == 0,
                last_prb=prb == len(cases) - 1, adjust=full_scale_state(qh, qh_red, s, s_red),
                ys=vectors)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0

    # Count the saturated values the model expects in each part, so the test cannot pass on
    # unsaturated data
    bound = (1 << 17) - 1
    for part, name in enumerate(("real", "imaginary")):
        values = [value for token in bench.expected_y0 for value in token["y0"][part::2]]
        values += [value for token in bench.expected_tokens for value in token["yred"][part::2]]
        high = sum(value == bound for value in values)
        low = sum(value == -bound - 1 for value in values)
        dut._log.info("model, %s parts: %d at the upper bound, %d at the lower bound", name, high, low)
        assert high > 0 and low > 0, f"the {name} parts do not reach both bounds"
    await bench.run()
