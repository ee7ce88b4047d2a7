"""Bit layouts of the search tokens, side words, LLR words and state entries."""

import numpy as np

NUM_LEVELS = 16
MAX_M = 8
MAX_LAYERS = 8
SWORD_W = 36
HDR_WORDS_USED = 5

SA_HDR, SA_QH, SA_S, SA_QHRED, SA_SRED = 0, 16, 80, 88, 152
SA_R, SA_RRED, SA_T, SA_RCP_RED, SA_REG = 160, 224, 288, 352, 360

JOB = [
    ("seq", 4), ("tag", 8), ("first_prb", 9), ("prb_count", 9), ("layers", 4),
    ("mods", 2, 8), ("delta", 7), ("m", 4), ("c", 8), ("adaptive_en", 1), ("lll_en", 1),
    ("swap_cap", 8), ("llr_scale", 8),
]
RE_FLAGS = [
    ("first_of_prb", 1), ("last_of_prb", 1), ("first_of_job", 1), ("last_of_job", 1),
    ("erased", 1), ("no_state", 1), ("marker", 1), ("tightened", 1), ("watchdog", 1), ("bank", 1),
]
PRB_FLAGS = [("erased", 1), ("rank_def", 1), ("capped", 1), ("recomputed", 1)]
PRB_INFO = [
    ("job", JOB), ("prb", 9), ("chan_entry", 3), ("first_of_job", 1), ("last_of_job", 1),
    ("recompute", 1), ("flags", PRB_FLAGS),
]
CHAN_OLDEST = [("valid", 1), ("erased", 1), ("seq", 4), ("prb", 9), ("entry", 3)]
STATE_HDR = [("info", PRB_INFO), ("perm", 3, 8), ("gain_shift", 6), ("gain_mant", 23)]
TOKEN = [
    ("job", JOB), ("prb", 9), ("re_idx", 8), ("flags", RE_FLAGS), ("prb_flags", PRB_FLAGS),
    ("c_eff", 8), ("yred", 18, NUM_LEVELS), ("count", 4), ("metric", 32, MAX_M),
    ("sym", 10, MAX_M * NUM_LEVELS),
]
Y0 = [("y0", 18, 2 * MAX_LAYERS)]
LLR = [
    ("job", JOB), ("prb", 9), ("re_idx", 8), ("flags", RE_FLAGS), ("prb_flags", PRB_FLAGS),
    ("clipped", 1), ("clip_count", 8), ("llr", 8, 8 * MAX_LAYERS),
]
RE = [
    ("job", JOB), ("prb", 9), ("re_idx", 8), ("first_of_prb", 1), ("last_of_prb", 1),
    ("first_of_job", 1), ("last_of_job", 1), ("erased", 1), ("no_state", 1), ("marker", 1),
    ("y", 16, 16),
]


def width(layout):
    total = 0
    for item in layout:
        if isinstance(item[1], list):
            total += width(item[1])
        else:
            total += item[1] * (item[2] if len(item) > 2 else 1)
    return total


def pack(layout, values):
    """Pack a dict, most significant field first. Arrays are lists with index 0 at the LSB end."""
    word = 0
    for item in layout:
        name = item[0]
        value = values.get(name, 0)
        if isinstance(item[1], list):
            sub = item[1]
            word = (word << width(sub)) | (pack(sub, value) if isinstance(value, dict) else int(value))
            continue
        bits = item[1]
        count = item[2] if len(item) > 2 else 1
        if count > 1 and isinstance(value, int):
            value = [value] * count
        parts = list(value) if count > 1 else [value]
        if count > 1 and len(parts) < count:
            parts = parts + [0] * (count - len(parts))
        for part in reversed(parts):
            word = (word << bits) | (int(part) & ((1 << bits) - 1))
    return word


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unpack(layout, word, signed_fields=()):
    values = {}
    shift = width(layout)
    for item in layout:
        name = item[0]
        if isinstance(item[1], list):
            sub = item[1]
            shift -= width(sub)
            values[name] = unpack(sub, (word >> shift) & ((1 << width(sub)) - 1), signed_fields)
            continue
        bits = item[1]
        count = item[2] if len(item) > 2 else 1
        parts = []
        for _ in range(count):
            shift -= bits
            part = (word >> shift) & ((1 << bits) - 1)
            parts.append(signed(part, bits) if name in signed_fields else part)
        values[name] = list(reversed(parts)) if count > 1 else parts[0]
    return values


