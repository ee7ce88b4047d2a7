# Bit-true LLL invariants and agreement with the floating-point LLL
import numpy as np
import pytest

from tdm_model import bittrue as bt
from tdm_model import floating as fm
from tdm_model import stimulus
from tdm_model.job import Job


def complex_of(array, layers, scale=1.0):
    return (array[:layers, :layers, 0] + 1j * array[:layers, :layers, 1]) / scale


def correlated_channel(rng, layers):
    H = stimulus.rayleigh_channel(rng, layers)
    H[:, 1:] = H[:, 1:] + rng.uniform(0, 3) * H[:, :1]
    return stimulus.channel_words(H / 4)


def assert_half_reduced(state):
    # Check the working basis exactly, and the written R_red with one LSB for its rounding
    layers = state.layers
    for k in range(1, layers):
        for q in range(k):
            diagonal = state.W_work[q][q][0]
            for part in state.W_work[q][k]:
                assert 2 * abs(part) <= diagonal, (q, k, part, diagonal)
            for part in state.R_red[q, k]:
                assert 2 * abs(int(part)) <= state.R_red[q, q, 0] + 1, (q, k, part)


def test_lll_invariants_and_float_agreement():
    rng = np.random.default_rng(4)
    agree = 0
    total_swaps = 0
    corrections = 0
    for trial in range(150):
        layers = int(rng.integers(2, 9))
        job = Job(layers=layers, mods=tuple(rng.integers(0, 4, layers)), lll_en=1,
                  delta=int(rng.integers(50, 100)))
        state = bt.prepare(correlated_channel(rng, layers), int(rng.integers(0, 4)), job)
        T = complex_of(state.T, layers)
        T_inv = complex_of(state.T_inv, layers)
        assert np.array_equal(T @ T_inv, np.eye(layers))
        assert abs(abs(np.linalg.det(T)) - 1) < 1e-6
        R = complex_of(state.R, layers, 4096)
        R_red = complex_of(state.R_red, layers, 4096)
        assert np.allclose(np.tril(R_red, -1), 0)
        assert np.allclose(np.diag(R_red).imag, 0) and np.all(np.diag(R_red).real > 0)
        G = R_red @ np.linalg.inv(R @ T)
        assert np.allclose(G @ G.conj().T, np.eye(layers), atol=5e-2)
        if not state.capped and not state.overflow:
            delta = job.delta / 100
            for p in range(1, layers):
                lhs = abs(R_red[p - 1, p]) ** 2 + R_red[p, p].real ** 2
                assert lhs >= delta * R_red[p - 1, p - 1].real ** 2 * (1 - 1e-2)
        if not state.overflow:
            assert_half_reduced(state)
            corrections += sum(1 for step in state.trace if step[0] == "correction")
        W, _, T_float, swaps, _ = fm.complex_lll(R, job.delta / 100)
        agree += np.array_equal(T_float, T) and swaps == state.swaps
        total_swaps += state.swaps
    print(f"float LLL agrees on {agree} of 150 PRBs, {total_swaps} swaps in all, "
          f"{corrections} one-half corrections")
    assert total_swaps > 100 and corrections > 0

    # Near-singular draws with almost no noise keep diagonals close to the pivot floor, where
    # the fixed-point swaps can part from floating point
    assert agree >= 135


def test_rcp_red_matches_diagonal():
    rng = np.random.default_rng(9)
    for trial in range(40):
        layers = int(rng.integers(2, 9))
        job = Job(layers=layers, mods=(1,) * layers, lll_en=1, delta=99)
        state = bt.prepare(correlated_channel(rng, layers), 0, job)
        for j in range(layers):
            mant, shift = state.rcp_red[j]
            value = mant * 2.0 ** -(15 + shift)
            assert abs(value * state.R_red[j, j, 0] / 4096 - 1) < 2e-2


def test_swap_cap_stops_loop_but_not_final_reduction():
    rng = np.random.default_rng(4)
    H = np.zeros((8, 8, 2), dtype=np.int64)
    H[:, 0, 0] = rng.integers(300, 600, 8)
    H[:, 0, 1] = rng.integers(-600, 600, 8)
    H[:, 1] = H[:, 0] * 3 + rng.integers(-50, 50, (8, 2))
    job = Job(layers=2, mods=(0, 0), lll_en=1, delta=99, swap_cap=0)
    capped = bt.prepare(H, 0, job)
    assert capped.capped == 1 and capped.swaps == 0 and capped.prb_capped
    assert capped.T[0, 1, 0] == -3
    free = bt.prepare(H, 0, job.with_(swap_cap=5))
    assert free.capped == 0 and free.swaps == 1


def test_overflow_keeps_last_basis():
    rng = np.random.default_rng(4)
    H = np.zeros((8, 8, 2), dtype=np.int64)
    H[:, 0, 0] = rng.integers(40, 60, 8)
    H[:, 0, 1] = rng.integers(-60, 60, 8)
    H[:, 1] = H[:, 0] * 300 + rng.integers(-5, 5, (8, 2))
    job = Job(layers=2, mods=(0, 0), lll_en=1, delta=99)
    state = bt.prepare(H, 0, job)
    assert state.overflow == 1 and state.prb_capped
    assert np.array_equal(state.R_red, state.R)
    assert np.array_equal(complex_of(state.T, 2), np.eye(2))


