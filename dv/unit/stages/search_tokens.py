"""Search token layout, bank words and expected tokens from the bit-true model."""

import copy

import numpy as np

from tdm_model import bittrue as bt

NUM_LEVELS = 16
MAX_M = 8
SA_RRED = 224
SA_RCP_RED = 352

JOB_FIELDS = [
    ("seq", 4), ("tag", 8), ("first_prb", 9), ("prb_count", 9), ("layers", 4),
    ("mods", 2, 8), ("delta", 7), ("m", 4), ("c", 8), ("adaptive_en", 1), ("lll_en", 1),
    ("swap_cap", 8), ("llr_scale", 8),
]
# Job fields that the pipeline does not keep, so they leave as zero
DROPPED_JOB_FIELDS = ("first_prb", "prb_count", "delta", "c", "lll_en", "swap_cap", "llr_scale")
FLAG_FIELDS = [
    ("first_of_prb", 1), ("last_of_prb", 1), ("first_of_job", 1), ("last_of_job", 1),
    ("erased", 1), ("no_state", 1), ("marker", 1), ("tightened", 1), ("watchdog", 1), ("bank", 1),
]
FLAG_WIDTH = len(FLAG_FIELDS)
TOKEN_WIDTH = 1954


def _fields_width(fields):
    return sum(width * (item[2] if len(item) > 2 else 1) for item in fields
               for width in [item[1]])


def _pack_fields(fields, values):
    word = 0
    for item in fields:
        name, width = item[0], item[1]
        count = item[2] if len(item) > 2 else 1
        value = values[name]
        parts = list(value) if count > 1 else [value]
        for part in reversed(parts):
            word = (word << width) | (int(part) & ((1 << width) - 1))
    return word


def _unpack_fields(fields, word):
    values = {}
    shift = _fields_width(fields)
    for item in fields:
        name, width = item[0], item[1]
        count = item[2] if len(item) > 2 else 1
        parts = []
        for _ in range(count):
            shift -= width
            parts.append((word >> shift) & ((1 << width) - 1))
        values[name] = list(reversed(parts)) if count > 1 else parts[0]
    return values


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def pack_token(token):
    """Pack a token dictionary into the integer of tdm_tok_t."""
    word = _pack_fields(JOB_FIELDS, token["job"])
    word = (word << 9) | token["prb"]
    word = (word << 8) | token["re_idx"]
    word = (word << FLAG_WIDTH) | _pack_fields(FLAG_FIELDS, token["flags"])
    word = (word << 4) | token["prb_flags"]
    word = (word << 8) | token["c_eff"]
    for level in reversed(range(NUM_LEVELS)):
        word = (word << 18) | (token["yred"][level] & 0x3FFFF)
    word = (word << 4) | token["count"]
    for entry in reversed(range(MAX_M)):
        word = (word << 32) | token["metric"][entry]
    for entry in reversed(range(MAX_M)):
        for level in reversed(range(NUM_LEVELS)):
            word = (word << 10) | (token["sym"][entry][level] & 0x3FF)
    return word


def unpack_token(word):
    """Split the integer of tdm_tok_t into a token dictionary."""
    token = {}
    sym = [[0] * NUM_LEVELS for _ in range(MAX_M)]
    for entry in range(MAX_M):
        for level in range(NUM_LEVELS):
            sym[entry][level] = _signed(word & 0x3FF, 10)
            word >>= 10
    metric = []
    for entry in range(MAX_M):
        metric.append(word & 0xFFFFFFFF)
        word >>= 32
    token["count"] = word & 0xF
    word >>= 4
    yred = []
    for level in range(NUM_LEVELS):
        yred.append(_signed(word & 0x3FFFF, 18))
        word >>= 18
    token["c_eff"] = word & 0xFF
    word >>= 8
    token["prb_flags"] = word & 0xF
    word >>= 4
    token["flags"] = _unpack_fields(FLAG_FIELDS, word & ((1 << FLAG_WIDTH) - 1))
    word >>= FLAG_WIDTH
    token["re_idx"] = word & 0xFF
    word >>= 8
    token["prb"] = word & 0x1FF
    word >>= 9
    token["job"] = _unpack_fields(JOB_FIELDS, word)
    token["yred"] = yred
    token["metric"] = metric
    token["sym"] = sym
    return token


def new_token(job, prb, re_idx, bank, yred=None, c_eff=None, **flags):
    """Token of one RE as the front end would send it, list empty."""
    flag_values = {name: 0 for name, _ in FLAG_FIELDS}
    flag_values.update(flags)
    flag_values["bank"] = bank
    return {
        "job": {
            "seq": job.seq, "tag": job.tag, "first_prb": job.first_prb,
            "prb_count": job.prb_count, "layers": job.layers, "mods": list(job.mods),
            "delta": job.delta, "m": job.m, "c": job.c, "adaptive_en": job.adaptive_en,
            "lll_en": job.lll_en, "swap_cap": job.swap_cap, "llr_scale": job.llr_scale,
        },
        "prb": prb,
        "re_idx": re_idx,
        "flags": flag_values,
        "prb_flags": 0,
        "c_eff": job.c if c_eff is None else c_eff,
        "yred": [int(v) for v in (yred if yred is not None else [0] * NUM_LEVELS)],
        "count": 0,
        "metric": [0] * MAX_M,
        "sym": [[0] * NUM_LEVELS for _ in range(MAX_M)],
    }


