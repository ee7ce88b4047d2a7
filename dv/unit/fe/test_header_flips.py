"""Search front end on the state buffer, with bit flips in the stored state headers."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles

from tdm_model import Job
import tdm_words as tw
from test_search_fe import Bench, CFG, add_dead_prb, add_prb, request_flags

HDR_WORDS = tw.HDR_WORDS_USED
WORD_BITS = tw.SWORD_W + 1
SADDR_BITS = 9
ENTRIES = 4


class BufferBench(Bench):
    """The front end reads the real state buffer, which the bench writes as tdm_lll would.

    A recompute rewrites the head entry with the same words. Each entry may carry one flip,
    (word, bit, copy_too), applied in the RAM once the entry is committed, and in the header
    copy as well when copy_too is set. An entry may instead carry a list of corruptions,
    (word, ram_mask, copy_mask), each mask XORed into the 37 stored bits of the word.
    """

    def __init__(self, dut, seed, **options):
        super().__init__(dut, seed, **options)
        self.written = 0
        self.popped = 0
        self.job = None
        self.redo_wanted = False
        self.invalidated = False
        self.committed = None
        self.flipped = []
        self.expected_parity = None

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        for name in ("re_valid", "re_data", "wr_valid", "wr_addr", "wr_data", "wr_commit",
                     "wr_redo", "wr_drop", "inject", "chan_free_ready", "chan_oldest",
                     "recompute_ready", "llr_bank_free", "stage_free", "tok_ready", "y0_ready",
                     "ended", "abort"):
            getattr(dut, name).value = 0
        dut.cfg.value = tw.pack(CFG, self.cfg)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1

    def sample_state(self, cycle):
        dut = self.dut
        ready = int(dut.wr_ready.value)
        if self.job is not None and ready:
            words, redo, entry = self.job
            if int(dut.wr_valid.value):
                words.pop(0)
            elif int(dut.wr_commit.value):
                self.committed = (entry, redo)
                self.job = None
        if int(dut.state_invalidate.value):
            self.invalidated = True
        if int(dut.state_pop.value):
            self.order.popped(self.entries[0], self.ended)
            self.entries.pop(0)
            self.popped += 1
        if int(dut.recompute_valid.value) and int(dut.recompute_ready.value):
            self.recomputes.append(tw.unpack(tw.PRB_INFO, int(dut.recompute_data.value)))
            assert self.invalidated, "recompute request before the entry was invalidated"
            self.redo_wanted = True

    def drive_state(self, cycle):
        dut = self.dut

        # Flip the entry just committed
        if self.committed is not None:
            entry, redo = self.committed
            self.committed = None
            slot = (self.popped if redo else self.written - 1) % ENTRIES
            if getattr(entry, "flip", None) is not None and not redo:
                word, bit, copy_too = entry.flip
                cell = dut.u_buf.u_ram.g_model.storage[(slot << SADDR_BITS) + word]
                cell.value = int(cell.value) ^ (1 << bit)
                if copy_too:
                    copy = dut.u_buf.header_copy
                    copy.value = int(copy.value) ^ (1 << ((slot * HDR_WORDS + word) * WORD_BITS + bit))
                self.flipped.append(entry.flip)
            corrupt = getattr(entry, "corrupt_redo" if redo else "corrupt", None)
            if corrupt is not None:
                # The copy is one vector, so all its flips go in one deposit
                copy_flips = 0
                for word, ram_mask, copy_mask in corrupt:
                    cell = dut.u_buf.u_ram.g_model.storage[(slot << SADDR_BITS) + word]
                    cell.value = int(cell.value) ^ ram_mask
                    copy_flips |= copy_mask << ((slot * HDR_WORDS + word) * WORD_BITS)
                if copy_flips:
                    copy = dut.u_buf.header_copy
                    copy.value = xor_known(copy.value, copy_flips)
                self.flipped.append(corrupt)

        # Start the redo of the head entry, or the next new entry while there is room
        if self.job is None and self.redo_wanted:
            self.redo_wanted = False
            self.invalidated = False
            head = self.entries[0]
            self.job = (sorted(head.words.items()), 1, head)
        elif self.job is None and self.written < self.popped + len(self.entries) \
                and self.written - self.popped < ENTRIES:
            entry = self.entries[self.written - self.popped]
            self.written += 1
            self.job = (sorted(entry.words.items()), 0, entry)

        # Drive one word, or the commit after the last one
        if self.job is None:
            dut.wr_valid.value = 0
            dut.wr_commit.value = 0
            dut.wr_redo.value = 0
        else:
            words, redo, _ = self.job
            dut.wr_redo.value = redo
            if words:
                dut.wr_valid.value = 1
                dut.wr_addr.value = words[0][0]
                dut.wr_data.value = words[0][1]
                dut.wr_commit.value = 0
            else:
                dut.wr_valid.value = 0
                dut.wr_commit.value = 1


def xor_known(value, mask):
    """XOR mask into a vector whose unwritten entries still read as X, which are left as
    zeros, because the flops of an entry that was never written are never read."""
    bits = str(value).lower().replace("x", "0").replace("z", "0")
    return int(bits, 2) ^ mask


def info_of(words):
    header = 0
    for index in range(HDR_WORDS):
        header |= words[tw.SA_HDR + index] << (tw.SWORD_W * index)
    return tw.unpack(tw.STATE_HDR, header)["info"]


async def run_flips(dut, seed, flips, untrusted=()):
    """One PRB per flip between clean PRBs, each flip repaired by the copy unless listed as
    untrusted, in which case the copy fails too and the PRB must come out erased. Every flip
    must raise one parity event that names its PRB."""
    bench = BufferBench(dut, seed=seed, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(seed)
    job = Job(layers=2, mods=(1, 2), m=4, c=40, tag=seed & 0xFF, seq=seed % 16, prb_count=273)
    expected = []
    bench.expected_parity = []
    items = [None] + list(flips) + [None]
    for number, flip in enumerate(items):
        broken = flip is not None and flip in untrusted
        hits = [{flip[0]}] if flip is not None and not broken else ()
        add_prb(bench, rng, job, number, 2, number % 2, number % 8, first_prb=number == 0,
                last_prb=number == len(items) - 1, hits=hits, second_hit=broken)
        entry = bench.entries[-1]
        entry.flip = None if flip is None else (flip[0], flip[1], broken)
        if broken:
            expect_untrusted(bench, job, number)
        if flip is not None:
            bench.expected_parity.append((job.tag, number))
        if flip is not None and not broken:
            expected.append(expected_request(entry))
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run(limit=40000)
    assert len(bench.flipped) == len(flips), f"{len(bench.flipped)} of {len(flips)} flips applied"
    assert len(bench.recomputes) == len(expected), \
        f"{len(bench.recomputes)} recompute requests, expected {len(expected)}"
    for index, (got, want) in enumerate(zip(bench.recomputes, expected)):
        assert got == want, f"recompute request {index}: {got} != {want}"
    dut._log.info("%d flips: %d recomputes named their PRB, %d PRBs erased, every other PRB exact",
                  len(flips), len(expected), len(untrusted))


def expected_request(entry):
    """Recompute request of a repaired PRB: the header's remaining fields, the job and PRB of
    its REs, its own channel entry, which is the oldest live one at the time, and the flags
    that the request rule gives its first hit."""
    request = info_of(entry.words)
    request.update(job=entry.job, prb=entry.prb, chan_entry=entry.chan_entry, recompute=1,
                   flags=request_flags(entry, 0))
    return request


def expect_untrusted(bench, job, prb):
    """A PRB whose header cannot be read leaves erased with only the erased PRB flag."""
    for token in bench.expected_tokens:
        if token["prb"] == prb and token["tag"] == job.tag:
            token["prb_flags"] = {"erased": 1, "rank_def": 0, "capped": 0, "recomputed": 0}


def expect_clean(bench, job, entry):
    """A header that passes in the RAM and agrees with its copy gives its flags as they read,
    and erased is set as well for a PRB erased on the channel side."""
    words = dict(entry.words)
    for word, ram_mask, _ in entry.corrupt:
        words[tw.SA_HDR + word] ^= ram_mask & ((1 << tw.SWORD_W) - 1)
    flags = info_of(words)["flags"]
    flags["erased"] |= int(entry.erased)
    for token in bench.expected_tokens:
        if token["prb"] == entry.prb and token["tag"] == job.tag:
            token["prb_flags"] = dict(flags)
    return flags


def word_flips(word):
    return [(word, bit) for bit in range(WORD_BITS)]


# Every bit of every header word, one word per test to keep each run short
@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_header_word_0(dut):
    """Each of the 37 bits of header word 0 flipped in the RAM, repaired from the copy."""
    await run_flips(dut, 40, word_flips(0))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_header_word_1(dut):
    """Each bit of header word 1 (PRB, channel entry, flags) flipped, repaired from the copy."""
    await run_flips(dut, 41, word_flips(1))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_header_word_2(dut):
    """Each bit of header word 2 flipped, repaired from the copy."""
    await run_flips(dut, 42, word_flips(2))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_header_word_3(dut):
    """Each bit of header word 3 flipped, repaired from the copy."""
    await run_flips(dut, 43, word_flips(3))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_header_word_4(dut):
    """Each bit of header word 4 (job sequence number and tag) flipped, repaired from the copy."""
    await run_flips(dut, 44, word_flips(4))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_data_word_flips(dut):
    """Flips in the front end's words of Qh, s, Qh_red and s_red, each recomputed and named
    by its parity event."""
    flips = [(tw.SA_QH, 0), (tw.SA_S + 1, 36), (tw.SA_QHRED + 9, 17), (tw.SA_SRED + 7, 35)]
    await run_flips(dut, 48, flips)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_flips_new_job(dut):
    """A flip in each header word of the first PRB of a new job, whose parity event must name
    the new job's tag and PRB while the previous entry's header is still held."""
    bench = BufferBench(dut, seed=49, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(49)
    bench.expected_parity = []
    first = Job(layers=2, mods=(1, 2), m=4, c=40, tag=119, seq=0, prb_count=1)
    add_prb(bench, rng, first, 0, 2, 0, 0, first_prb=True, last_prb=True)
    bench.entries[-1].flip = None
    index = 1
    for word in range(HDR_WORDS):
        job = Job(layers=2, mods=(1, 2), m=4, c=40, tag=120 + word, seq=word + 1, prb_count=2)
        for prb in range(2):
            number = 20 * word + 3 + prb
            hit = prb == 0
            add_prb(bench, rng, job, number, 2, index % 2, index % 8, first_prb=prb == 0,
                    last_prb=prb == 1, hits=[{word}] if hit else ())
            bench.entries[-1].flip = (word, 5, False) if hit else None
            if hit:
                bench.expected_parity.append((job.tag, number))
            index += 1
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run(limit=40000)
    assert len(bench.flipped) == HDR_WORDS, f"{len(bench.flipped)} of {HDR_WORDS} flips applied"
    requested = [request["prb"] for request in bench.recomputes]
    assert requested == [number for _, number in bench.expected_parity], \
        f"recompute requests for PRBs {requested}"
    dut._log.info("header flips at %d job starts, each event named the new job's PRB", HDR_WORDS)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_untrusted(dut):
    """A header word that fails in the RAM and in the copy erases its PRB without a recompute."""
    flips = [(0, 7), (2, 20), (3, 35), (0, 36)]
    await run_flips(dut, 45, flips, untrusted=set(flips))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_untrusted_identity(dut):
    """The channel entry, PRB number and job sequence number failing in the RAM and in the copy
    still erase the right PRB, and the block goes on without an abort."""
    flips = [(1, 24), (1, 26), (1, 27), (1, 35), (4, 11), (4, 14)]
    await run_flips(dut, 47, flips, untrusted=set(flips))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_untrusted_ended(dut):
    """An untrusted header of an ended job pops its entry with no request and no context."""
    bench = BufferBench(dut, seed=46, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(46)
    dead = Job(layers=2, mods=(0, 1), m=4, c=50, tag=90, seq=9)
    live = Job(layers=3, mods=(2, 2, 2), m=8, c=70, tag=91, seq=10)
    bench.ended = 1 << dead.seq
    add_dead_prb(bench, rng, dead, 0, 3, first_prb=True)
    bench.entries[-1].flip = (2, 11, True)
    bench.expected_parity = [(dead.tag, 0)]
    add_prb(bench, rng, live, 0, 3, 0, 1, first_prb=True)
    add_prb(bench, rng, live, 1, 3, 1, 2, last_prb=True)
    for token in bench.expected_tokens:
        token["flags"].setdefault("tightened", 0)
    await bench.run(limit=40000)
    assert bench.flipped == [(2, 11, True)], f"flips applied: {bench.flipped}"
    assert not bench.recomputes, f"recompute requests: {bench.recomputes}"
    dut._log.info("entry of the ended job popped without a request, the next job exact")


ALL_BITS = (1 << WORD_BITS) - 1

# Bits that name the PRB: channel entry and PRB number in word 1, tag and sequence number in word 4
IDENTITY_BITS = {1: range(24, 36), 4: range(3, 15)}


def bit_mask(bits):
    mask = 0
    for bit in bits:
        mask |= 1 << bit
    return mask


def word_patterns(rng, word):
    """Corruptions of one header word and the outcome that the parity rule gives each: a word
    that fails in the RAM alone is repaired, and one that fails in the copy, or passes in both
    and differs, is untrusted, because the RAM word may hold an even number of flips."""
    pool = list(IDENTITY_BITS.get(word, range(WORD_BITS)))

    def pick(count):
        return rng.sample(pool if count < len(pool) else range(WORD_BITS), count)

    one, other = rng.sample(pool, 2)
    return [
        ("1 bit in the RAM and the copy", [(word, bit_mask([one]), bit_mask([one]))], "untrusted"),
        ("1 bit in the RAM, another in the copy",
         [(word, bit_mask([one]), bit_mask([other]))], "untrusted"),
        ("2 bits in the RAM", [(word, bit_mask(pick(2)), 0)], "untrusted"),
        ("2 bits in the copy", [(word, 0, bit_mask(pick(2)))], "untrusted"),
        ("2 bits in the RAM, 2 others in the copy",
         [(word, bit_mask(pool[:2]), bit_mask(pool[2:4]))], "untrusted"),
        ("3 bits in the RAM and the copy",
         [(word, bit_mask(pool[1:4]), bit_mask(pool[1:4]))], "untrusted"),
        ("all bits in the RAM and the copy", [(word, ALL_BITS, ALL_BITS)], "untrusted"),
        ("3 bits in the RAM", [(word, bit_mask(pick(3)), 0)], "repaired"),
        ("all bits in the RAM", [(word, ALL_BITS, 0)], "repaired"),
        ("1 bit in the copy", [(word, 0, bit_mask([one]))], "untrusted"),
    ]


def entry_patterns(rng):
    """Every header word of one entry at once, in the RAM and in the copy."""
    patterns = []
    for count in (1, 2, 3, WORD_BITS):
        ram = []
        for word in range(HDR_WORDS):
            bits = rng.sample(range(WORD_BITS), count)
            copy_bits = bits
            while not count % 2 and sorted(copy_bits) == sorted(bits):
                copy_bits = rng.sample(range(WORD_BITS), count)
            ram.append((word, bit_mask(bits), bit_mask(copy_bits)))
        patterns.append((f"{count} bits in every header word, RAM and copy", ram, "untrusted"))
    return patterns


async def run_patterns(dut, seed, patterns, ended=0, shown=None, erased=False):
    """One PRB per pattern between clean PRBs. A repaired PRB is recomputed, an untrusted one
    leaves erased and named by the order of its REs, a clean one is used as its header reads,
    and every other PRB matches the model. ended is driven throughout, and shown, when given,
    maps the (seq, prb) of each pattern's PRB to the fields of chan_oldest that the bench
    changes for it. With erased set, the PRB of every pattern is built erased."""
    bench = BufferBench(dut, seed=seed, watermark=0xFFFF)
    bench.ended = ended
    await bench.start()
    rng = random.Random(seed)
    job = Job(layers=2, mods=(1, 2), m=4, c=40, tag=seed & 0xFF, seq=seed % 16, prb_count=273)
    requests = []
    bench.expected_parity = []
    items = [None] + list(patterns) + [None]
    counts = {"untrusted": 0, "repaired": 0, "clean": 0}
    for number, pattern in enumerate(items):
        outcome = None if pattern is None else pattern[2]
        hits = [{pattern[1][0][0]}] if outcome == "repaired" else ()
        add_prb(bench, rng, job, number, 2, number % 2, number % 8, first_prb=number == 0,
                last_prb=number == len(items) - 1, hits=hits, second_hit=outcome == "untrusted",
                header_erased=erased and pattern is not None)
        entry = bench.entries[-1]
        entry.flip = None
        entry.corrupt = None if pattern is None else pattern[1]
        if shown is not None and pattern is not None:
            entry.shown = shown(job.seq, number)
        if outcome is not None:
            counts[outcome] += 1
            dut._log.info("PRB %d: %s, expected %s", number, pattern[0], outcome)
        if outcome in ("untrusted", "repaired"):
            bench.expected_parity.append((job.tag, number))
        if outcome == "untrusted":
            expect_untrusted(bench, job, number)
        if outcome == "repaired":
            requests.append(expected_request(entry))
        if outcome == "clean":
            expect_clean(bench, job, entry)
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    bench.entries_built = list(bench.entries)
    await bench.run(limit=40000)
    assert len(bench.flipped) == len(patterns), f"{len(bench.flipped)} of {len(patterns)} applied"
    assert bench.recomputes == requests, f"recompute requests {bench.recomputes} != {requests}"
    dut._log.info("%d untrusted PRBs erased and named, %d repaired, %d read clean, the rest exact",
                  counts["untrusted"], counts["repaired"], counts["clean"])
    return bench


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_header_patterns_low(dut):
    """1, 2, 3 and all bits of header words 0 to 2 in the RAM, the copy or both."""
    rng = random.Random(60)
    await run_patterns(dut, 60, [item for word in range(3) for item in word_patterns(rng, word)])


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_header_patterns_identity(dut):
    """1, 2, 3 and all bits of header words 3 and 4, and of the identity fields of word 1, in
    the RAM, the copy or both."""
    rng = random.Random(61)
    patterns = [item for word in (1, 3, 4) for item in word_patterns(rng, word)]
    await run_patterns(dut, 61, patterns)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_header_patterns_entry(dut):
    """Every header word of one entry with 1, 2, 3 and all bits flipped in the RAM and the copy."""
    await run_patterns(dut, 62, entry_patterns(random.Random(62)))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_untrusted_after_recompute(dut):
    """A header repaired from the copy, then unreadable in the recomputed entry: one request,
    two events that name the PRB, and the PRB erased and flagged recomputed."""
    bench = BufferBench(dut, seed=63, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(63)
    job = Job(layers=2, mods=(1, 2), m=4, c=40, tag=63, seq=3, prb_count=273)
    bench.expected_parity = []
    requests = []
    for number in range(5):
        hit = number in (1, 3)
        add_prb(bench, rng, job, number, 2, number % 2, number % 8, first_prb=number == 0,
                last_prb=number == 4, hits=[{1}] if hit else (), second_hit=hit)
        entry = bench.entries[-1]
        entry.flip = None
        entry.corrupt = [(1, 1 << 30, 0)] if hit else None
        word = 4 if number == 1 else 1
        entry.corrupt_redo = [(word, 1 << 12, 1 << 12)] if hit else None
        if hit:
            expect_untrusted(bench, job, number)
            for token in bench.expected_tokens:
                if token["prb"] == number:
                    token["prb_flags"]["recomputed"] = 1
            bench.expected_parity += [(job.tag, number), (job.tag, number)]
            requests.append(expected_request(entry))
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run(limit=40000)
    assert len(bench.flipped) == 4, f"{len(bench.flipped)} of 4 corruptions applied"
    assert bench.recomputes == requests, f"recompute requests {bench.recomputes} != {requests}"
    dut._log.info("2 PRBs repaired, then unreadable after the recompute, erased and named")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_renamed_after_recompute(dut):
    """A header repaired from the copy, then read clean after the recompute but with the same
    two PRB bits flipped in the RAM and the copy: one request, one event, and the PRB erased
    and flagged recomputed, because the header no longer names its context."""
    bench = BufferBench(dut, seed=64, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(64)
    job = Job(layers=2, mods=(1, 2), m=4, c=40, tag=64, seq=4, prb_count=273)
    bench.expected_parity = []
    requests = []
    prb_bits = bit_mask([27, 28])
    for number in range(5):
        hit = number in (1, 3)
        add_prb(bench, rng, job, number, 2, number % 2, number % 8, first_prb=number == 0,
                last_prb=number == 4, hits=[{1}] if hit else (), second_hit=hit)
        entry = bench.entries[-1]
        entry.flip = None
        entry.corrupt = [(1, 1 << 30, 0)] if hit else None
        entry.corrupt_redo = [(1, prb_bits, prb_bits)] if hit else None
        if hit:
            expect_untrusted(bench, job, number)
            for token in bench.expected_tokens:
                if token["prb"] == number:
                    token["prb_flags"]["recomputed"] = 1
            bench.expected_parity.append((job.tag, number))
            requests.append(expected_request(entry))
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0
    await bench.run(limit=40000)
    assert len(bench.flipped) == 4, f"{len(bench.flipped)} of 4 corruptions applied"
    assert bench.recomputes == requests, f"recompute requests {bench.recomputes} != {requests}"
    dut._log.info("2 PRBs repaired, renamed by the recomputed header, erased under their own name")
