#!/usr/bin/env python3
"""Layout figures of each unit"""

import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ["cells", "area", "utilization", "unrouted"] + [
    f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]

# Slack reported when a corner has no path of that kind
NO_PATH = 1e29


class ReportError(Exception):
    pass


def read_figures(path):
    """Figures written by the final step of the flow, one name and value a line."""
    if not path.exists():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            figures[" ".join(words[:-1])] = float(words[-1])
        except (ValueError, IndexError):
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_drc(path):
    """Violations left by the detailed router, from the metrics of its stage."""
    if not path.exists():
        raise ReportError(f"missing report {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{path}: no count of routing violations")
    return int(metrics["detailedroute__route__drc_errors"])


def read_word(path, key):
    """The value after a key in a one-line result file."""
    if not path.exists():
        raise ReportError(f"missing report {path}")
    words = path.read_text().split()
    if len(words) < 2 or words[0] != key:
        raise ReportError(f"{path}: cannot read '{' '.join(words)}'")
    return words[1:]


def slack(value):
    return "none" if value >= NO_PATH else f"{value:.1f}"


def main():
    units = [Path(argument) for argument in sys.argv[1:]]
    if not units:
        print("usage: report.py UNIT_BUILD_DIR...", file=sys.stderr)
        return 2

    header = ("unit", "cells", "area um2", "util %", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "unrouted", "equivalence", "run s", "result")
    rows = []
    failed = False
    for folder in units:
        unit = folder.name
        try:
            base = folder / "flow"
            figures = read_figures(base / "reports/asap7" / unit / "base/tdm_figures.txt")
            drc = read_drc(base / "logs/asap7" / unit / "base/5_2_route.json")
            equivalence = read_word(folder / "eq/result.txt", "equivalence")
            runtime = read_word(folder / "runtime.txt", "runtime")[0]
        except ReportError as error:
            print(f"layout report: {unit}: {error}", file=sys.stderr)
            rows.append((unit,) + ("-",) * (len(header) - 2) + ("no report",))
            failed = True
            continue

        slacks = [figures[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
        met = (all(value >= 0 for value in slacks) and drc == 0 and figures["unrouted"] == 0
               and equivalence[0] == "pass")
        failed |= not met
        rows.append((unit, f"{figures['cells']:.0f}", f"{figures['area']:.1f}",
                     f"{figures['utilization']:.1f}", *(slack(value) for value in slacks), str(drc),
                     f"{figures['unrouted']:.0f}", " ".join(equivalence), runtime,
                     "met" if met else "missed"))

    widths = [max(len(str(row[index])) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
