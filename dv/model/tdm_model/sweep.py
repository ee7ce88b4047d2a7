# Bit error runs at the sweep points
import os
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field

import numpy as np

from . import bittrue as bt
from . import constellation as con
from . import floating as fm
from . import stimulus
from .job import Config, Job

# Thesis section 5.5.1 pairs each Eb/N0 with one modulation
POINTS = (
    (4, con.QPSK, 16.0), (4, con.QAM16, 21.0), (4, con.QAM64, 26.0),
    (8, con.QPSK, 13.0), (8, con.QAM16, 18.0), (8, con.QAM64, 23.0),
)
RE_PER_CHANNEL = 16
DETECTOR_M = 8
DELTA = 75
C_GRID = (8, 16, 24, 32, 48, 64, 96, 128)
SOFT_MISMATCH_LIMIT = 0.005
STAGE_BUDGET = 40
THROUGHPUT_POINT = (8, con.QAM64, 23.0)

# Operating C (u8.4) per sweep point, as picked by operating_point.py --full
OPERATING_C = {
    (4, con.QPSK, 16.0): 8,
    (4, con.QAM16, 21.0): 8,
    (4, con.QAM64, 26.0): 8,
    (8, con.QPSK, 13.0): 8,
    (8, con.QAM16, 18.0): 8,
    (8, con.QAM64, 23.0): 64,
}
ACCURACY_LIMIT = {4: 1.5, 8: 4.0}


def point_name(point):
    layers, mod, ebn0 = point
    return f"{layers}x{layers} {con.NAMES[mod]} {ebn0:g} dB"


def point_job(point, c, adaptive=True):
    layers, mod, _ = point
    return Job(layers=layers, mods=(mod,) * layers, m=DETECTOR_M, c=c, adaptive_en=int(adaptive),
               lll_en=1, delta=DELTA, swap_cap=255, llr_scale=16)


@dataclass
class Tally:
    bits: int = 0
    errors: dict = field(default_factory=dict)
    qrm_errors: int = 0
    loads: dict = field(default_factory=dict)
    histograms: dict = field(default_factory=dict)
    watchdog: dict = field(default_factory=dict)
    mismatch: dict = field(default_factory=dict)
    metric_loss: dict = field(default_factory=dict)
    soft_mismatch: dict = field(default_factory=dict)
    vectors: int = 0

    def add(self, other):
        self.bits += other.bits
        self.qrm_errors += other.qrm_errors
        self.vectors += other.vectors
        for name in ("errors", "watchdog", "mismatch", "metric_loss", "soft_mismatch"):
            mine = getattr(self, name)
            for key, value in getattr(other, name).items():
                mine[key] = mine.get(key, 0) + value
        for key, value in other.loads.items():
            self.loads[key] = self.loads.get(key, 0) + value
        for key, value in other.histograms.items():
            self.histograms[key] = self.histograms.get(key, 0) + value


def chunk_seed(seed, index):
    return seed * 100003 + index


def draw_case(point, seed, draw, chunk=50):
    # replay the chunk that holds the draw up to that draw
    layers, _, ebn0 = point
    rng = np.random.default_rng(chunk_seed(seed, draw // chunk))
    job = point_job(point, 0)
    for _ in range(draw % chunk + 1):
        H = stimulus.rayleigh_channel(rng, layers)
        case = stimulus.transmit(rng, H, job, ebn0, RE_PER_CHANNEL)
    return case


def run_chunk(point, seed, channels, c_values, with_qrm, cfg=None):
    # every C value and the baseline see the same channels and noise
    layers, mod, ebn0 = point
    cfg = cfg or Config()
    rng = np.random.default_rng(seed)
    tally = Tally()
    for key in c_values:
        tally.errors[key] = 0
        tally.loads[key] = np.zeros(2 * layers, dtype=np.int64)
        tally.histograms[key] = np.zeros((2 * layers, 65), dtype=np.int64)
        tally.watchdog[key] = 0
        tally.mismatch[key] = 0
        tally.metric_loss[key] = 0
        tally.soft_mismatch[key] = 0
    job = point_job(point, 0)
    for _ in range(channels):
        H = stimulus.rayleigh_channel(rng, layers)
        case = stimulus.transmit(rng, H, job, ebn0, RE_PER_CHANNEL)
        state = bt.prepare(case.H_q, case.nvar_q, job)
        tally.bits += case.bits.size
        tally.vectors += RE_PER_CHANNEL
        y0, y_red = bt.frontend_batch(state, case.y_q)
        reference = None
        for key in sorted(c_values, key=lambda item: item[1]):
            c, adaptive = key
            run_job = point_job(point, c, adaptive)
            metrics, symbols, fired, loads = bt.search_batch(state, y_red, run_job, c, cfg.watchdog_limit)
            out, _, _ = bt.llr_batch(state, y0, symbols, run_job, cfg.llr_clip)
            hard = out[:, :job.bits] < 0
            if not adaptive:
                reference = (hard, metrics[:, 0], out)
            elif reference is not None:
                tally.mismatch[key] += int((hard != reference[0]).sum())
                tally.metric_loss[key] += int((metrics[:, 0] > reference[1]).sum())
                tally.soft_mismatch[key] += int(np.any(out != reference[2], axis=1).sum())
            tally.errors[key] += int((hard != case.bits).sum())
            tally.loads[key] += loads[:, :2 * layers].sum(axis=0)
            for level in range(2 * layers):
                tally.histograms[key][level] += np.bincount(loads[:, level], minlength=65)[:65]
            tally.watchdog[key] += int(fired.sum())
        if with_qrm:
            decided = fm.qrm_mld(case.H, case.y, job, fm.QRM_M[layers][mod])
            tally.qrm_errors += int((decided != case.bits).sum())
    return tally


def run_point(point, seed, channels, c_values, with_qrm, workers=None, chunk=50, cfg=None):
    workers = workers or min(8, os.cpu_count() or 1)
    chunks = []
    left = channels
    index = 0
    while left > 0:
        size = min(chunk, left)
        chunks.append((point, chunk_seed(seed, index), size, c_values, with_qrm, cfg))
        left -= size
        index += 1
    total = Tally()
    if workers == 1 or len(chunks) == 1:
        results = [run_chunk(*arguments) for arguments in chunks]
    else:
        with ProcessPoolExecutor(max_workers=workers) as pool:
            results = list(pool.map(run_chunk, *zip(*chunks)))
    for result in results:
        total.add(result)
    return total
