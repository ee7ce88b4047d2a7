# Bit-true units against their literal forms
import numpy as np
import pytest

from tdm_model import bittrue as bt
from tdm_model import constellation as con
from tdm_model.job import Config, Job

from helpers import random_case
from literal import llr_literal, stage_literal

MIXES = [
    (1, (0,)), (2, (3, 1)), (3, (2, 2, 0)), (4, (1, 1, 1, 1)), (5, (0, 3, 2, 1, 2)),
    (6, (2,) * 6), (7, (3, 0, 1, 2, 3, 0, 1)), (8, (2,) * 8), (8, (3,) * 8), (8, (0,) * 8),
]


def run_literal_chain(state, y_red, job, c_eff, watchdog_limit):
    survivors = [(0, (0,) * 16)]
    fired_any = False
    for level in range(2 * state.layers - 1, -1, -1):
        survivors, fired = stage_literal(level, survivors, y_red, state, job, c_eff, watchdog_limit)
        fired_any |= fired
    return survivors, fired_any


@pytest.mark.parametrize("layers,mods", MIXES)
@pytest.mark.parametrize("adaptive,m,watchdog", [(0, 8, 8), (1, 8, 8), (1, 1, 8), (0, 8, 1), (1, 5, 2)])
def test_search_matches_literal(layers, mods, adaptive, m, watchdog):
    rng = np.random.default_rng(layers * 100 + adaptive * 10 + m + watchdog)
    job, case = random_case(rng, layers, mods, ebn0_db=12.0, count=6, m=m, adaptive_en=adaptive, c=40)
    state = bt.prepare(case.H_q, case.nvar_q, job)
    y0, y_red = bt.frontend_batch(state, case.y_q)
    c_eff = rng.integers(0, 256, case.y_q.shape[0])
    metrics, symbols, fired, _ = bt.search_batch(state, y_red, job, c_eff, watchdog)
    for n in range(case.y_q.shape[0]):
        expected, expected_fired = run_literal_chain(state, y_red[n], job, int(c_eff[n]), watchdog)
        got = [(int(mv), tuple(int(v) for v in sym)) for mv, sym in zip(metrics[n], symbols[n])]
        assert got == expected
        assert bool(fired[n]) == expected_fired
        out, clip_count, best = bt.llr_batch(state, y0[n:n + 1], symbols[n:n + 1], job, 127)
        exp_llr, exp_clips, exp_best = llr_literal(state, y0[n], [sym for _, sym in expected], job, 127)
        assert list(out[0]) == exp_llr
        assert int(clip_count[0]) == exp_clips
        assert int(best[0]) == exp_best
    print(f"L={layers} mods={mods} adaptive={adaptive} M={m} W={watchdog}: {case.y_q.shape[0]} REs match")


def test_single_re_api_matches_batch():
    rng = np.random.default_rng(7)
    job, case = random_case(rng, 4, (2, 1, 0, 3), count=3, adaptive_en=1, c=32)
    state = bt.prepare(case.H_q, case.nvar_q, job)
    cfg = Config(watchdog_limit=2)
    out, fired, clips, _ = bt.detect_batch(state, case.y_q, job, cfg)
    for n in range(3):
        y0, y_red = bt.frontend(state, case.y_q[n])
        survivors = [(0, (0,) * 16)]
        for level in range(15, -1, -1):
            survivors, _ = bt.stage(level, survivors, y_red, state, job, job.c, cfg.watchdog_limit)
        result = bt.search(state, y_red, job, job.c, cfg.watchdog_limit)
        assert result.metrics == [metric for metric, _ in survivors]
        assert result.symbols == [sym for _, sym in survivors]
        single = bt.llr(state, y0, result, job, cfg.llr_clip)
        assert single.llr == list(out[n])
        assert single.byte_count == job.bits == 20
        re = bt.detect_re(state, case.y_q[n], job, cfg)
        assert re.llr == list(out[n]) and re.watchdog == bool(fired[n])


