"""Bit layouts of the shared package structs, most significant field first."""

JOB = [
    ("seq", 4), ("tag", 8), ("first_prb", 9), ("prb_count", 9), ("layers", 4),
    ("mods", 16), ("delta", 7), ("m", 4), ("c", 8), ("adaptive_en", 1), ("lll_en", 1),
    ("swap_cap", 8), ("llr_scale", 8),
]

RECORD = [
    ("tag", 8), ("status", 2), ("re_count", 16), ("erased_count", 16), ("clip_count", 24),
    ("capped_prbs", 9), ("recomputed_prbs", 9), ("rank_def_prbs", 9), ("erased_prbs", 9),
]

CFG = [
    ("watchdog_limit", 4), ("re_interval", 16), ("watermark", 16), ("tight_shift", 3),
    ("llr_clip", 7),
]

RE_FLAGS = [
    ("first_of_prb", 1), ("last_of_prb", 1), ("first_of_job", 1), ("last_of_job", 1),
    ("erased", 1), ("no_state", 1), ("marker", 1), ("tightened", 1), ("watchdog", 1), ("bank", 1),
]

PRB_FLAGS = [("prb_erased", 1), ("rank_def", 1), ("capped", 1), ("recomputed", 1)]

STATUS_OK = 0
STATUS_FLAGGED = 1
STATUS_ABORTED = 2


def width(layout):
    return sum(bits for _, bits in layout)


def pack(layout, values):
    """Pack a dict into an integer; missing fields are zero."""
    word = 0
    for name, bits in layout:
        value = values.get(name, 0)
        assert 0 <= value < (1 << bits), f"{name}={value} does not fit {bits} bits"
        word = (word << bits) | value
    return word


def unpack(layout, word):
    values = {}
    for name, bits in reversed(layout):
        values[name] = word & ((1 << bits) - 1)
        word >>= bits
    return values


# LLR token: job, prb, re_idx, RE flags, PRB flags, clipped, clip_count, 64 LLR bytes
LLR_HEAD = [("job", width(JOB)), ("prb", 9), ("re_idx", 8), ("flags", width(RE_FLAGS)),
            ("prb_flags", width(PRB_FLAGS)), ("clipped", 1), ("clip_count", 8)]
LLR_BYTES = 64


def pack_llr(job, prb, re_idx, flags, prb_flags, clipped, clip_count, llr_bytes):
    head = pack(LLR_HEAD, {
        "job": pack(JOB, job),
        "prb": prb,
        "re_idx": re_idx,
        "flags": pack(RE_FLAGS, flags),
        "prb_flags": pack(PRB_FLAGS, prb_flags),
        "clipped": clipped,
        "clip_count": clip_count,
    })
    body = 0
    for index, byte in enumerate(llr_bytes):
        body |= (byte & 0xFF) << (8 * index)
    return (head << (8 * LLR_BYTES)) | body
