#!/usr/bin/env python3
# Synthesis results by unit

import argparse
import re
import sys
from pathlib import Path

LATCH_CELL = re.compile(r"^(DHL|DLL)x")
MODULE_HEADER = re.compile(r"^=== (\S+) ===$")
CELL_TOTAL = re.compile(r"^\s*(\d+)\s+([\d.]+) cells$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+|-)\s+(\S+)$")
RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack) (-?[\d.]+|none)$")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): .*, slack (-?[\d.]+)$")
UNIT_HEADER = re.compile(r"^== unit (\S+) (\S+)$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
STAGE = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+\S+(?: -> \S+)? \((\S+)\)")
DELAY_LINE = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+[a-z ]+$")
TIME_LINE = re.compile(r"^\s*-?[\d.]+\s+(arrival at|required)")
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((met|violated)\)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def parse_results(path):
    """Whole-design totals."""
    values = {}
    for line in read_lines(path):
        if line.startswith("#"):
            continue
        match = RESULT_LINE.match(line)
        if match:
            values[match.group(1)] = match.group(2)
        elif re.match(r"^(cells|registers|area|worst slack) ", line):
            raise ReportError(f"{path}: cannot parse '{line}'")
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    slack = values["worst slack"]
    return {
        "cells": int(values["cells"]),
        "registers": int(values["registers"]),
        "area": float(values["area"]),
        "slack": None if slack == "none" else float(slack),
    }


def parse_estimate(path):
    """Worst slack of the paths that the layout estimate shows."""
    slacks = []
    for line in read_lines(path):
        if line.startswith("Path from"):
            match = ESTIMATE_PATH.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line}'")
            slacks.append(float(match.group(3)))
    if not slacks:
        raise ReportError(f"{path}: no path")
    return min(slacks)


def parse_cells(path):
    """Cell count, area and latch cells of every module."""
    modules = {}
    name = None
    for line in read_lines(path):
        header = MODULE_HEADER.match(line)
        if header:
            name = header.group(1)
            modules[name] = {"cells": None, "area": None, "latches": 0}
            continue
        if name is None or name == "design hierarchy" or not line.strip():
            continue
        total = CELL_TOTAL.match(line)
        if total:
            modules[name]["cells"] = int(total.group(1))
            modules[name]["area"] = float(total.group(2))
            continue
        cell = CELL_LINE.match(line)
        if cell and LATCH_CELL.match(cell.group(3)):
            modules[name]["latches"] += int(cell.group(1))
    modules.pop("design hierarchy", None)
    if not modules:
        raise ReportError(f"{path}: no module section")
    for module, figures in modules.items():
        if figures["cells"] is None:
            raise ReportError(f"{path}: module {module} has no cell total")
    return modules


def parse_path(path, name, lines):
    """One full path: end, start, slack and the cells on it."""
    if not lines:
        raise ReportError(f"{path}: unit {name} has no path")
    endpoint = ENDPOINT.match(lines[0])
    if not endpoint:
        raise ReportError(f"{path}: unit {name}: cannot parse '{lines[0]}'")
    start = None
    cells = []
    slack = None
    for line in lines[1:]:
        if (not line.strip() or line.lstrip().startswith("delay") or TIME_LINE.match(line)
                or DELAY_LINE.match(line)):
            continue
        match = STARTPOINT.match(line)
        if match:
            start = match.group(1)
            continue
        match = SLACK.match(line)
        if match:
            slack = float(match.group(1))
            continue
        match = STAGE.match(line)
        if not match:
            raise ReportError(f"{path}: unit {name}: cannot parse '{line}'")
        if match.group(1) != "port":
            cells.append(match.group(1))
    if start is None or slack is None:
        raise ReportError(f"{path}: unit {name}: path without start or slack")
    return {
        "end": endpoint.group(1),
        "start": start,
        "slack": slack,
        # The launching register is not a level of logic
        "depth": max(len(cells) - 1, 0),
    }