def test_centre_half_picks_upper_first():
    # one layer, R = 1.0, rcp exact, y_red at 0.5 puts the centre at exactly .5
    job = Job(layers=1, mods=(1,), m=4)
    state = bt.prepare(np.zeros((8, 8, 2)), 0, job)
    state.R_red[0, 0] = (4096, 0)
    state.rcp_red[0] = (1 << 15, 0)
    y_red = np.zeros(16, dtype=np.int64)
    y_red[1] = 2048
    y_red[0] = -2048
    result, _ = bt.stage(1, [(0, (0,) * 16)], y_red, state, job, 0, 8)
    assert [sym[1] for _, sym in result] == [1, 0, 2, -1]
    assert result[0][0] == result[1][0]
    result, _ = bt.stage(0, [(0, (0,) * 16)], y_red, state, job, 0, 8)
    assert [sym[0] for _, sym in result][:2] == [0, -1]


def test_tie_keeps_lower_position():
    job = Job(layers=1, mods=(0,), m=2, adaptive_en=0)
    state = bt.prepare(np.zeros((8, 8, 2)), 0, job)
    state.R_red[0, 0] = (4096, 0)
    state.rcp_red[0] = (1 << 15, 0)
    y_red = np.zeros(16, dtype=np.int64)
    y_red[1] = 2048
    survivors = [(100, (0,) * 16), (100, (0,) * 15 + (5,))]
    result, _ = bt.stage(0, survivors, y_red, state, job, 0, 8)
    # both survivors give identical metrics for rank 0, so survivor 0 (position 0) wins
    assert result[0][1][15] == 0 and result[1][1][15] == 5


def test_watchdog_keeps_first_child():
    rng = np.random.default_rng(3)
    job, case = random_case(rng, 8, (2,) * 8, ebn0_db=5.0, count=8, m=8, adaptive_en=0)
    state = bt.prepare(case.H_q, case.nvar_q, job)
    _, y_red = bt.frontend_batch(state, case.y_q)
    for n in range(8):
        result = bt.search(state, y_red[n], job, job.c, 1)
        assert result.watchdog
        assert result.count == 8
        assert max(result.loads) == 64


@pytest.mark.parametrize("layers,mods", MIXES)
def test_llr_sign_matches_best_and_never_zero(layers, mods):
    rng = np.random.default_rng(layers)
    job, case = random_case(rng, layers, mods, ebn0_db=8.0, count=20, adaptive_en=1, c=48)
    state = bt.prepare(case.H_q, case.nvar_q, job)
    y0, y_red = bt.frontend_batch(state, case.y_q)
    _, symbols, _, _ = bt.search_batch(state, y_red, job, job.c, 8)
    out, _, best = bt.llr_batch(state, y0, symbols, job, 100)
    bits = job.bits
    assert np.all(out[:, bits:] == 0)
    assert np.all(np.abs(out[:, :bits]) >= 1) and np.all(np.abs(out[:, :bits]) <= 100)
    for n in range(20):
        _, _, exp_best = llr_literal(state, y0[n], [tuple(s) for s in symbols[n]], job, 100)
        assert exp_best == best[n]


def test_high_snr_detects_transmitted_bits():
    rng = np.random.default_rng(11)
    for layers, mods in MIXES:
        job, case = random_case(rng, layers, mods, ebn0_db=40.0, count=12, adaptive_en=1, c=64)
        state = bt.prepare(case.H_q, case.nvar_q, job)
        out, _, _, _ = bt.detect_batch(state, case.y_q, job)
        hard = (out[:, :job.bits] < 0).astype(np.int64)
        errors = int((hard != case.bits).sum())
        print(f"L={layers} mods={mods}: {errors} bit errors at 40 dB")
        assert errors == 0


