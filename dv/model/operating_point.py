#!/usr/bin/env python3
"""Pick the expansion constant C at every sweep point and record stage loads."""
import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tdm_model import sweep  # noqa: E402


def pick(tally, vectors):
    # smallest C with the full-expansion hard decisions and few soft differences
    reference = tally.errors[(0, False)]
    for c in sweep.C_GRID:
        key = (c, True)
        if (tally.mismatch[key] == 0 and tally.errors[key] <= reference
                and tally.soft_mismatch[key] <= sweep.SOFT_MISMATCH_LIMIT * vectors):
            return c
    return sweep.C_GRID[-1]


def histogram_table(tally, key, layers, vectors):
    counts = tally.histograms[key]
    rows = []
    for level in range(2 * layers - 1, -1, -1):
        hist = counts[level]
        values = np.arange(hist.size)
        mean = (hist * values).sum() / vectors
        cumulative = np.cumsum(hist) / vectors
        p99 = int(np.searchsorted(cumulative, 0.99))
        top = int(values[hist > 0].max())
        rows.append((level, mean, p99, top, hist))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--full", action="store_true", help="full run (3,000 channel draws per point)")
    parser.add_argument("--channels", type=int, help="channel draws per point, 16 REs each")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int)
    arguments = parser.parse_args()
    channels = arguments.channels or (3000 if arguments.full else 16)

    keys = [(c, True) for c in sweep.C_GRID] + [(0, False)]
    print(f"operating point: M = {sweep.DETECTOR_M}, delta = {sweep.DELTA / 100}, "
          f"{channels} channels of {sweep.RE_PER_CHANNEL} REs per point, seed {arguments.seed}", flush=True)
    chosen = {}
    throughput = None
    for point in sweep.POINTS:
        start = time.monotonic()
        tally = sweep.run_point(point, arguments.seed, channels, keys, False, arguments.workers)
        vectors = tally.vectors
        layers = point[0]
        print(f"\n{sweep.point_name(point)}: {vectors} vectors, {tally.bits} bits, "
              f"{time.monotonic() - start:.1f} s", flush=True)
        print(f"  {'C':>6} {'errors':>7} {'hard diff':>9} {'soft diff':>9} {'mean load':>9} {'max stage':>9}")
        for key in keys:
            c, adaptive = key
            per_stage = tally.loads[key] / vectors
            below_top = per_stage[:2 * layers - 1]
            label = f"{c / 16:.2f}" if adaptive else "fixed"
            print(f"  {label:>6} {tally.errors[key]:7d} {tally.mismatch[key]:9d} "
                  f"{tally.soft_mismatch[key]:9d} {below_top.mean():9.2f} {per_stage.max():9.2f}")
        c = pick(tally, vectors)
        chosen[point] = c
        committed = sweep.OPERATING_C[point]
        note = "" if committed == c else f" (committed table has {committed})"
        print(f"  picked C = {c} ({c / 16:.2f}){note}", flush=True)
        if point == sweep.THROUGHPUT_POINT:
            throughput = (tally, c, vectors)

    # stage histograms at the throughput point
    tally, c, vectors = throughput
    layers = sweep.THROUGHPUT_POINT[0]
    print(f"\nstage candidate histograms at {sweep.point_name(sweep.THROUGHPUT_POINT)}, C = {c / 16:.2f}")
    print(f"  {'level':>5} {'mean':>6} {'p99':>4} {'max':>4}  counts by candidates (0..64, zero bins left out)")
    rows = histogram_table(tally, (c, True), layers, vectors)
    for level, mean, p99, top, hist in rows:
        bins = " ".join(f"{n}:{hist[n]}" for n in np.nonzero(hist)[0])
        print(f"  {level:5d} {mean:6.2f} {p99:4d} {top:4d}  {bins}")
    means = [row[1] for row in rows]
    worst = max(means)
    status = "met" if worst <= sweep.STAGE_BUDGET else "MISS"
    print(f"\nmean stage load: {np.mean(means):.2f} candidates over all stages, worst stage {worst:.2f}, "
          f"budget {sweep.STAGE_BUDGET}: {status}")
    print("picked C:", ", ".join(f"{sweep.point_name(p)} {c}" for p, c in chosen.items()))
    misses = [p for p in sweep.POINTS if chosen[p] != sweep.OPERATING_C[p]]
    if misses:
        print("committed operating C differs at:", ", ".join(sweep.point_name(p) for p in misses))
    return 0 if worst <= sweep.STAGE_BUDGET else 1


if __name__ == "__main__":
    sys.exit(main())
