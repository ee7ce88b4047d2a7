# Fixed-point operators
import numpy as np

RSQRT_ROM = (
    32268, 31332, 30474, 29682, 28949, 28268, 27632, 27038, 26481, 25956, 25462, 24994,
    24552, 24132, 23733, 23354, 22992, 22646, 22315, 21999, 21695, 21404, 21124, 20855,
    20596, 20346, 20106, 19873, 19649, 19431, 19221, 19018, 18821, 18630, 18444, 18264,
    18090, 17920, 17755, 17594, 17438, 17285, 17137, 16992, 16851, 16714, 16579, 16448,
)


def rnd(x, k):
    if k >= 1:
        return (x + (1 << (k - 1))) >> k
    if k == 0:
        return x
    return x * (1 << -k)


def fl(x, k):
    return x >> k


def sat(x, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high)
    return min(max(x, low), high)


def usat(x, width):
    high = (1 << width) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, 0, high)
    return min(max(x, 0), high)


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulc(a, b):
    return (a[0] * b[0] + a[1] * b[1], a[0] * b[1] - a[1] * b[0])


def csat(a, width):
    return (sat(a[0], width), sat(a[1], width))


def crnd(a, k):
    return (rnd(a[0], k), rnd(a[1], k))


def rsqrt_full(x):
    x = int(x)
    if not 1 <= x < (1 << 48):
        raise ValueError(f"rsqrt input {x} out of range")
    p = x.bit_length() - 1
    k = p >> 1

    # normalize to u16.14 in [1, 4)
    if 2 * k >= 14:
        xn = x >> (2 * k - 14)
    else:
        xn = x << (14 - 2 * k)

    # seed and two Newton steps
    y = RSQRT_ROM[(xn >> 10) - 16]
    for _ in range(2):
        t = rnd(y * y, 15)
        w = rnd(xn * t, 14)
        d = 3 * (1 << 15) - w
        y = rnd(y * d, 16)
        y = min(max(y, 1 << 14), 1 << 15)
    return y, k, xn


def rsqrt(x):
    mant, k, _ = rsqrt_full(x)
    return mant, k
