# Bit-true detector
from dataclasses import dataclass, field

import numpy as np

from . import constellation as con
from .fixed import rnd, sat, usat, rsqrt, rsqrt_full, cmul, cmulc
from .job import Config, Job

NUM_ANT = 8
MAX_LAYERS = 8
NUM_LEVELS = 16
VAL_W = 18
SYM_W = 10
MET_W = 32
NFLOOR = 1 << 10
KEY_LIMIT = 1 << 62
RECOMPUTE_CAP = 16
DIFF_W = 27


@dataclass
class QrState:
    layers: int
    perm: list
    R: np.ndarray
    rcp: list
    Qh: np.ndarray
    s: np.ndarray
    reg: list
    gain: tuple
    rank_def: int = 0
    erased: int = 0


@dataclass
class PrbState(QrState):
    R_red: np.ndarray = None
    Qh_red: np.ndarray = None
    s_red: np.ndarray = None
    T: np.ndarray = None
    T_inv: np.ndarray = None
    rcp_red: list = None
    swaps: int = 0
    capped: int = 0
    overflow: int = 0
    recomputed: int = 0
    W_work: list = None

    @property
    def prb_capped(self):
        return int(self.capped or self.overflow)


@dataclass
class SearchResult:
    count: int
    metrics: list
    symbols: list
    watchdog: bool
    loads: list


@dataclass
class LlrResult:
    llr: list
    byte_count: int
    clip_count: int
    clipped: bool
    best: int = 0


def _complex_pairs(values, shape):
    array = np.asarray(values)
    if np.iscomplexobj(array):
        array = np.stack([array.real, array.imag], axis=-1)
    array = np.asarray(np.rint(array) if array.dtype.kind == "f" else array, dtype=np.int64)
    if array.shape != shape:
        raise ValueError(f"expected shape {shape}, got {array.shape}")
    return array


def zero_state(layers, erased=1):
    zeros8 = np.zeros((MAX_LAYERS, MAX_LAYERS, 2), dtype=np.int64)
    return QrState(layers=layers, perm=[0] * MAX_LAYERS, R=zeros8.copy(),
                   rcp=[(0, 0)] * MAX_LAYERS, Qh=zeros8.copy(),
                   s=np.zeros((MAX_LAYERS, 2), dtype=np.int64), reg=[0] * MAX_LAYERS,
                   gain=(0, 0), rank_def=0, erased=erased)


