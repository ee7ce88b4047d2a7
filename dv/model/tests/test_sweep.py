# Sweep runs
import numpy as np

from tdm_model import sweep


def test_points_and_operating_table():
    assert [sweep.point_name(point) for point in sweep.POINTS] == [
        "4x4 QPSK 16 dB", "4x4 16QAM 21 dB", "4x4 64QAM 26 dB",
        "8x8 QPSK 13 dB", "8x8 16QAM 18 dB", "8x8 64QAM 23 dB"]
    assert set(sweep.OPERATING_C) == set(sweep.POINTS)
    assert all(0 < c < 256 for c in sweep.OPERATING_C.values())
    assert sweep.THROUGHPUT_POINT in sweep.POINTS


def test_chunk_is_deterministic_and_counts_loads():
    point = (4, 1, 10.0)
    keys = [(16, True), (0, False)]
    first = sweep.run_chunk(point, 5, 3, keys, True)
    second = sweep.run_chunk(point, 5, 3, keys, True)
    assert first.errors == second.errors and first.qrm_errors == second.qrm_errors
    assert first.vectors == 3 * sweep.RE_PER_CHANNEL and first.bits == first.vectors * 16
    assert np.array_equal(first.loads[(0, False)], np.array([32] * 7 + [8]) * first.vectors)
    assert first.histograms[(16, True)].sum() == 8 * first.vectors
    assert first.mismatch[(0, False)] == 0
    total = sweep.Tally()
    total.add(first)
    total.add(second)
    assert total.bits == 2 * first.bits and total.errors[(16, True)] == 2 * first.errors[(16, True)]
