"""Search front end on the state buffer, with header names checked against chan_oldest."""

import random

import cocotb

from tdm_model import Job
import tdm_words as tw
from test_header_flips import BufferBench, info_of, run_patterns
from test_search_fe import add_prb


def field_bits(layout, path):
    """Lowest bit and width of a field of a packed layout, given by its path of names."""
    shift = tw.width(layout)
    for item in layout:
        size = tw.width([item])
        shift -= size
        if item[0] != path[0]:
            continue
        if len(path) == 1:
            return shift, size
        low, size = field_bits(item[1], path[1:])
        return shift + low, size
    raise KeyError(path)


def header_masks(path, bits):
    """Masks by header word for the given bits of one header field."""
    low, size = field_bits(tw.STATE_HDR, path)
    masks = {}
    for bit in bits:
        assert bit < size, f"bit {bit} outside {path}"
        word, offset = divmod(low + bit, tw.SWORD_W)
        masks[word] = masks.get(word, 0) | (1 << offset)
    return masks


def same_flips(*fields):
    """The same flips in the RAM word and its copy, which pass parity in both and agree."""
    masks = {}
    for path, bits in fields:
        for word, mask in header_masks(path, bits).items():
            masks[word] = masks.get(word, 0) | mask
    return [(word, mask, mask) for word, mask in sorted(masks.items())]


def split_flips(path, ram_bits, copy_bits):
    """Flips of one field that differ between the RAM word and its copy."""
    ram = header_masks(path, ram_bits)
    copy = header_masks(path, copy_bits)
    assert ram.keys() == copy.keys(), "flips in more than one word"
    return [(word, ram[word], copy[word]) for word in ram]


def flag_flips(ram_fields, copy_fields):
    """Flips of single-bit fields in one header word, different in the RAM word and its copy."""
    ram = {}
    copy = {}
    for masks, fields in ((ram, ram_fields), (copy, copy_fields)):
        for path in fields:
            for word, mask in header_masks(path, (0,)).items():
                masks[word] = masks.get(word, 0) | mask
    assert len(set(ram) | set(copy)) == 1, "flips in more than one word"
    word = next(iter(set(ram) | set(copy)))
    return [(word, ram.get(word, 0), copy.get(word, 0))]


def read_flags(entry, store):
    """Header flags as the RAM word (store 1) or the copy (store 2) holds them after the flips."""
    words = dict(entry.words)
    for item in entry.corrupt:
        words[tw.SA_HDR + item[0]] ^= item[store] & ((1 << tw.SWORD_W) - 1)
    return info_of(words)["flags"]


def entry_flags(entry):
    return info_of(entry.words)["flags"]


