# Numerics primitives and mapping
import itertools
import math

import numpy as np
import pytest
from py3gpp import nrSymbolModulate

from tdm_model import fixed
from tdm_model import constellation as con


def test_rnd_ties_up():
    assert fixed.rnd(3, 1) == 2
    assert fixed.rnd(-3, 1) == -1
    assert fixed.rnd(-5, 1) == -2
    assert fixed.rnd(5, 0) == 5
    assert fixed.rnd(5, -2) == 20
    values = np.array([3, -3, -5, 7], dtype=np.int64)
    assert list(fixed.rnd(values, 1)) == [2, -1, -2, 4]


def test_fl_sat_usat():
    assert fixed.fl(-1, 4) == -1
    assert fixed.fl(31, 4) == 1
    assert fixed.sat(1 << 20, 18) == (1 << 17) - 1
    assert fixed.sat(-(1 << 20), 18) == -(1 << 17)
    assert fixed.usat(-4, 8) == 0
    assert fixed.usat(300, 8) == 255
    assert list(fixed.sat(np.array([-200, 0, 200]), 8)) == [-128, 0, 127]


def test_cmul_cmulc():
    a = (3, -2)
    b = (5, 7)
    product = complex(*a) * complex(*b)
    conj_product = complex(*a).conjugate() * complex(*b)
    assert fixed.cmul(a, b) == (product.real, product.imag)
    assert fixed.cmulc(a, b) == (conj_product.real, conj_product.imag)
    big = (1 << 40, -(1 << 41))
    assert fixed.cmul(big, big) == ((1 << 80) - (1 << 82), -(1 << 82))


def test_rsqrt_rom():
    expected = [math.floor(2 ** 15 / math.sqrt((2 * i + 1) / 32) + 0.5) for i in range(16, 64)]
    assert list(fixed.RSQRT_ROM) == expected


def test_rsqrt_accuracy():
    rng = np.random.default_rng(1)
    inputs = [1, 2, 3, 4, 5, 255, 256, 1 << 18, (1 << 48) - 1]
    inputs += [int(v) for v in rng.integers(1, 1 << 48, 2000, dtype=np.int64)]
    inputs += [int(v) for v in rng.integers(1, 1 << 16, 2000)]
    worst = 0.0
    for x in inputs:
        mant, k = fixed.rsqrt(x)
        assert (1 << 14) <= mant <= (1 << 15)
        value = mant * 2.0 ** -(15 + k)
        worst = max(worst, abs(value * math.sqrt(x) - 1))
    print(f"rsqrt worst relative error {worst:.2e}")
    assert worst < 1e-4


def test_rsqrt_range():
    with pytest.raises(ValueError):
        fixed.rsqrt(0)
    with pytest.raises(ValueError):
        fixed.rsqrt(1 << 48)


def test_scale_constants():
    for mod in range(4):
        assert con.SCALE_Q16[mod] == round(con.SCALE[mod] * 65536)
        assert con.SCALE_SQ_Q16[mod] == round(65536 / con.ENERGY[mod])


@pytest.mark.parametrize("mod", range(4))
def test_mapping_matches_py3gpp(mod):
    bits_per = con.BITS[mod]
    words = np.array(list(itertools.product([0, 1], repeat=bits_per)), dtype=np.int64)
    ours = con.modulate(words.reshape(-1), mod)
    theirs = nrSymbolModulate(words.reshape(-1), con.NAMES[mod])
    assert np.allclose(ours, theirs, atol=1e-12)


@pytest.mark.parametrize("mod", range(4))
def test_demap_inverts_map(mod):
    bits_per = con.BITS[mod]
    words = np.array(list(itertools.product([0, 1], repeat=bits_per)), dtype=np.int64)
    symbols = con.map_bits(words, mod)
    half = con.PAM_SIZE[mod] // 2
    assert np.all(np.abs(symbols) <= 2 * half - 1)
    assert np.all(symbols % 2 == 1)
    assert np.array_equal(con.demap_symbols(symbols, mod), words)
    assert len({tuple(s) for s in symbols}) == len(words)
