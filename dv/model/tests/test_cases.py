# Directed accuracy case
import os

import numpy as np

from tdm_model import bittrue as bt
from tdm_model import cases
from tdm_model import floating as fm
from tdm_model import sweep

CASE = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "accuracy_8x8_64qam_23db.json")


def test_case_file_matches_sweep_draws():
    job, draws, document = cases.load_cases(CASE)
    points = {sweep.point_name(point): point for point in sweep.POINTS}
    point = points[document["point"]]
    assert job == sweep.point_job(point, sweep.OPERATING_C[point])
    for case, record in zip(draws, document["draws"]):
        print(f"draw {record['draw']}: condition number {record['condition']:.0f}")
        replay = sweep.draw_case(point, document["seed"], record["draw"])
        assert np.array_equal(replay.H_q, case.H_q) and np.array_equal(replay.y_q, case.y_q)
        assert replay.nvar_q == case.nvar_q and np.array_equal(replay.bits, case.bits)


def test_ill_conditioned_draws_decide_as_floating_point():
    job, draws, document = cases.load_cases(CASE)
    for case, record in zip(draws, document["draws"]):
        state = bt.prepare(case.H_q, case.nvar_q, job)
        out, _, _, _ = bt.detect_batch(state, case.y_q, job)
        hard = (out[:, :job.bits] < 0).astype(np.int64)
        _, reference = fm.detect(case.H, case.nvar, case.y, job)
        model_errors = (hard != case.bits).sum(axis=1)
        float_errors = (reference != case.bits).sum(axis=1)
        print(f"draw {record['draw']}: bit errors per RE, model {model_errors.tolist()}, "
              f"floating point {float_errors.tolist()}")
        assert np.array_equal(hard, reference)