def test_lll_disabled_and_one_layer_are_identity():
    rng = np.random.default_rng(2)
    for layers, lll_en in [(1, 1), (4, 0)]:
        job = Job(layers=layers, mods=(2,) * layers, lll_en=lll_en)
        state = bt.prepare(correlated_channel(rng, layers), 10, job)
        assert np.array_equal(state.R_red, state.R)
        assert np.array_equal(state.Qh_red, state.Qh)
        assert np.array_equal(state.s_red, state.s)
        assert state.rcp_red == state.rcp
        assert np.array_equal(complex_of(state.T, 8), np.diag([1] * layers + [0] * (8 - layers)))


@pytest.mark.parametrize("layers", [2, 4, 8])
def test_lll_detection_at_high_snr(layers):
    rng = np.random.default_rng(layers)
    job = Job(layers=layers, mods=(1,) * layers, lll_en=1, delta=75, adaptive_en=1, c=64)
    errors = 0
    swaps = 0
    for trial in range(10):
        H = stimulus.rayleigh_channel(rng, layers)
        H[:, 1:] = H[:, 1:] + 0.9 * H[:, :1]
        case = stimulus.transmit(rng, H / 2, job, 35.0, 8)
        state = bt.prepare(case.H_q, case.nvar_q, job)
        swaps += state.swaps
        out, _, _, _ = bt.detect_batch(state, case.y_q, job)
        errors += int(((out[:, :job.bits] < 0) != case.bits).sum())
    print(f"L={layers}: {swaps} swaps, {errors} bit errors")
    assert errors == 0


def test_one_half_correction_rule():
    rng = np.random.default_rng(21)
    corrected = 0
    for trial in range(600):
        layers = int(rng.integers(2, 9))
        job = Job(layers=layers, mods=(2,) * layers, lll_en=1, delta=int(rng.integers(50, 100)))
        state = bt.prepare(correlated_channel(rng, layers), int(rng.integers(0, 4)), job)
        if state.overflow:
            continue
        assert_half_reduced(state)

        # Find the final pass, where every pair gets at most one correction of unit parts
        final = [index for index, step in enumerate(state.trace) if step[0] == "swap"]
        tail = state.trace[final[-1] + 1 if final else 0:]
        pairs = [(step[1], step[2]) for step in tail if step[0] == "correction"]
        assert len(pairs) == len(set(pairs))
        for step in tail:
            if step[0] == "correction":
                assert step[1] < step[2] and set(step[3]) <= {-1, 0, 1} and step[3] != (0, 0)
                corrected += 1
    print(f"{corrected} one-half corrections in 600 PRBs")
    assert corrected > 0


def test_recompute_cap():
    rng = np.random.default_rng(106)
    job = Job(layers=8, mods=(2,) * 8, lll_en=1, delta=99, swap_cap=255)
    heavy = None
    light = None
    for trial in range(200):
        H = correlated_channel(rng, 8)
        nvar = int(rng.integers(0, 4))
        state = bt.prepare(H, nvar, job)
        if state.swaps > bt.RECOMPUTE_CAP and heavy is None:
            heavy = (H, nvar, state)
        if 0 < state.swaps <= bt.RECOMPUTE_CAP and light is None:
            light = (H, nvar, state)
    assert heavy is not None and light is not None

    # A heavy PRB stops at 16 swaps and is capped, like a descriptor cap of 16
    H, nvar, full = heavy
    again = bt.prepare(H, nvar, job, recomputed=True)
    assert again.swaps == bt.RECOMPUTE_CAP and again.capped == 1 and again.recomputed == 1
    capped = bt.prepare(H, nvar, job.with_(swap_cap=bt.RECOMPUTE_CAP))
    assert np.array_equal(again.R_red, capped.R_red) and np.array_equal(again.T, capped.T)
    assert not np.array_equal(again.T, full.T)

    # A smaller descriptor cap still rules
    small = bt.prepare(H, nvar, job.with_(swap_cap=3), recomputed=True)
    assert small.swaps == 3 and small.capped == 1

    # A light PRB is unchanged
    H, nvar, full = light
    again = bt.prepare(H, nvar, job, recomputed=True)
    assert again.capped == 0 and again.swaps == full.swaps
    for name in ("R_red", "Qh_red", "s_red", "T"):
        assert np.array_equal(getattr(again, name), getattr(full, name))
    print(f"heavy PRB {heavy[2].swaps} swaps, light PRB {light[2].swaps} swaps")


def replay_T(trace, layers):
    # Apply the logged column steps to the identity, with swaps exchanging columns
    T = np.eye(layers, dtype=complex)
    for step in trace:
        if step[0] in ("SR", "correction"):
            _, q, k, mu = step
            T[:, k] -= complex(*mu) * T[:, q]
        elif step[0] == "swap":
            p = step[1]
            T[:, [p - 1, p]] = T[:, [p, p - 1]]
    return T


def test_correction_overflow_keeps_last_basis():
    rng = np.random.default_rng(3071)
    job = Job(layers=3, mods=(0, 1, 0), lll_en=1, delta=99)
    found = {}
    for trial in range(400):
        H = stimulus.rayleigh_channel(rng, 3) / 64
        H[:, 1] = 300 * H[:, 0] + 1e-4 * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
        state = bt.prepare(stimulus.channel_words(H), 5, job)
        if state.overflow:
            kind = state.trace[-1][0]
            assert kind in ("SR overflow", "correction overflow")
            found.setdefault(kind, state)
    assert set(found) == {"SR overflow", "correction overflow"}

    # Both kinds keep T from before the failing step and end the reduction
    for kind, state in found.items():
        T = complex_of(state.T, 3)
        assert np.array_equal(T, replay_T(state.trace[:-1], 3)), kind
        assert state.prb_capped and not state.capped
    print({kind: state.trace[-1] for kind, state in found.items()})
