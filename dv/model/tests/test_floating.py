# Floating-point detector and QRM-MLD
import numpy as np

from tdm_model import bittrue as bt
from tdm_model import floating as fm
from tdm_model import stimulus
from tdm_model.job import Job


def test_qrm_values_from_thesis():
    assert fm.QRM_M == {4: {0: 8, 1: 16, 2: 64}, 8: {0: 16, 1: 64, 2: 128}}


def test_qrm_full_breadth_is_ml():
    # with M at the full tree width the M-algorithm is exhaustive
    rng = np.random.default_rng(1)
    job = Job(layers=2, mods=(1, 0))
    H = stimulus.rayleigh_channel(rng, 2)
    case = stimulus.transmit(rng, H, job, 0.0, 40)
    bits = fm.qrm_mld(H, case.y, job, 64)
    from itertools import product
    best = []
    for n in range(40):
        candidates = []
        for word in product([0, 1], repeat=6):
            x = stimulus.symbols_of(np.array([word]), job)[0]
            candidates.append((np.sum(np.abs(case.y[n] - H @ x) ** 2), word))
        best.append(min(candidates)[1])
    assert np.array_equal(bits, np.array(best))


def test_float_and_bittrue_agree_on_hard_decisions():
    rng = np.random.default_rng(3)
    disagree = 0
    total = 0
    for layers, mod in [(4, 1), (8, 2), (6, 0)]:
        for trial in range(5):
            job = Job(layers=layers, mods=(mod,) * layers, lll_en=1, adaptive_en=1, c=64)
            H = stimulus.rayleigh_channel(rng, layers)
            case = stimulus.transmit(rng, H, job, 12.0, 20)
            _, hard = fm.detect(case.H, case.nvar, case.y, job)
            state = bt.prepare(case.H_q, case.nvar_q, job)
            out, _, _, _ = bt.detect_batch(state, case.y_q, job)
            disagree += int(((out[:, :job.bits] < 0) != hard).sum())
            total += hard.size
    print(f"hard decisions differ on {disagree} of {total} bits")
    assert disagree <= total * 2e-3


def test_float_llr_signs_follow_hard_bits():
    rng = np.random.default_rng(5)
    job = Job(layers=4, mods=(0, 1, 2, 3), lll_en=1, adaptive_en=1, c=48)
    H = stimulus.rayleigh_channel(rng, 4)
    case = stimulus.transmit(rng, H, job, 10.0, 30)
    llr, hard = fm.detect(case.H, case.nvar, case.y, job)
    assert np.array_equal(llr < 0, hard == 1)
