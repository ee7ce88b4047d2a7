# Floating-point detector and QRM-MLD baseline
from dataclasses import dataclass

import numpy as np

from . import constellation as con


@dataclass
class FloatState:
    layers: int
    perm: list
    R: np.ndarray
    Qh: np.ndarray
    R_red: np.ndarray
    G: np.ndarray
    T: np.ndarray
    swaps: int
    capped: bool
    nvar: float
    rank_def: bool


def _round_half_up(x):
    return np.floor(x + 0.5)


def sorted_qr(A, floor=2.0 ** -18):
    # MGS picking the remaining column of smallest norm, ties to the lowest index
    A = np.array(A, dtype=complex)
    rows, cols = A.shape
    remaining = list(range(cols))
    perm = []
    R = np.zeros((cols, cols), dtype=complex)
    Q = np.zeros((rows, cols), dtype=complex)
    off = {}
    rank_def = False
    for k in range(cols):
        norms = {col: float(np.sum(np.abs(A[:, col]) ** 2)) for col in remaining}
        pivot = min(remaining, key=lambda col: (norms[col], col))
        perm.append(pivot)
        remaining.remove(pivot)
        norm = norms[pivot]
        if norm < floor:
            rank_def = True
            norm = floor
        diag = np.sqrt(norm)
        R[k, k] = diag
        q = A[:, pivot] / diag
        Q[:, k] = q
        for col in remaining:
            r = np.vdot(q, A[:, col])
            off[(k, col)] = r
            A[:, col] = A[:, col] - q * r
    position = {layer: k for k, layer in enumerate(perm)}
    for (k, col), r in off.items():
        R[k, position[col]] = r
    return Q, R, perm, rank_def


def complex_lll(R, delta, cap=255):
    # effective variant: (p-1, p) size reduction in the loop, full reduction at the end
    W = np.array(R, dtype=complex)
    n = W.shape[0]
    T = np.eye(n, dtype=complex)
    G = np.eye(n, dtype=complex)
    swaps = 0
    capped = False

    def size_reduce(q, k):
        mu = W[q, k] / W[q, q].real
        mu = _round_half_up(mu.real) + 1j * _round_half_up(mu.imag)
        if mu != 0:
            W[:q + 1, k] -= mu * W[:q + 1, q]
            T[:, k] -= mu * T[:, q]

    p = 1
    while p < n:
        size_reduce(p - 1, p)
        a = W[p - 1, p]
        b = W[p - 1, p - 1].real
        c = W[p, p].real
        if not (abs(a) ** 2 + c ** 2 < delta * b ** 2):
            p += 1
            continue
        if swaps == cap:
            capped = True
            break
        W[:, [p - 1, p]] = W[:, [p, p - 1]]
        T[:, [p - 1, p]] = T[:, [p, p - 1]]
        norm = np.sqrt(abs(a) ** 2 + c ** 2)
        rotation = np.array([[np.conj(a), c], [c, -a]]) / norm
        W[p - 1:p + 1, :] = rotation @ W[p - 1:p + 1, :]
        G[p - 1:p + 1, :] = rotation @ G[p - 1:p + 1, :]
        W[p, p - 1] = 0
        W[p - 1, p - 1] = norm
        swaps += 1
        p = max(p - 1, 1)
    for k in range(1, n):
        for q in range(k - 1, -1, -1):
            size_reduce(q, k)
    return W, G, T, swaps, capped


def prepare(H, nvar, job):
    layers = job.layers
    scale = np.array([con.SCALE[job.mods[layer]] for layer in range(layers)])
    A = np.vstack([np.asarray(H)[:, :layers] * scale[None, :], np.sqrt(nvar) * np.diag(scale)])
    Q, R, perm, rank_def = sorted_qr(A)
    if job.lll_en:
        R_red, G, T, swaps, capped = complex_lll(R, job.delta / 100.0, job.swap_cap)
    else:
        R_red, G, T, swaps, capped = R.copy(), np.eye(layers, dtype=complex), np.eye(layers, dtype=complex), 0, False
    return FloatState(layers=layers, perm=perm, R=R, Qh=Q[:8].conj().T, R_red=R_red, G=G, T=T,
                      swaps=swaps, capped=capped, nvar=nvar, rank_def=rank_def)