def job_fields(job):
    return {
        "seq": job.seq, "tag": job.tag, "first_prb": job.first_prb,
        "prb_count": job.prb_count, "layers": job.layers, "mods": list(job.mods),
        "delta": job.delta, "m": job.m, "c": job.c, "adaptive_en": job.adaptive_en,
        "lll_en": job.lll_en, "swap_cap": job.swap_cap, "llr_scale": job.llr_scale,
    }


def cval(pair):
    return ((int(pair[1]) & 0x3FFFF) << 18) | (int(pair[0]) & 0x3FFFF)


def cint(pair):
    return ((int(pair[1]) & 0xFF) << 8) | (int(pair[0]) & 0xFF)


def state_words(state, job, prb=0, chan_entry=0, first_of_job=0, last_of_job=0,
                recompute=0, flags=None):
    """Words of one state entry by offset, as tdm_lll writes them."""
    flags = dict(flags or {})
    flags.setdefault("erased", int(state.erased))
    flags.setdefault("rank_def", int(state.rank_def))
    flags.setdefault("capped", int(getattr(state, "prb_capped", 0)))
    flags.setdefault("recomputed", int(getattr(state, "recomputed", 0)))
    info = {"job": job_fields(job), "prb": prb, "chan_entry": chan_entry,
            "first_of_job": first_of_job, "last_of_job": last_of_job, "recompute": recompute,
            "flags": flags}
    header = pack(STATE_HDR, {"info": info, "perm": list(state.perm),
                              "gain_shift": state.gain[1], "gain_mant": state.gain[0]})
    words = {}
    for index in range(HDR_WORDS_USED):
        words[SA_HDR + index] = (header >> (SWORD_W * index)) & ((1 << SWORD_W) - 1)
    for j in range(MAX_LAYERS):
        for a in range(MAX_LAYERS):
            words[SA_QH + 8 * j + a] = cval(state.Qh[j, a])
            words[SA_QHRED + 8 * j + a] = cval(state.Qh_red[j, a])
            words[SA_R + 8 * j + a] = cval(state.R[j, a])
            words[SA_RRED + 8 * j + a] = cval(state.R_red[j, a])
            words[SA_T + 8 * j + a] = cint(state.T[j, a])
        words[SA_S + j] = cval(state.s[j])
        words[SA_SRED + j] = cval(state.s_red[j])
        mant, shift = state.rcp_red[j]
        words[SA_RCP_RED + j] = ((int(shift) & 0x7F) << 16) | (int(mant) & 0xFFFF)
        words[SA_REG + j] = int(state.reg[j]) & 0xFFFF
    return words


def llr_words(words):
    """The words tdm_llr keeps, in the order the loader sends them."""
    order = list(range(SA_HDR, SA_HDR + HDR_WORDS_USED))
    order += list(range(SA_R, SA_R + 64)) + list(range(SA_T, SA_T + 64))
    order += list(range(SA_REG, SA_REG + 8))
    return [(addr, words[addr]) for addr in order]


def token_word(job, prb, re_idx, flags, prb_flags=None, count=0, symbols=(), yred=None,
               metrics=None, c_eff=None):
    sym = [0] * (MAX_M * NUM_LEVELS)
    for n, candidate in enumerate(symbols):
        for level, value in enumerate(candidate):
            sym[n * NUM_LEVELS + level] = int(value)
    return pack(TOKEN, {
        "job": job_fields(job), "prb": prb, "re_idx": re_idx, "flags": flags,
        "prb_flags": prb_flags or {}, "c_eff": job.c if c_eff is None else c_eff,
        "yred": list(yred) if yred is not None else [0] * NUM_LEVELS, "count": count,
        "metric": list(metrics) if metrics is not None else [0] * MAX_M, "sym": sym,
    })


def y0_word(y0):
    parts = []
    for j in range(MAX_LAYERS):
        parts += [int(y0[j][0]), int(y0[j][1])]
    return pack(Y0, {"y0": parts})


def llr_fields(word):
    values = unpack(LLR, word)
    values["llr"] = [signed(byte, 8) for byte in values["llr"]]
    return values