def bank_words(state, level):
    """Loader words of one stage: R_red row j and rcp_red[j]."""
    row = level >> 1
    words = []
    for column in range(8):
        re, im = (int(v) for v in state.R_red[row, column])
        words.append((SA_RRED + 8 * row + column, ((im & 0x3FFFF) << 18) | (re & 0x3FFFF)))
    mant, shift = state.rcp_red[row]
    words.append((SA_RCP_RED + row, ((int(shift) & 0x7F) << 16) | (int(mant) & 0xFFFF)))
    return words


def expected_token(token, state, job, watchdog_limit, bank_erased=False):
    """Output token of the whole search for one input token, and the stage loads."""
    expected = copy.deepcopy(token)
    flags = token["flags"]
    for field in DROPPED_JOB_FIELDS:
        expected["job"][field] = 0

    # Each stage drops the targets of its own level and above, so none leave the last one
    expected["yred"] = [0] * NUM_LEVELS
    if flags["erased"] or flags["marker"]:
        return expected, None
    if bank_erased:
        expected["flags"]["erased"] = 1
        return expected, None
    if job.layers == 0:
        return expected, None
    result = bt.search(state, token["yred"], job, token["c_eff"], watchdog_limit)
    expected["count"] = result.count
    expected["metric"] = result.metrics + [0] * (MAX_M - result.count)
    expected["sym"] = [list(sym) for sym in result.symbols]
    expected["sym"] += [[0] * NUM_LEVELS for _ in range(MAX_M - result.count)]
    expected["flags"]["watchdog"] = int(flags["watchdog"] or result.watchdog)
    return expected, result.loads


def check_list(token, m_limit):
    """Checks that hold whatever the model says: count, order, metric range."""
    count = token["count"]
    assert count <= m_limit, f"count {count} above M {m_limit}"
    metrics = token["metric"][:count]
    assert metrics == sorted(metrics), f"metrics out of order: {metrics}"
    for entry in range(count, MAX_M):
        assert token["metric"][entry] == 0 and not any(token["sym"][entry]), \
            f"entry {entry} past the count is not zero"


def random_state(rng, job, ebn0_db):
    """PRB state of a random Rayleigh channel, prepared by the bit-true model."""
    from tdm_model import stimulus

    H = stimulus.rayleigh_channel(rng, job.layers)
    case = stimulus.transmit(rng, H, job, ebn0_db, 1)
    return bt.prepare(case.H_q, case.nvar_q, job), H


def received(rng, state, H, job, ebn0_db, count):
    """Reduced targets y_red of count random REs on the channel H."""
    from tdm_model import stimulus

    case = stimulus.transmit(rng, H, job, ebn0_db, count)
    _, y_red = bt.frontend_batch(state, case.y_q)
    return [list(np.asarray(row, dtype=np.int64)) for row in y_red]


def saturation_hits(state, yred, job, c_eff, watchdog_limit):
    """Saturations and clamps met by one RE in the model's search, by name.

    The values before each saturation are formed again here from the numerics, and the
    survivors of every level come from the model itself.
    """
    from tdm_model.fixed import rnd

    hits = {}

    def count(name, flags):
        hits[name] = hits.get(name, 0) + int(np.count_nonzero(flags))

    yred = np.asarray(yred, dtype=np.int64).reshape(1, NUM_LEVELS)
    metrics = np.zeros((1, 1), dtype=np.int64)
    symbols = np.zeros((1, 1, NUM_LEVELS), dtype=np.int64)
    for level in range(2 * state.layers - 1, -1, -1):
        j = level >> 1
        r = int(state.R_red[j, j, 0])
        mant, shift = (int(v) for v in state.rcp_red[j])
        row = bt.real_row(state, level)

        # Centre, its shift clamps and the nearest integer
        b = yred[:, level, None] - np.einsum("k,nsk->ns", row, symbols)
        count("b_high", b > (1 << 19) - 1)
        count("b_low", b < -(1 << 19))
        b = np.clip(b, -(1 << 19), (1 << 19) - 1)
        amount = 19 + shift
        count("shift_left_clamp", np.full(b.shape, amount < -18))
        count("shift_right_clamp", np.full(b.shape, amount > 38))
        cen = rnd(b * mant, amount)
        count("centre_high", cen > (1 << 17) - 1)
        count("centre_low", cen < -(1 << 17))
        cen = np.clip(cen, -(1 << 17), (1 << 17) - 1)
        x0 = (cen + (1 << 7)) >> 8
        direction = np.where(cen - x0 * 256 >= 0, 1, -1)

        # Children that the stage evaluates, and their symbols, errors and metrics
        width = job.m if level == 2 * state.layers - 1 else job.children_max
        offsets = bt.child_offsets(width)
        x = x0[:, None, :] + direction[:, None, :] * offsets[None, :, None]
        count("symbol_high", x > (1 << 9) - 1)
        count("symbol_low", x < -(1 << 9))
        x = np.clip(x, -(1 << 9), (1 << 9) - 1)
        e = b[:, None, :] - r * x
        count("error_high", e > (1 << 19) - 1)
        count("error_low", e < -(1 << 19))
        e = np.clip(e, -(1 << 19), (1 << 19) - 1)
        count("metric_high", metrics[:, None, :] + ((e * e) >> 4) > (1 << 32) - 1)

        metrics, symbols, _, _ = bt.stage_batch(level, metrics, symbols, yred, state, job,
                                                np.array([c_eff]), watchdog_limit)
    return hits