def test_qr_reconstructs_scaled_channel():
    rng = np.random.default_rng(5)
    for layers, mods in MIXES:
        job, case = random_case(rng, layers, mods, ebn0_db=15.0, count=1)
        state = bt.qr(case.H_q, case.nvar_q, job)
        assert sorted(state.perm[:layers]) == list(range(layers))
        R = (state.R[:layers, :layers, 0] + 1j * state.R[:layers, :layers, 1]) / 4096
        Qh = (state.Qh[:layers, :, 0] + 1j * state.Qh[:layers, :, 1]) / 65536
        scale = np.array([con.SCALE[job.mods[layer]] for layer in range(layers)])
        H = (case.H_q[:, :layers, 0] + 1j * case.H_q[:, :layers, 1]) / 4096 * scale
        sigma = np.sqrt(case.nvar_q / 2 ** 18)
        H_ext = np.vstack([H, sigma * np.diag(scale)])[:, state.perm[:layers]]
        Q_ext, R_ref = np.linalg.qr(H_ext)
        signs = np.diag(R_ref) / np.abs(np.diag(R_ref))
        R_ref = R_ref * np.conj(signs)[:, None]
        assert np.allclose(R, R_ref, atol=2e-3)
        assert np.allclose(np.diag(R).imag, 0)
        assert np.allclose(Qh, (Q_ext * signs[None, :]).conj().T[:, :8], atol=5e-3)
        norms = np.linalg.norm(H_ext, axis=0)
        assert np.allclose(np.abs(np.diag(R)), np.diag(np.abs(R_ref)), atol=2e-3)
        # allow the error of rsqrt and the rounding of the diagonal to .12
        for k in range(layers):
            mant, shift = state.rcp[k]
            bound = 1e-4 + 0.5 / state.R[k, k, 0]
            assert abs(mant * 2.0 ** -(15 + shift) * R[k, k].real - 1) < bound
        assert state.rank_def == 0
        assert norms.shape == (layers,)


def test_qr_flags_dead_channel_and_duplicates():
    job = Job(layers=2, mods=(0, 0))
    H = np.zeros((8, 8, 2), dtype=np.int64)
    H[:, 0, 0] = 2048
    H[:, 1, 0] = 2048
    state = bt.qr(H, 0, job)
    assert state.rank_def == 1
    assert state.R[1, 1, 0] == 8
    state = bt.qr(np.zeros((8, 8, 2)), 0, job)
    assert state.rank_def == 1


def test_sorted_pick_order_with_equal_norms():
    # DR-01: layer 0 QPSK and layer 1 256QAM with equal channel norms
    job = Job(layers=2, mods=(0, 3))
    H = np.zeros((8, 8, 2), dtype=np.int64)
    H[0, 0, 0] = 4096
    H[1, 1, 0] = 4096
    state = bt.qr(H, 100, job)
    assert state.perm[:2] == [1, 0]
    bits = np.array([[0, 1, 1, 0, 1, 1, 0, 0, 1, 0]])
    x = np.zeros(2, dtype=complex)
    s0 = con.map_bits(bits[:, :2], 0)[0]
    s1 = con.map_bits(bits[:, 2:], 3)[0]
    y = np.zeros((8, 2), dtype=np.int64)
    y[0] = np.rint(np.array(s0) * con.SCALE[0] * 4096)
    y[1] = np.rint(np.array(s1) * con.SCALE[3] * 4096)
    result = bt.detect_re(bt.lll(state, job), y, job)
    hard = [int(v < 0) for v in result.llr[:10]]
    assert hard == list(bits[0])
    assert x.shape == (2,)


def test_erased_re_is_zero():
    job = Job(layers=3, mods=(0, 1, 2))
    state = bt.prepare(np.zeros((8, 8, 2)), 0, job, erased=True)
    result = bt.detect_re(state, np.zeros((8, 2)), job)
    assert result.erased and result.llr == [0] * 64 and result.byte_count == 12