SEQ = ("info", "job", "seq")
PRB = ("info", "prb")
LAYERS = ("info", "job", "layers")
MODS = ("info", "job", "mods")
ERASED = ("info", "flags", "erased")
RANK_DEF = ("info", "flags", "rank_def")
CAPPED = ("info", "flags", "capped")
NO_FLAGS = {"erased": 0, "rank_def": 0, "capped": 0, "recomputed": 0}


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_same_seq(dut):
    """Bits 0 and 1 of job.seq flipped alike in the RAM and the copy: the clean header does not
    name the oldest live channel entry, so the PRB is erased under the name of its first RE."""
    await run_patterns(dut, 80, [("seq bits 0 and 1 in the RAM and the copy",
                                  same_flips((SEQ, (0, 1))), "untrusted")])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_same_prb(dut):
    """Bits 0 and 1 of the PRB number flipped alike in the RAM and the copy."""
    await run_patterns(dut, 81, [("PRB bits 0 and 1 in the RAM and the copy",
                                  same_flips((PRB, (0, 1))), "untrusted")])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_same_seq_prb(dut):
    """Bits 0 and 1 of job.seq and of the PRB number flipped alike in the RAM and the copy."""
    await run_patterns(dut, 82, [("seq and PRB bits 0 and 1 in the RAM and the copy",
                                  same_flips((SEQ, (0, 1)), (PRB, (0, 1))), "untrusted")])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_same_seq_ended(dut):
    """Flips alike in the RAM and the copy turn job.seq into that of an ended job, which has no
    entry in the buffer. The header does not name the oldest live channel entry, so the entry
    is not popped as an ended job's, and the PRB is erased under its own name."""
    seed = 83
    ended_seq = (seed % 16) ^ 0b11
    bench = await run_patterns(dut, seed, [(f"seq bits 0 and 1 in the RAM and the copy, seq {ended_seq} ended",
                                            same_flips((SEQ, (0, 1))), "untrusted")],
                               ended=1 << ended_seq)
    assert not bench.order.entries, "a channel entry was never released"
    dut._log.info("seq %d ended, the PRB released by its own name and not popped", ended_seq)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_repaired_layers(dut):
    """One flip of job.layers in the RAM and two in the copy, which passes: the recompute
    request carries the job of the REs, not the flipped copy's."""
    await run_patterns(dut, 84, [("layers bit 0 in the RAM, bits 0 and 1 in the copy",
                                  split_flips(LAYERS, (0,), (0, 1)), "repaired")])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_repaired_mods(dut):
    """One flip of job.mods in the RAM and two in the copy, which passes: the recompute request
    carries the job of the REs, not the flipped copy's."""
    await run_patterns(dut, 85, [("mods bit 2 in the RAM, bits 2 and 3 in the copy",
                                  split_flips(MODS, (2,), (2, 3)), "repaired")])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_repaired_other_oldest(dut):
    """A repaired header while chan_oldest names the next PRB instead of this one. The bench
    drives chan_oldest wrong on purpose for this PRB only, standing for a channel buffer that
    lost the entry. No request is made, the PRB is erased and its entry released by its own
    name, and the next PRBs are exact."""
    await run_patterns(dut, 86, [("word 2 bit 5 in the RAM, chan_oldest naming the next PRB",
                                  [(2, 1 << 5, 0)], "untrusted")],
                       shown=lambda seq, prb: {"prb": prb + 1})


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_clean_no_oldest(dut):
    """A clean header while chan_oldest is not valid. The bench drives valid low on purpose
    for this PRB only, standing for a channel buffer that holds no live entry. The PRB is
    erased under the name of its first RE and released by that name, with one event."""
    await run_patterns(dut, 87, [("clean header, chan_oldest not valid", [], "untrusted")],
                       shown=lambda seq, prb: {"valid": 0})


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_repaired_no_oldest(dut):
    """A repaired header while chan_oldest is not valid, driven low on purpose for this PRB
    only. No request is made and the PRB is erased and released by its own name."""
    await run_patterns(dut, 88, [("word 0 bit 9 in the RAM, chan_oldest not valid",
                                  [(0, 1 << 9, 0)], "untrusted")],
                       shown=lambda seq, prb: {"valid": 0})


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_erased_repaired(dut):
    """An erased PRB with flags.erased flipped in the RAM, and flags.erased and flags.rank_def
    in the copy, which passes. chan_oldest.erased says that the PRB has no channel to recompute
    it from, so no request is sent and the PRB is erased with the erased flag alone."""
    bench = await run_patterns(dut, 89, [("erased in the RAM, erased and rank_def in the copy",
                                          flag_flips((ERASED,), (ERASED, RANK_DEF)), "untrusted")],
                               erased=True)
    entry = bench.entries_built[1]
    copy = read_flags(entry, 2)
    dut._log.info("copy reads flags %s, %d requests", copy, len(bench.recomputes))
    assert not copy["erased"] and copy["rank_def"] != entry_flags(entry)["rank_def"], \
        f"the copy does not hide the erased PRB: {copy}"
    assert not bench.recomputes, f"recompute requests {bench.recomputes}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_erased_cleared(dut):
    """An erased PRB with flags.erased and flags.rank_def flipped alike in the RAM and the
    copy, so the clean header says not erased. chan_oldest.erased loads every consumer erased
    and erases every RE, with no event and no request."""
    bench = await run_patterns(dut, 90, [("erased and rank_def in the RAM and the copy",
                                          same_flips((ERASED, (0,)), (RANK_DEF, (0,))), "clean")],
                               erased=True)
    entry = bench.entries_built[1]
    ram = read_flags(entry, 1)
    dut._log.info("header reads flags %s, PRB %d loaded erased everywhere", ram, entry.prb)
    assert not ram["erased"], f"the flips left flags.erased set: {ram}"
    assert not bench.recomputes, f"recompute requests {bench.recomputes}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_capped_repaired(dut):
    """A PRB that is not erased, with flags.capped flipped in the RAM, and flags.capped and
    flags.rank_def in the copy, which passes. The request carries no flag at all."""
    bench = await run_patterns(dut, 91, [("capped in the RAM, capped and rank_def in the copy",
                                          flag_flips((CAPPED,), (CAPPED, RANK_DEF)), "repaired")])
    entry = bench.entries_built[1]
    copy = read_flags(entry, 2)
    dut._log.info("copy reads flags %s, request carries %s", copy, bench.recomputes[0]["flags"])
    assert copy["capped"], f"the copy does not set flags.capped: {copy}"
    assert bench.recomputes[0]["flags"] == NO_FLAGS, f"request flags {bench.recomputes[0]['flags']}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_header_erased_cleared_after_recompute(dut):
    """An erased PRB repaired from the copy, with a corruption staged for its recomputed entry
    (flags.erased and flags.rank_def flipped alike in the RAM and the copy). chan_oldest.erased
    is set, so no recompute is requested, the staged corruption never applies, and every
    consumer must be loaded erased and every RE erased with the erased flag alone."""
    bench = BufferBench(dut, seed=92, watermark=0xFFFF)
    await bench.start()
    rng = random.Random(92)
    job = Job(layers=2, mods=(1, 2), m=4, c=40, tag=92, seq=12, prb_count=273)
    bench.expected_parity = []
    requests = []
    first_hit = flag_flips((ERASED,), (ERASED, RANK_DEF))
    cleared = same_flips((ERASED, (0,)), (RANK_DEF, (0,)))
    for number in range(3):
        hit = number == 1
        add_prb(bench, rng, job, number, 2, number % 2, number % 8, first_prb=number == 0,
                last_prb=number == 2, second_hit=hit, header_erased=hit)
        entry = bench.entries[-1]
        entry.flip = None
        entry.corrupt = first_hit if hit else None
        entry.corrupt_redo = cleared if hit else None
        if hit:
            flags = {**NO_FLAGS, "erased": 1}
            for token in bench.expected_tokens:
                if token["prb"] == number:
                    token["prb_flags"] = dict(flags)
            bench.expected_parity.append((job.tag, number))
    for token in bench.expected_tokens:
        token["flags"]["tightened"] = 0

    # Log the first load of PRB 1 with the requests and corruptions made before it
    check_load = bench.check_load
    logged = []

    def log_load(consumer, words, erase, bank, tag, recomputed=None):
        if tag == (job.seq << 9) | 1 and not logged:
            logged.append(consumer)
            dut._log.info("PRB 1 first loaded into %s with erase mark %d, after %d requests and "
                          "%d corruptions", consumer, erase, len(bench.recomputes),
                          len(bench.flipped))
        check_load(consumer, words, erase, bank, tag, recomputed)

    bench.check_load = log_load
    await bench.run(limit=40000)
    assert len(bench.flipped) == 1, f"{len(bench.flipped)} corruptions applied, expected 1"
    assert bench.recomputes == requests, f"recompute requests {bench.recomputes} != {requests}"
    dut._log.info("PRB 1 repaired, not recomputed, and loaded erased")
