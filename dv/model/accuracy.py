#!/usr/bin/env python3
"""Hard-decision BER of the bit-true model against floating-point QRM-MLD."""
import argparse
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tdm_model import floating as fm  # noqa: E402
from tdm_model import sweep  # noqa: E402


def verdict(model_errors, qrm_errors, limit):
    # Without an error from either detector the ratio is unknown, so only a bound is given
    if qrm_errors == 0:
        return "unresolved" if model_errors == 0 else "MISS"
    return "met" if model_errors <= limit * qrm_errors else "MISS"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--quick", action="store_true", help="a few seconds, for CI (the default)")
    mode.add_argument("--full", action="store_true", help="full run (3,000 channel draws, 48,000 vectors per point)")
    parser.add_argument("--channels", type=int, help="channel draws per point, 16 REs each")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int)
    parser.add_argument("--point", action="append", help="run only this point, for example '8x8 64QAM 23 dB'")
    arguments = parser.parse_args()
    names = [sweep.point_name(point) for point in sweep.POINTS]
    for name in arguments.point or []:
        if name not in names:
            parser.error(f"unknown point {name!r}, expected one of: {', '.join(names)}")
    channels = arguments.channels or (3000 if arguments.full else 6)

    print(f"accuracy: bit-true model (M = {sweep.DETECTOR_M}, adaptive, LLL delta = "
          f"{sweep.DELTA / 100}) against floating-point QRM-MLD, {channels} channels of "
          f"{sweep.RE_PER_CHANNEL} REs per point, seed {arguments.seed}", flush=True)
    header = (f"{'point':>18} {'C':>5} {'QRM M':>5} {'bits':>10} {'model err':>9} {'model BER':>10} "
              f"{'QRM err':>7} {'QRM BER':>10} {'ratio':>7} {'limit':>5}  result")
    print(header, flush=True)
    misses = []
    thin = []
    bounds = []
    for point in sweep.POINTS:
        if arguments.point and sweep.point_name(point) not in arguments.point:
            continue
        layers, mod, _ = point
        c = sweep.OPERATING_C[point]
        start = time.monotonic()
        tally = sweep.run_point(point, arguments.seed, channels, [(c, True)], True, arguments.workers)
        model_errors = tally.errors[(c, True)]
        qrm_errors = tally.qrm_errors
        limit = sweep.ACCURACY_LIMIT[layers]
        ratio = f"{model_errors / qrm_errors:7.2f}" if qrm_errors else f"{'-':>7}"
        result = verdict(model_errors, qrm_errors, limit)
        name = sweep.point_name(point)
        print(f"{name:>18} {c / 16:5.2f} {fm.QRM_M[layers][mod]:5d} {tally.bits:10d} {model_errors:9d} "
              f"{model_errors / tally.bits:10.2e} {qrm_errors:7d} {qrm_errors / tally.bits:10.2e} "
              f"{ratio} {limit:5.1f}  {result} ({time.monotonic() - start:.0f} s)",
              flush=True)
        if result == "MISS":
            misses.append(f"{name}: model {model_errors} errors, QRM-MLD {qrm_errors} errors "
                          f"in {tally.bits} bits, limit {limit}x")
        if min(model_errors, qrm_errors) < 100:
            thin.append(name)
        if model_errors == 0 and qrm_errors == 0:
            bounds.append(f"{name}: ratio unresolved, BER below {3 / tally.bits:.1e} for both "
                          f"detectors (rule of three, 95 %, {tally.bits} bits)")

    print()
    if thin:
        print("fewer than 100 errors from one of the detectors at: " + ", ".join(thin))
    for line in bounds:
        print(line)
    if misses:
        print("misses:")
        for line in misses:
            print(f"  {line}")
    else:
        print("misses: none")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