def qr(H, nvar, job, erased=False):
    layers = job.layers
    if erased:
        return zero_state(layers)
    H = _complex_pairs(H, (NUM_ANT, MAX_LAYERS, 2))
    nvar = int(nvar)
    scale = [con.SCALE_Q16[job.mods[layer]] for layer in range(layers)]
    rows = NUM_ANT + layers

    # scale columns and extend
    A = [[(0, 0)] * layers for _ in range(rows)]
    for a in range(NUM_ANT):
        for layer in range(layers):
            A[a][layer] = (sat(rnd(int(H[a, layer, 0]) * scale[layer], 14), VAL_W),
                           sat(rnd(int(H[a, layer, 1]) * scale[layer], 14), VAL_W))
    if nvar == 0:
        sig = 0
    else:
        mant, k = rsqrt(nvar)
        sig = rnd(nvar * mant, 10 + k)
    for i in range(layers):
        A[NUM_ANT + i][i] = (sat(rnd(sig * scale[i], 16), VAL_W), 0)

    # sorted modified Gram-Schmidt
    remaining = list(range(layers))
    perm = []
    diag = []
    rcp = []
    q_rows = []
    off_diag = {}
    rank_def = 0
    for k in range(layers):
        norms = {col: sum(A[row][col][0] ** 2 + A[row][col][1] ** 2 for row in range(rows))
                 for col in remaining}
        pivot = min(remaining, key=lambda col: (norms[col], col))
        perm.append(pivot)
        remaining.remove(pivot)
        norm = norms[pivot]
        if norm < NFLOOR:
            rank_def = 1
            norm = NFLOOR
        mant, e, xn = rsqrt_full(norm)
        diag.append(sat(rnd(xn * mant, 31 - e), VAL_W))
        rcp.append((mant, e - 14))
        q = [(sat(rnd(A[row][pivot][0] * mant, e - 1), VAL_W),
              sat(rnd(A[row][pivot][1] * mant, e - 1), VAL_W)) for row in range(rows)]
        q_rows.append(q)
        for col in remaining:
            acc_re = 0
            acc_im = 0
            for row in range(rows):
                prod = cmulc(q[row], A[row][col])
                acc_re += prod[0]
                acc_im += prod[1]
            off_diag[(k, col)] = (sat(rnd(acc_re, 18), VAL_W), sat(rnd(acc_im, 18), VAL_W))

            # remove the projection with two more fraction bits than the stored R
            r = (rnd(acc_re, 16), rnd(acc_im, 16))
            for row in range(rows):
                prod = cmul(q[row], r)
                A[row][col] = (sat(A[row][col][0] - rnd(prod[0], 16), VAL_W),
                               sat(A[row][col][1] - rnd(prod[1], 16), VAL_W))

    # place R by sorted position
    position = {layer: k for k, layer in enumerate(perm)}
    R = np.zeros((MAX_LAYERS, MAX_LAYERS, 2), dtype=np.int64)
    for k in range(layers):
        R[k, k] = (diag[k], 0)
    for (k, col), r in off_diag.items():
        R[k, position[col]] = r
    Qh = np.zeros((MAX_LAYERS, NUM_ANT, 2), dtype=np.int64)
    for k in range(layers):
        for a in range(NUM_ANT):
            Qh[k, a] = (q_rows[k][a][0], -q_rows[k][a][1])

    # shift vector, regularization and gain
    s = np.zeros((MAX_LAYERS, 2), dtype=np.int64)
    for k in range(layers):
        s[k, 0] = sat(int(np.sum(R[k, k:, 0] - R[k, k:, 1])), VAL_W)
        s[k, 1] = sat(int(np.sum(R[k, k:, 0] + R[k, k:, 1])), VAL_W)
    reg = [0] * MAX_LAYERS
    for k in range(layers):
        reg[k] = rnd(nvar * con.SCALE_SQ_Q16[job.mods[perm[k]]], 16)
    mant, e = rsqrt(max(nvar, 1))
    gsq = rnd(mant * mant, 15)
    gain = (gsq * job.llr_scale, 19 + 2 * e)

    return QrState(layers=layers, perm=perm + [0] * (MAX_LAYERS - layers), R=R,
                   rcp=rcp + [(0, 0)] * (MAX_LAYERS - layers), Qh=Qh, s=s, reg=reg,
                   gain=gain, rank_def=rank_def, erased=0)


def lll(qr_state, job, recomputed=False):
    fields = {name: getattr(qr_state, name) for name in QrState.__dataclass_fields__}
    state = PrbState(**fields)
    identity = np.zeros((MAX_LAYERS, MAX_LAYERS, 2), dtype=np.int64)
    for k in range(qr_state.layers):
        identity[k, k, 0] = 1
    state.T = identity
    state.T_inv = identity.copy()
    state.R_red = qr_state.R.copy()
    state.Qh_red = qr_state.Qh.copy()
    state.s_red = qr_state.s.copy()
    state.rcp_red = list(qr_state.rcp)
    if job.lll_en and not qr_state.erased:
        from .reduction import reduce_state
        cap = min(job.swap_cap, RECOMPUTE_CAP) if recomputed else job.swap_cap
        reduce_state(state, job, cap)
    state.recomputed = int(recomputed)
    return state


def prepare(H, nvar, job, erased=False, recomputed=False):
    return lll(qr(H, nvar, job, erased=erased), job, recomputed)


# Front end

