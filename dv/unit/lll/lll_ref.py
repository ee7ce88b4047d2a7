# Fixed-point LLL reference for the unit testbench
import numpy as np

ROM = (
    32268, 31332, 30474, 29682, 28949, 28268, 27632, 27038, 26481, 25956, 25462, 24994,
    24552, 24132, 23733, 23354, 22992, 22646, 22315, 21999, 21695, 21404, 21124, 20855,
    20596, 20346, 20106, 19873, 19649, 19431, 19221, 19018, 18821, 18630, 18444, 18264,
    18090, 17920, 17755, 17594, 17438, 17285, 17137, 16992, 16851, 16714, 16579, 16448,
)


def rnd(x, k):
    if k >= 1:
        return (x + (1 << (k - 1))) >> k
    return x << -k


def sat(x, width):
    return min(max(x, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def csat(z, width):
    return (sat(z[0], width), sat(z[1], width))


def crnd(z, k):
    return (rnd(z[0], k), rnd(z[1], k))


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulc(a, b):
    return (a[0] * b[0] + a[1] * b[1], a[0] * b[1] - a[1] * b[0])


def rsqrt(x):
    assert 1 <= x < (1 << 48)
    k = (x.bit_length() - 1) >> 1
    xn = x >> (2 * k - 14) if 2 * k >= 14 else x << (14 - 2 * k)
    y = ROM[(xn >> 10) - 16]
    for _ in range(2):
        t = rnd(y * y, 15)
        w = rnd(xn * t, 14)
        y = rnd(y * (3 * (1 << 15) - w), 16)
        y = min(max(y, 1 << 14), 1 << 15)
    return y, k, xn


class Result:
    pass


RECOMPUTE_SWAP_CAP = 16


def lll(r, qh, s, rcp, layers, delta, cap, enable=True, erased=False, recompute=False):
    """r[j][k], qh[j][a], s[j] as (re, im) integer pairs; rcp[j] as (mant, shift)."""
    size = layers
    if recompute:
        cap = min(cap, RECOMPUTE_SWAP_CAP)
    w = [[(r[j][k][0] << 4, r[j][k][1] << 4) for k in range(8)] for j in range(8)]
    q = [[(qh[j][a][0] << 4, qh[j][a][1] << 4) for a in range(8)] for j in range(8)]
    sv = [(s[j][0] << 4, s[j][1] << 4) for j in range(8)]
    t = [[(1 if (j == k and j < size) else 0, 0) for k in range(8)] for j in range(8)]
    ti = [[(1 if (j == k and j < size) else 0, 0) for k in range(8)] for j in range(8)]
    rc = [tuple(rcp[j]) for j in range(8)]
    res = Result()
    res.swaps = 0
    res.capped = False
    res.overflow = False
    res.size_steps = 0
    res.corrections = 0
    res.residual = []
    res.hits = {'mu': 0, 'update': 0, 'rotation': 0, 'output': 0}

    def count(name, values, width):
        if any(value != sat(value, width) for value in values):
            res.hits[name] += 1

    def size_reduce(row, col):
        mant, shift = rc[row]
        x = w[row][col]
        raw = (rnd(x[0] * mant, 31 + shift), rnd(x[1] * mant, 31 + shift))
        count('mu', raw, 16)
        mu = csat(raw, 16)
        res.size_steps += 1
        return apply(row, col, mu)

    def half_part(x, d):
        if 2 * abs(x) <= d:
            return 0
        return 1 if x > 0 else -1

    # One-half correction of a pair of the final pass
    def correct(row, col):
        d = w[row][row][0]
        mu = (half_part(w[row][col][0], d), half_part(w[row][col][1], d))
        if mu == (0, 0):
            return True
        res.corrections += 1
        if not apply(row, col, mu):
            return False
        if (half_part(w[row][col][0], d), half_part(w[row][col][1], d)) != (0, 0):
            res.residual.append((row, col, w[row][col], d))
        return True

    def apply(row, col, mu):
        if mu == (0, 0):
            return True
        new_w = [csat((w[i][col][0] - cmul(mu, w[i][row])[0],
                       w[i][col][1] - cmul(mu, w[i][row])[1]), 24) for i in range(row + 1)]
        new_t = [(t[j][col][0] - cmul(mu, t[j][row])[0], t[j][col][1] - cmul(mu, t[j][row])[1])
                 for j in range(size)]
        new_ti = [(ti[row][j][0] + cmul(mu, ti[col][j])[0], ti[row][j][1] + cmul(mu, ti[col][j])[1])
                  for j in range(size)]
        parts = [v for z in new_t + new_ti for v in z]
        if any(v < -128 or v > 127 for v in parts):
            res.overflow = True
            return False
        count('update', [w[i][col][part] - cmul(mu, w[i][row])[part] for i in range(row + 1) for part in (0, 1)], 24)
        for i in range(row + 1):
            w[i][col] = new_w[i]
        for j in range(size):
            t[j][col] = new_t[j]
            ti[row][j] = new_ti[j]
        return True

    def rotate(ga, gc, x, y):
        top = crnd((cmulc(ga, x)[0] + gc * y[0], cmulc(ga, x)[1] + gc * y[1]), 16)
        bottom = crnd((gc * x[0] - cmul(ga, y)[0], gc * x[1] - cmul(ga, y)[1]), 16)
        count('rotation', top + bottom, 24)
        return csat(top, 24), csat(bottom, 24)

    def swap(p, a, b, c, n2):
        mant, k, xn = rsqrt(n2)
        n = rnd(xn * mant, 29 - k)
        ga = csat(crnd((a[0] * mant, a[1] * mant), k - 1), 18)
        gc = sat(rnd(c * mant, k - 1), 18)
        for j in range(8):
            w[j][p - 1], w[j][p] = w[j][p], w[j][p - 1]
            t[j][p - 1], t[j][p] = t[j][p], t[j][p - 1]
        ti[p - 1], ti[p] = ti[p], ti[p - 1]
        for j in range(8):
            w[p - 1][j], w[p][j] = rotate(ga, gc, w[p - 1][j], w[p][j])
            q[p - 1][j], q[p][j] = rotate(ga, gc, q[p - 1][j], q[p][j])
        sv[p - 1], sv[p] = rotate(ga, gc, sv[p - 1], sv[p])
        w[p - 1][p - 1] = (n, 0)
        w[p][p - 1] = (0, 0)
        (mb, eb), (mc, ec) = rc[p - 1], rc[p]
        u = rnd(mb * mc, 14)
        v = n * u
        top = v.bit_length() - 1
        rc[p - 1] = (mant, k - 16)
        rc[p] = (rnd(v, top - 14), 31 + eb + ec - top)

    res.lovasz_tests = 0
    if enable and not erased:
        p = 1
        running = True
        while p < size:
            if not size_reduce(p - 1, p):
                running = False
                break
            a = w[p - 1][p]
            b = w[p - 1][p - 1][0]
            c = w[p][p][0]
            n2 = a[0] * a[0] + a[1] * a[1] + c * c
            res.lovasz_tests += 1
            if 100 * n2 < delta * b * b:
                if res.swaps == cap:
                    res.capped = True
                    break
                swap(p, a, b, c, n2)
                res.swaps += 1
                p = max(p - 1, 1)
            else:
                p += 1
        if running:
            for col in range(1, size):
                for row in range(col - 1, -1, -1):
                    if not size_reduce(row, col) or not correct(row, col):
                        running = False
                        break
                if not running:
                    break

    mask = lambda j, k: j < size and k < size
    for j in range(size):
        values = [part for k in range(size) for part in crnd(w[j][k], 4)]
        values += [part for a in range(8) for part in crnd(q[j][a], 4)] + list(crnd(sv[j], 4))
        count('output', values, 18)
    res.r_red = [[csat(crnd(w[j][k], 4), 18) if mask(j, k) else (0, 0) for k in range(8)] for j in range(8)]
    res.qh_red = [[csat(crnd(q[j][a], 4), 18) if j < size else (0, 0) for a in range(8)] for j in range(8)]
    res.s_red = [csat(crnd(sv[j], 4), 18) if j < size else (0, 0) for j in range(8)]
    res.rcp_red = [rc[j] if j < size else (0, 0) for j in range(8)]
    res.t = [[t[j][k] if mask(j, k) else (0, 0) for k in range(8)] for j in range(8)]
    res.ti = [[ti[j][k] if mask(j, k) else (0, 0) for k in range(8)] for j in range(8)]
    res.w = w
    return res
