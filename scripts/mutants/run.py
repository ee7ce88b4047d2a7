#!/usr/bin/env python3
"""Mutant runner."""

import argparse
import concurrent.futures
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
PROOFS = ROOT / "dv/mutants/proofs/proofs.tsv"
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed")


def load_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith(("#", "id\t")):
            continue
        fields = line.split("\t")
        keys = ("id", "unit", "kind", "file", "line", "old", "new", "test", "operator")
        rows.append(dict(zip(keys, fields)))
    return rows


def load_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line and not line.startswith("#"):
                identifier, reason = line.split("\t", 1)
                waivers[identifier] = reason
    return waivers


def load_proofs():
    proofs = {}
    if PROOFS.exists():
        for line in PROOFS.read_text().splitlines():
            if line and not line.startswith("#"):
                identifier, path = line.split("\t", 1)
                proofs[identifier] = path
    return proofs


def prove(identifier, path, build, timeout):
    """Run the row's equivalence proof, which passes only with exit 0 and PASS."""
    log = build / f"{identifier}.proof.log"
    command = ["eqy", "-f", "-d", str(build / f"proof_{identifier}"), path]
    code = run(command, ROOT, log, timeout)
    return code == 0 and "PASS" in log.read_text(), log


def copy_tree(destination):
    """Copy the tracked and untracked source files, without build output."""
    listed = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        cwd=ROOT, check=True, capture_output=True, text=True,
    ).stdout.splitlines()
    if destination.exists():
        shutil.rmtree(destination)
    for name in listed:
        source = ROOT / name
        if source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply(row, tree):
    """Apply the row's fault to the copy; None when its line is gone."""
    path = tree / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if number < len(lines) and lines[number].strip() == row["old"]:
        index = number
    elif len(matches) == 1:
        index = matches[0]
    else:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def run(command, cwd, log, timeout):
    with log.open("a") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        try:
            return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write("time-out\n")
            return None


def run_tests(tests, tree, log, timeout, jobs=1):
    """Run tests in a copy and return the passed and failed counts, or None without a summary."""
    command = ["python3", "dv/run_tests.py", "--sim", "tools/sim.sh", "--jobs", str(jobs),
               "--build", "build/test", "--tests", ",".join(tests)]
    code = run(command, tree, log, timeout)
    if code is None:
        return None
    counts = [SUMMARY.match(line) for line in log.read_text().splitlines()]
    counts = [match for match in counts if match]
    return (int(counts[-1].group(1)), int(counts[-1].group(2))) if counts else None


def baseline(rows, build, timeout, jobs):
    """Run every test of the rows on an unchanged copy, because a test that fails there kills nothing."""
    tests = sorted({test for row in rows for test in row["test"].split(",")})
    tree = build / "baseline"
    copy_tree(tree)
    log = build / "baseline.log"
    log.write_text("")
    counts = run_tests(tests, tree, log, timeout, jobs)
    if counts is None:
        return f"no result, see {log.relative_to(ROOT)}"
    if counts[1] > 0:
        return f"{counts[1]} failed on the unchanged design, see {log.relative_to(ROOT)}"
    return None


def run_row(row, build, timeout):
    tree = build / row["id"]
    copy_tree(tree)
    log = build / f"{row['id']}.log"
    log.write_text("")
    if apply(row, tree) is None:
        return row, "line gone", log

    # Check that the copy builds, errors only
    top = "search" if row["unit"] == "search_pipe" else row["unit"]
    lint = ["make", "--no-print-directory", f"lint-tdm_{top}-shipped",
            "VERILATOR_LINT=verilator --lint-only -Wno-fatal", "SLANG_LINT=true"]
    if run(lint, tree, log, timeout) != 0:
        return row, "does not build", log

    # Run the catching tests, a failure kills the mutant
    tests = row["test"].split(",")
    for test in tests:
        counts = run_tests([test], tree, log, timeout)
        if counts is None:
            return row, "no result or time-out", log
        if counts[1] > 0:
            # A test stopped by the runner's wall-clock limit kills nothing
            if "timed out after" in log.read_text():
                return row, "time-out", log
            return row, f"killed by {test}", log
    return row, "survived", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="units whose rows run, separated by spaces")
    parser.add_argument("--ids", default="", help="only these rows, separated by spaces")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=1800)
    arguments = parser.parse_args()

    units = set(arguments.units.split())
    rows = [row for row in load_rows() if row["unit"] in units]
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids.split()]
    skipped = [row for row in load_rows() if row["unit"] not in units]
    waivers = load_waivers()
    proofs = load_proofs()
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
        return 1
    build = ROOT / arguments.build
    build.mkdir(parents=True, exist_ok=True)
    print(f"mutants: {len(rows)} rows of units {' '.join(sorted(units)) or 'none'}, "
          f"{len(skipped)} rows of other units left out")

    # Check that every test of the rows passes without a fault
    failure = baseline(rows, build, arguments.timeout, arguments.jobs) if rows else None
    if failure:
        print(f"mutants: baseline tests: {failure}")
        return 1
    print("mutants: baseline tests pass on the unchanged design", flush=True)

    tally = {"killed": 0, "proved": 0, "waived": 0, "not": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_row, row, build, arguments.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, result, log = future.result()
            if result == "survived" and row["id"] in proofs:
                proved, log = prove(row["id"], proofs[row["id"]], build, arguments.timeout)
                result = "proved equivalent" if proved else "survived, proof failed"
            waived = row["id"] in waivers
            line = f"mutants: {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {result}"
            if result == "survived" and waived:
                tally["waived"] += 1
                line += f" (waived: {waivers[row['id']]})"
            elif result.startswith(("killed", "proved")):
                tally[result.split()[0]] += 1
            else:
                tally["not"] += 1
                line += f", see {log.relative_to(ROOT)}"
            print(line, flush=True)

    print(f"mutants: {tally['killed']} killed, {tally['proved']} proved equivalent, {tally['waived']} waived, "
          f"{tally['not']} not")
    return 1 if tally["not"] else 0


if __name__ == "__main__":
    sys.exit(main())