def frontend_batch(state, y):
    y = np.asarray(y, dtype=np.int64)
    count = y.shape[0]
    layers = state.layers

    def rotate(Qh, s):
        prod_re = np.einsum("ja,na->nj", Qh[:, :, 0], y[:, :, 0]) - \
            np.einsum("ja,na->nj", Qh[:, :, 1], y[:, :, 1])
        prod_im = np.einsum("ja,na->nj", Qh[:, :, 0], y[:, :, 1]) + \
            np.einsum("ja,na->nj", Qh[:, :, 1], y[:, :, 0])
        out = np.zeros((count, MAX_LAYERS, 2), dtype=np.int64)
        out[:, :, 0] = sat(rnd(prod_re - s[None, :, 0] * (1 << 16), 17), VAL_W)
        out[:, :, 1] = sat(rnd(prod_im - s[None, :, 1] * (1 << 16), 17), VAL_W)
        out[:, layers:, :] = 0
        return out

    y0 = rotate(state.Qh, state.s)
    y_red = rotate(state.Qh_red, state.s_red).reshape(count, NUM_LEVELS)
    return y0, y_red


def frontend(state, y):
    y = _complex_pairs(y, (NUM_ANT, 2))
    y0, y_red = frontend_batch(state, y[None])
    return y0[0], y_red[0]


# Search

def real_row(state, level):
    j = level >> 1
    row = np.zeros(NUM_LEVELS, dtype=np.int64)
    for k in range(level + 1, 2 * state.layers):
        z = state.R_red[j, k >> 1]
        if level % 2 == 0:
            row[k] = z[0] if k % 2 == 0 else -z[1]
        else:
            row[k] = z[1] if k % 2 == 0 else z[0]
    return row


def child_offsets(count):
    offsets = np.zeros(count, dtype=np.int64)
    for t in range(1, count):
        offsets[t] = (t + 1) // 2 if t % 2 else -(t // 2)
    return offsets


def stage_batch(level, metrics, symbols, y_red, state, job, c_eff, watchdog_limit):
    # metrics (N, S), symbols (N, S, 16), y_red (N, 16), c_eff (N,)
    count, survivors = metrics.shape
    layers = state.layers
    top = level == 2 * layers - 1
    j = level >> 1
    r = int(state.R_red[j, j, 0])
    mant, shift = state.rcp_red[j]
    row = real_row(state, level)

    # centre per survivor
    b = sat(y_red[:, level, None] - np.einsum("k,nsk->ns", row, symbols), 20)
    cen = sat(rnd(b * mant, 19 + shift), 18)
    x0 = (cen + (1 << 7)) >> 8
    direction = np.where(cen - x0 * 256 >= 0, 1, -1)

    # child counts
    if top:
        width = job.m
        children = np.full((count, survivors), job.m, dtype=np.int64)
    else:
        width = job.children_max
        children = np.full((count, survivors), width, dtype=np.int64)
        if job.adaptive_en:
            best = metrics[:, :1]
            lhs = 16 * 2 * layers * metrics
            factor = (level + 2) * np.asarray(c_eff, dtype=np.int64).reshape(count, 1) * best
            exceeded = np.zeros_like(children)
            for k in range(1, width):
                exceeded += lhs > k * factor
            children = width - exceeded

    # Schnorr-Euchner children, rank-major order
    offsets = child_offsets(width)
    x = sat(x0[:, None, :] + direction[:, None, :] * offsets[None, :, None], SYM_W)
    e = sat(b[:, None, :] - r * x, 20)
    metric = usat(metrics[:, None, :] + ((e * e) >> 4), MET_W)
    valid = np.arange(width)[None, :, None] < children[:, None, :]
    valid = valid.reshape(count, -1)
    position = np.cumsum(valid, axis=1) - 1
    batches = max(1, int(watchdog_limit))
    evaluated = valid & (position < 8 * batches)
    fired = valid.sum(axis=1) > 8 * batches
    loads = valid.sum(axis=1)

    # keep the M best by {metric, position}
    key = np.where(evaluated, metric.reshape(count, -1) * 64 + position, KEY_LIMIT)
    keep = min(job.m, width * survivors)
    order = np.argsort(key, axis=1, kind="stable")[:, :keep]
    kept = np.minimum(evaluated.sum(axis=1), job.m)
    if np.any(kept < keep):
        raise AssertionError("stage kept fewer candidates than M")
    parent = order % survivors
    rank = order // survivors
    rows = np.arange(count)[:, None]
    out_metrics = metric.reshape(count, -1)[rows, order]
    out_symbols = symbols[rows, parent].copy()
    out_symbols[:, :, level] = x[rows, rank, parent]
    return out_metrics, out_symbols, fired, loads


