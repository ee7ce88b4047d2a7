#!/usr/bin/env python3
# Size of the search unit by part

import argparse
import re
import sys
from pathlib import Path

UNIT = "tdm_search"
PARTS = [
    ("tdm_search", "unit top"),
    ("tdm_search_fe", "front end"),
    ("tdm_search_fe_bank", "front end banks"),
    ("tdm_search_rotate", "rotation"),
    ("tdm_search_loader", "loader"),
    ("tdm_search_backlog", "backlog"),
    ("tdm_search_y0_fifo", "y0 side FIFO"),
    ("tdm_search_pipe", "stage buffers"),
    ("tdm_search_stage", "stage"),
    ("tdm_search_ctx", "context queue"),
    ("tdm_search_count", "child count"),
    ("tdm_search_centre", "centre"),
    ("tdm_search_expand", "enumerator"),
    ("tdm_search_select", "selection"),
    ("tdm_search_sort8", "sort"),
    ("tdm_search_merge", "merge"),
    ("tdm_search_gather", "gather"),
]

REGISTER_CELL = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)x")
MACRO_CELL = re.compile(r"^fakeram")
VARIANT = re.compile(r"^(\w+?)(?:__\w+|\$\w+)?$")

MODULE_HEADER = re.compile(r"^=== (.+) ===$")
PORTS = re.compile(r"^\s*\d+\s+-\s+(ports|port bits)$")
CELL_TOTAL = re.compile(r"^\s*(\d+)\s+([\d.]+) cells$")
SUBMODULE_TOTAL = re.compile(r"^\s*(\d+)\s+-\s+submodules$")
SUBMODULE = re.compile(r"^\s*(\d+)\s+-\s+(\S+)$")
CELL = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$")
CHIP_AREA = re.compile(r"^\s*Chip area for (top )?module '\\?(\S+)': ([\d.]+)$")
SEQUENTIAL = re.compile(r"^\s*of which used for sequential elements: [\d.]+ \([\d.]+%\)$")
RESULT_LINE = re.compile(r"^(cells|registers|area) ([\d.]+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def parse_results(path):
    """Cells, registers and area of the whole design."""
    values = {}
    for line in read_lines(path):
        match = RESULT_LINE.match(line)
        if match:
            values[match.group(1)] = float(match.group(2))
        elif re.match(r"^(cells|registers|area) ", line):
            raise ReportError(f"{path}: cannot parse '{line}'")
    for key in ("cells", "registers", "area"):
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    return values


def parse_cells(path):
    """Own cells and submodule instances of every module, and the top."""
    modules = {}
    top = None
    module = None
    for line in read_lines(path):
        header = MODULE_HEADER.match(line)
        if header:
            name = header.group(1)
            module = None if name == "design hierarchy" else modules.setdefault(
                name, {"cells": None, "area": None, "registers": 0, "latches": 0, "macros": 0,
                       "children": {}, "in_submodules": False})
            continue
        if not line.strip() or PORTS.match(line) or SEQUENTIAL.match(line):
            continue
        chip = CHIP_AREA.match(line)
        if chip:
            if chip.group(1):
                top = chip.group(2)
            continue
        if module is None:
            # The hierarchy section repeats the cells of the whole design
            if CELL_TOTAL.match(line) or CELL.match(line):
                continue
            raise ReportError(f"{path}: cannot parse '{line}'")

        # Sort each line of a module section
        total = CELL_TOTAL.match(line)
        if total:
            module["cells"] = int(total.group(1))
            module["area"] = float(total.group(2))
            continue
        if SUBMODULE_TOTAL.match(line):
            module["in_submodules"] = True
            continue
        child = SUBMODULE.match(line)
        if child and module["in_submodules"]:
            module["children"][child.group(2)] = int(child.group(1))
            continue
        cell = CELL.match(line)
        if cell and not module["in_submodules"]:
            count = int(cell.group(1))
            if REGISTER_CELL.match(cell.group(3)):
                module["registers"] += count
            if LATCH_CELL.match(cell.group(3)):
                module["latches"] += count
            if MACRO_CELL.match(cell.group(3)):
                module["macros"] += count
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")

    # Check what every module section gave
    if not modules:
        raise ReportError(f"{path}: no module section")
    if top is None or top not in modules:
        raise ReportError(f"{path}: no top module")
    for name, figures in modules.items():
        if figures["cells"] is None:
            raise ReportError(f"{path}: module {name} has no cell total")
        for child in figures["children"]:
            if child not in modules:
                raise ReportError(f"{path}: module {name} holds {child}, which has no section")
    return modules, top


def instance_counts(modules, top):
    """Instances of every module below the top."""
    counts = {}

    def visit(name, times):
        counts[name] = counts.get(name, 0) + times
        for child, number in modules[name]["children"].items():
            visit(child, times * number)

    visit(top, 1)
    return counts


def base_name(module):
    match = VARIANT.match(module)
    return match.group(1) if match else module


def part_figures(modules, counts, top, kept):
    """Figures of every part, over all its variants and instances."""
    known = [module for module, _ in PARTS if module in kept]
    parts = {}
    for name, times in counts.items():
        if name == top:
            continue
        base = base_name(name)
        if base not in known:
            raise ReportError(f"module {name} is not a kept part of {UNIT}")
        figures = modules[name]
        part = parts.setdefault(base, {"cells": 0, "registers": 0, "area": 0.0, "macros": 0,
                                       "latches": 0, "instances": 0})
        for key in ("cells", "registers", "area", "macros", "latches"):
            part[key] += figures[key] * times
        part["instances"] += times
    for module in known:
        if module not in parts:
            raise ReportError(f"no cells of {module}, whose hierarchy was not kept")
    return parts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=Path, help="report folder of the search unit run")
    parser.add_argument("parts", nargs="*", help="parts kept in the run, without the tdm_search_ prefix")
    arguments = parser.parse_args()

    # Check the kept parts against the known ones
    known = [module for module, _ in PARTS]
    kept = {UNIT} | {f"{UNIT}_{part}" for part in arguments.parts}
    unknown = sorted(kept - set(known))
    if unknown:
        print(f"search parts: unknown parts {' '.join(unknown)}")
        return 1

    try:
        print(f"search parts: reading {arguments.folder}")
        results = parse_results(arguments.folder / "results.rpt")
        modules, top = parse_cells(arguments.folder / "cells.rpt")
        counts = instance_counts(modules, top)
        parts = part_figures(modules, counts, top, kept)
    except ReportError as error:
        print(f"search parts: {error}")
        return 1

    # Unit and design totals
    unit = {key: sum(part[key] for part in parts.values())
            for key in ("cells", "registers", "area", "macros", "latches")}
    wrapper = modules[top]
    design = {key: unit[key] + wrapper[key] for key in ("cells", "registers", "area")}

    # Table by part
    print(f"{'part':<18}{'module':<22}{'inst':>5}{'cells':>10}{'registers':>11}{'area um2':>12}"
          f"{'macros':>8}{'share':>8}")
    for module, label in PARTS:
        if module not in kept:
            continue
        part = parts[module]
        share = 100.0 * part["area"] / unit["area"]
        print(f"{label:<18}{module:<22}{part['instances']:>5}{part['cells']:>10}{part['registers']:>11}"
              f"{part['area']:>12.1f}{part['macros']:>8}{share:>7.1f}%")
    print(f"{'total':<18}{UNIT:<22}{1:>5}{unit['cells']:>10}{unit['registers']:>11}"
          f"{unit['area']:>12.1f}{unit['macros']:>8}{100.0:>7.1f}%")
    print(f"testbench top {top}: {wrapper['cells']} cells, {wrapper['registers']} registers, "
          f"area {wrapper['area']:.1f} um2")

    # Check the parts against the whole design
    status = 0
    if design["cells"] != results["cells"] or design["registers"] != results["registers"]:
        print(f"search parts: the parts give {design['cells']} cells and {design['registers']} registers, "
              f"the design {results['cells']:.0f} and {results['registers']:.0f}")
        status = 1
    if abs(design["area"] - results["area"]) > 0.001 * results["area"]:
        print(f"search parts: the parts give {design['area']:.1f} um2, the design {results['area']:.1f}")
        status = 1
    if unit["latches"] or wrapper["latches"]:
        print(f"search parts: {unit['latches'] + wrapper['latches']} latch cells in the netlist")
        status = 1
    if status == 0:
        print("search parts: parts add up to the design totals")
    return status


if __name__ == "__main__":
    sys.exit(main())