def _real_matrix(R):
    n = R.shape[0]
    out = np.zeros((2 * n, 2 * n))
    out[0::2, 0::2] = R.real
    out[0::2, 1::2] = -R.imag
    out[1::2, 0::2] = R.imag
    out[1::2, 1::2] = R.real
    return out


def _interleave(values):
    out = np.zeros(values.shape[:-1] + (2 * values.shape[-1],))
    out[..., 0::2] = values.real
    out[..., 1::2] = values.imag
    return out


def kbest(R_red, y_red, job, c_eff=None, return_loads=False):
    # real-valued K-best with Schnorr-Euchner order and adaptive child counts
    layers = R_red.shape[0]
    Rr = _real_matrix(R_red)
    yr = _interleave(y_red)
    count = yr.shape[0]
    c_eff = job.c if c_eff is None else c_eff
    width_max = job.children_max
    metrics = np.zeros((count, 1))
    symbols = np.zeros((count, 1, 2 * layers))
    loads = np.zeros((count, 2 * layers), dtype=np.int64)
    for level in range(2 * layers - 1, -1, -1):
        survivors = metrics.shape[1]
        r = Rr[level, level]
        b = yr[:, level, None] - symbols[:, :, level + 1:] @ Rr[level, level + 1:]
        cen = b / r
        x0 = np.floor(cen + 0.5)
        direction = np.where(cen - x0 >= 0, 1, -1)
        if level == 2 * layers - 1:
            width = job.m
            children = np.full((count, survivors), job.m)
        else:
            width = width_max
            children = np.full((count, survivors), width)
            if job.adaptive_en:
                ratio = metrics / np.maximum(metrics[:, :1], 1e-300)
                alpha = (level + 2) / (2 * layers) * (c_eff / 16.0)
                exceeded = np.zeros_like(children)
                for k in range(1, width):
                    exceeded += (ratio > k * alpha) & (metrics > 0)
                exceeded = np.where(metrics[:, :1] > 0, exceeded,
                                    np.where(metrics > 0, width - 1, 0))
                children = width - exceeded
        offsets = np.array([0] + [(t + 1) // 2 if t % 2 else -(t // 2) for t in range(1, width)])
        x = x0[:, None, :] + direction[:, None, :] * offsets[None, :, None]
        metric = metrics[:, None, :] + (b[:, None, :] - r * x) ** 2
        valid = (np.arange(width)[None, :, None] < children[:, None, :]).reshape(count, -1)
        loads[:, level] = valid.sum(axis=1)
        flat = np.where(valid, metric.reshape(count, -1), np.inf)
        order = np.argsort(flat, axis=1, kind="stable")[:, :job.m]
        parent = order % survivors
        rank = order // survivors
        rows = np.arange(count)[:, None]
        metrics = flat[rows, order]
        symbols = symbols[rows, parent].copy()
        symbols[:, :, level] = x[rows, rank, parent]
    v = symbols[..., 0::2] + 1j * symbols[..., 1::2]
    if return_loads:
        return v, metrics, loads
    return v


def soft_output(state, y0, v, job, llr_clip=127.0):
    # back-mapping, clipping, exact metric and max-log LLRs
    layers = state.layers
    u = np.einsum("jk,nsk->nsj", state.T, v)
    half = np.array([con.PAM_SIZE[job.mods[state.perm[j]]] // 2 for j in range(layers)])
    u_re = np.clip(np.rint(u.real), -half, half - 1)
    u_im = np.clip(np.rint(u.imag), -half, half - 1)
    clips = (u_re != np.rint(u.real)).sum(axis=(1, 2)) + (u_im != np.rint(u.imag)).sum(axis=(1, 2))
    u = u_re + 1j * u_im
    s = 2 * u + (1 + 1j)
    csq = np.array([1.0 / con.ENERGY[job.mods[state.perm[j]]] for j in range(layers)])
    err = y0[:, None, :] - np.einsum("jk,nsk->nsj", state.R, u)
    d = (np.abs(err) ** 2).sum(axis=2) - (state.nvar / 4) * (csq * np.abs(s) ** 2).sum(axis=2)
    best = np.argmin(d, axis=1)
    position = {state.perm[j]: j for j in range(layers)}
    columns = []
    for layer in range(layers):
        j = position[layer]
        sym = np.stack([s[:, :, j].real, s[:, :, j].imag], axis=-1).astype(np.int64)
        columns.append(con.demap_symbols(sym, job.mods[layer]))
    bits = np.concatenate(columns, axis=2)
    rows = np.arange(len(best))
    beta = bits[rows, best]
    differs = bits != beta[:, None, :]
    d_other = np.where(differs, d[:, :, None], np.inf).min(axis=1)
    gain = (job.llr_scale / 16.0) * 4.0 / max(state.nvar, 1e-30)
    magnitude = np.minimum(llr_clip, (d_other - d[rows, best][:, None]) * gain)
    llr = np.where(beta == 0, magnitude, -magnitude)
    return llr, beta, clips


def detect(H, nvar, y, job, c_eff=None):
    state = prepare(H, nvar, job)
    layers = job.layers
    scale = np.array([con.SCALE[job.mods[state.perm[j]]] for j in range(layers)])
    y0 = (np.asarray(y) @ state.Qh.T - state.R @ np.full(layers, 1 + 1j)) / 2
    y_red = y0 @ state.G.T
    v = kbest(state.R_red, y_red, job, c_eff)
    llr, hard, _ = soft_output(state, y0, v, job)
    assert scale.shape == (layers,)
    return llr, hard


# QRM-MLD

QRM_M = {4: {0: 8, 1: 16, 2: 64}, 8: {0: 16, 1: 64, 2: 128}}


def _real_channel(H):
    rows, cols = H.shape
    out = np.zeros((2 * rows, 2 * cols))
    out[:rows, 0::2] = H.real
    out[:rows, 1::2] = -H.imag
    out[rows:, 0::2] = H.imag
    out[rows:, 1::2] = H.real
    return out


def qrm_mld(H, y, job, m):
    # real-valued M-algorithm on the sorted QR of the channel, full expansion per level
    layers = job.layers
    Hr = _real_channel(np.asarray(H)[:, :layers])
    yr = np.concatenate([np.asarray(y).real, np.asarray(y).imag], axis=1)
    levels = 2 * layers
    grids = []
    for col in range(levels):
        mod = job.mods[col // 2]
        size = con.PAM_SIZE[mod]
        grids.append((np.arange(size) * 2 - (size - 1)) * con.SCALE[mod])

    # sorted real QR, smallest norm first
    A = Hr.copy()
    remaining = list(range(levels))
    order = []
    Q = np.zeros((Hr.shape[0], levels))
    R = np.zeros((levels, levels))
    for k in range(levels):
        pivot = min(remaining, key=lambda col: (float(A[:, col] @ A[:, col]), col))
        remaining.remove(pivot)
        order.append(pivot)
        R[k, pivot] = np.sqrt(A[:, pivot] @ A[:, pivot])
        Q[:, k] = A[:, pivot] / R[k, pivot]
        for col in remaining:
            R[k, col] = Q[:, k] @ A[:, col]
            A[:, col] -= Q[:, k] * R[k, col]
    Rs = R[:, order]
    z = yr @ Q
    count = yr.shape[0]

    metrics = np.zeros((count, 1))
    symbols = np.zeros((count, 1, levels))
    for level in range(levels - 1, -1, -1):
        grid = grids[order[level]]
        survivors = metrics.shape[1]
        b = z[:, level, None] - symbols[:, :, level + 1:] @ Rs[level, level + 1:]
        metric = metrics[:, :, None] + (b[:, :, None] - Rs[level, level] * grid[None, None, :]) ** 2
        flat = metric.reshape(count, -1)
        keep = min(m, flat.shape[1])
        best = np.argpartition(flat, keep - 1, axis=1)[:, :keep] if keep < flat.shape[1] else \
            np.tile(np.arange(flat.shape[1]), (count, 1))
        rows = np.arange(count)[:, None]
        parent = best // len(grid)
        value = best % len(grid)
        metrics = flat[rows, best]
        symbols = symbols[rows, parent].copy()
        symbols[:, :, level] = grid[value]
    winner = np.argmin(metrics, axis=1)
    chosen = symbols[np.arange(count), winner]
    real = np.zeros((count, levels))
    real[:, order] = chosen
    x = real[:, 0::2] + 1j * real[:, 1::2]

    # bits of the decided symbols
    columns = []
    for layer in range(layers):
        mod = job.mods[layer]
        s = x[:, layer] / con.SCALE[mod]
        sym = np.stack([np.rint(s.real), np.rint(s.imag)], axis=-1).astype(np.int64)
        columns.append(con.demap_symbols(sym, mod))
    return np.concatenate(columns, axis=1)