def search_batch(state, y_red, job, c_eff, watchdog_limit):
    y_red = np.asarray(y_red, dtype=np.int64)
    count = y_red.shape[0]
    c_eff = np.broadcast_to(np.asarray(c_eff, dtype=np.int64), (count,))
    metrics = np.zeros((count, 1), dtype=np.int64)
    symbols = np.zeros((count, 1, NUM_LEVELS), dtype=np.int64)
    fired = np.zeros(count, dtype=bool)
    loads = np.zeros((count, NUM_LEVELS), dtype=np.int64)
    for level in range(2 * state.layers - 1, -1, -1):
        metrics, symbols, stage_fired, loads[:, level] = stage_batch(
            level, metrics, symbols, y_red, state, job, c_eff, watchdog_limit)
        fired |= stage_fired
    return metrics, symbols, fired, loads


def stage(level, survivors, y_red, state, job, c_eff, watchdog_limit):
    if level >= 2 * state.layers:
        return list(survivors), False

    # the top used level starts from the root whatever the token carries
    if level == 2 * state.layers - 1:
        survivors = [(0, (0,) * NUM_LEVELS)]
    metrics = np.array([[metric for metric, _ in survivors]], dtype=np.int64)
    symbols = np.array([[list(sym) for _, sym in survivors]], dtype=np.int64)
    y_red = np.asarray(y_red, dtype=np.int64).reshape(1, NUM_LEVELS)
    out_metrics, out_symbols, fired, _ = stage_batch(
        level, metrics, symbols, y_red, state, job, np.array([c_eff]), watchdog_limit)
    result = [(int(m), tuple(int(v) for v in sym)) for m, sym in zip(out_metrics[0], out_symbols[0])]
    return result, bool(fired[0])


def search(state, y_red, job, c_eff, watchdog_limit):
    y_red = np.asarray(y_red, dtype=np.int64).reshape(1, NUM_LEVELS)
    metrics, symbols, fired, loads = search_batch(state, y_red, job, np.array([c_eff]),
                                                  watchdog_limit)
    return SearchResult(count=metrics.shape[1], metrics=[int(m) for m in metrics[0]],
                        symbols=[tuple(int(v) for v in sym) for sym in symbols[0]],
                        watchdog=bool(fired[0]), loads=[int(v) for v in loads[0]])


# LLRs