def parse_timing(path):
    """Worst path of every unit, then the worst endpoints."""
    sections = []
    endpoints = []
    current = None
    in_endpoints = False
    for line in read_lines(path):
        header = UNIT_HEADER.match(line)
        if header:
            current = {"name": header.group(1), "module": header.group(2), "lines": []}
            sections.append(current)
            in_endpoints = False
            continue
        if line == "== endpoints":
            current = None
            in_endpoints = True
            continue
        if in_endpoints:
            if not line.strip():
                continue
            match = ENDPOINT.match(line)
            if not match or match.group(3) is None:
                raise ReportError(f"{path}: cannot parse endpoint '{line}'")
            endpoints.append({"end": match.group(1), "slack": float(match.group(2)),
                              "start": match.group(3)})
        elif current is not None:
            current["lines"].append(line)
        elif line.strip():
            raise ReportError(f"{path}: text before the first section '{line}'")
    if not sections:
        raise ReportError(f"{path}: no unit section")
    if not in_endpoints:
        raise ReportError(f"{path}: no endpoint section")
    units = []
    for section in sections:
        worst = parse_path(path, section["name"], section["lines"])
        units.append({"name": section["name"], "module": section["module"], "path": worst})
    return units, endpoints


def module_figures(modules, module):
    """Sum a kept module and its parameter variants."""
    found = [figures for name, figures in modules.items()
             if name == module or name.startswith((module + "__", module + "$"))]
    if not found:
        return None
    return {key: sum(figures[key] for figures in found) for key in ("cells", "area", "latches")}


def read_run(folder):
    results = parse_results(folder / "results.rpt")
    results["estimate"] = parse_estimate(folder / "estimate.rpt")
    modules = parse_cells(folder / "cells.rpt")
    units, endpoints = parse_timing(folder / "timing.rpt")
    for unit in units:
        figures = module_figures(modules, unit["module"])
        if figures is None and len(units) == 1:
            # A unit top whose hierarchy could not be kept counts as the whole design
            figures = {"cells": results["cells"], "area": results["area"], "latches": 0}
        if figures is None:
            raise ReportError(f"{folder}: no cells of module {unit['module']}")
        unit.update(figures)
    latches = sum(figures["latches"] for figures in modules.values())
    return {"folder": folder, "results": results, "units": units, "endpoints": endpoints,
            "latches": latches}


def register_name(pin):
    """A pin name without its bit indexes, cell suffix and pin."""
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"\$_\w+_$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def failing_groups(endpoints):
    """Failing endpoints grouped by start and end register, worst first."""
    groups = {}
    for endpoint in endpoints:
        if endpoint["slack"] >= 0:
            continue
        key = (register_name(endpoint["start"]), register_name(endpoint["end"]))
        group = groups.setdefault(key, {"start": key[0], "end": key[1], "slack": 0.0, "count": 0})
        group["slack"] = min(group["slack"], endpoint["slack"])
        group["count"] += 1
    return sorted(groups.values(), key=lambda group: group["slack"])


def show_slack(value):
    return "none" if value is None else f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", nargs="+", type=Path, help="one report folder per synthesized top")
    parser.add_argument("--paths", type=int, default=10, help="failing register pairs to list per top")
    arguments = parser.parse_args()

    try:
        runs = [read_run(folder) for folder in arguments.folders]
    except ReportError as error:
        print(f"report: {error}")
        return 1

    # Unit table
    print(f"{'unit':<14}{'top':<14}{'cells':>9}{'area um2':>11}{'slack ps':>10}{'depth':>7}")
    for run in runs:
        for unit in run["units"]:
            print(f"{unit['name']:<14}{run['folder'].name:<14}{unit['cells']:>9}{unit['area']:>11.1f}"
                  f"{show_slack(unit['path']['slack']):>10}{unit['path']['depth']:>7}")

    # Totals of each top
    for run in runs:
        results = run["results"]
        print(f"total {run['folder'].name}: {results['cells']} cells, {results['registers']} registers, "
              f"area {results['area']:.1f} um2, worst setup slack {show_slack(results['slack'])} ps, "
              f"{results['estimate']:.1f} ps by the layout estimate")

    # Worst path of each unit
    for run in runs:
        for unit in run["units"]:
            path = unit["path"]
            print(f"worst {unit['name']}: {path['slack']:.1f} ps, {path['depth']} levels, "
                  f"{path['start']} -> {path['end']}")

    # Failing paths by register
    for run in runs:
        for group in failing_groups(run["endpoints"])[:arguments.paths]:
            print(f"failing {run['folder'].name}: {group['slack']:.1f} ps, {group['count']} endpoints, "
                  f"{group['start']} -> {group['end']}")

    # Latches
    latches = sum(run["latches"] for run in runs)
    if latches:
        print(f"report: {latches} latch cells in the netlists")
        return 1
    print("report: no latch cells")
    return 0


if __name__ == "__main__":
    sys.exit(main())