def llr_batch(state, y0, symbols, job, llr_clip):
    # y0 (N, 8, 2), symbols (N, S, 16) in key order
    count, size = symbols.shape[:2]
    layers = state.layers
    v = symbols.reshape(count, size, MAX_LAYERS, 2)[:, :, :layers]
    T = state.T[:layers, :layers]

    # back-mapping and clipping
    u_re = np.einsum("jk,nsk->nsj", T[:, :, 0], v[..., 0]) - np.einsum("jk,nsk->nsj", T[:, :, 1], v[..., 1])
    u_im = np.einsum("jk,nsk->nsj", T[:, :, 0], v[..., 1]) + np.einsum("jk,nsk->nsj", T[:, :, 1], v[..., 0])
    half = np.array([job.pam(state.perm[j]) // 2 for j in range(layers)], dtype=np.int64)
    clipped_re = np.clip(u_re, -half, half - 1)
    clipped_im = np.clip(u_im, -half, half - 1)
    clip_count = (clipped_re != u_re).sum(axis=(1, 2)) + (clipped_im != u_im).sum(axis=(1, 2))
    s_re = 2 * clipped_re + 1
    s_im = 2 * clipped_im + 1

    # exact metric on R
    R = state.R[:layers, :layers]
    ru_re = np.einsum("jk,nsk->nsj", R[:, :, 0], clipped_re) - np.einsum("jk,nsk->nsj", R[:, :, 1], clipped_im)
    ru_im = np.einsum("jk,nsk->nsj", R[:, :, 0], clipped_im) + np.einsum("jk,nsk->nsj", R[:, :, 1], clipped_re)
    e_re = sat(y0[:, None, :layers, 0] - ru_re, 20)
    e_im = sat(y0[:, None, :layers, 1] - ru_im, 20)
    reg = np.array(state.reg[:layers], dtype=np.int64)
    d = (((e_re * e_re) >> 4) + ((e_im * e_im) >> 4)).sum(axis=2) - \
        (reg * (s_re * s_re + s_im * s_im)).sum(axis=2)
    best = np.argmin(d, axis=1)
    rows = np.arange(count)
    d_best = d[rows, best]

    # bits by original layer
    position = {state.perm[j]: j for j in range(layers)}
    bit_columns = []
    for layer in range(layers):
        j = position[layer]
        sym = np.stack([s_re[:, :, j], s_im[:, :, j]], axis=-1)
        bit_columns.append(con.demap_symbols(sym, job.mods[layer]))
    bits = np.concatenate(bit_columns, axis=2)
    beta = bits[rows, best]
    differs = bits != beta[:, None, :]
    d_other = np.where(differs, d[:, :, None], np.iinfo(np.int64).max).min(axis=1)
    missing = ~differs.any(axis=1)

    # magnitude with gain
    mant, shift = state.gain
    diff = usat(np.where(missing, 0, d_other - d_best[:, None]), DIFF_W)
    magnitude = np.minimum(llr_clip, np.maximum(1, rnd(diff * mant, shift)))
    magnitude = np.where(missing, llr_clip, magnitude)
    llr = np.where(beta == 0, magnitude, -magnitude)
    out = np.zeros((count, 8 * MAX_LAYERS), dtype=np.int64)
    out[:, :bits.shape[2]] = llr
    return out, clip_count, best


def llr(state, y0, final_list, job, llr_clip):
    y0 = _complex_pairs(y0, (MAX_LAYERS, 2))
    if isinstance(final_list, SearchResult):
        symbols = final_list.symbols
    else:
        symbols = [sym for _, sym in final_list]
    symbols = np.array([symbols], dtype=np.int64)
    out, clip_count, best = llr_batch(state, y0[None], symbols, job, llr_clip)
    return LlrResult(llr=[int(v) for v in out[0]], byte_count=job.bits,
                     clip_count=int(clip_count[0]), clipped=bool(clip_count[0]),
                     best=int(best[0]))


# Whole RE

@dataclass
class ReResult:
    llr: list
    byte_count: int
    erased: bool = False
    tightened: bool = False
    watchdog: bool = False
    clipped: bool = False
    clip_count: int = 0


def c_effective(job, cfg, tightened):
    return job.c >> cfg.tight_shift if tightened else job.c


def detect_batch(state, y, job, cfg=None, tightened=None):
    cfg = cfg or Config()
    y = np.asarray(y, dtype=np.int64)
    count = y.shape[0]
    if tightened is None:
        tightened = np.zeros(count, dtype=bool)
    tightened = np.asarray(tightened, dtype=bool)
    c_eff = np.where(tightened, job.c >> cfg.tight_shift, job.c)
    y0, y_red = frontend_batch(state, y)
    _, symbols, fired, loads = search_batch(state, y_red, job, c_eff, cfg.watchdog_limit)
    out, clip_count, _ = llr_batch(state, y0, symbols, job, cfg.llr_clip)
    return out, fired, clip_count, loads


def detect_re(state, y, job, cfg=None, tightened=False, erased=False):
    cfg = cfg or Config()
    if erased or state.erased:
        return ReResult(llr=[0] * 64, byte_count=job.bits, erased=True, tightened=tightened)
    y = _complex_pairs(y, (NUM_ANT, 2))
    out, fired, clip_count, _ = detect_batch(state, y[None], job, cfg, np.array([tightened]))
    return ReResult(llr=[int(v) for v in out[0]], byte_count=job.bits, tightened=bool(tightened),
                    watchdog=bool(fired[0]), clipped=bool(clip_count[0]),
                    clip_count=int(clip_count[0]))
