#!/usr/bin/env python3
"""Regression runner."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import time
import tomllib
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MANIFEST_GLOB = "dv/**/tests.toml"
KNOWN_ISSUES = "doc/known_issues.rst"
KNOWN_SECTION = "Failing tests"
VERILATOR_SECTION = "Failing on Verilator only"
DEFAULT_TIMEOUT = 300
DEFAULT_SEED = 1
ENTRY_KEYS = {
    "name",
    "toplevel",
    "pytest",
    "module",
    "unit",
    "files",
    "sources",
    "pythonpath",
    "parameters",
    "defines",
    "filter",
    "seed",
    "timeout",
    "random_init",
}


@dataclass
class Entry:
    name: str
    manifest: Path
    toplevel: str | None = None
    pytest: list[str] = field(default_factory=list)
    module: str | None = None
    unit: str | None = None
    files: list[str] = field(default_factory=list)
    sources: list[str] = field(default_factory=list)
    pythonpath: list[str] = field(default_factory=list)
    parameters: dict = field(default_factory=dict)
    defines: list[str] = field(default_factory=list)
    filter: str | None = None
    seed: int = DEFAULT_SEED
    timeout: int = DEFAULT_TIMEOUT
    random_init: int | None = None


@dataclass
class Case:
    name: str
    status: str
    message: str = ""


@dataclass
class Outcome:
    entry: Entry
    cases: list[Case]
    seconds: float
    log: Path


def base_files():
    """Package and interface files, as the shipped build lists them."""
    lines = (ROOT / "rtl/tdm_top.f").read_text().splitlines()
    return [line.strip() for line in lines if re.match(r"\s*rtl/(pkg|if)/", line)]


def unit_files(unit):
    """Everything a unit testbench needs below its own testbench top."""
    return base_files() + [
        "-f", "rtl/common/common.f",
        "-f", "rtl/checkers/tdm_common_checkers.f",
        "-f", f"rtl/{unit}/tdm_{unit}.f",
        "-f", f"rtl/checkers/tdm_{unit}_checkers.f",
    ]


def load_manifests():
    entries = []
    names = set()
    for manifest in sorted(ROOT.glob(MANIFEST_GLOB)):
        relative = manifest.relative_to(ROOT)
        with open(manifest, "rb") as handle:
            table = tomllib.load(handle)
        for item in table.get("test", []):
            unknown = set(item) - ENTRY_KEYS
            if unknown:
                sys.exit(f"{relative}: unknown keys {sorted(unknown)} in test {item.get('name')}")
            if "name" not in item or ("toplevel" in item) == ("pytest" in item):
                sys.exit(f"{relative}: every test needs a name and either a toplevel or pytest paths")
            if item["name"] in names:
                sys.exit(f"{relative}: test name {item['name']} is used twice")
            names.add(item["name"])
            entries.append(Entry(manifest=relative, **item))
    return entries


def load_known_failures(section=KNOWN_SECTION):
    """Test names listed as bullets under a heading of the known-issues list."""
    path = ROOT / KNOWN_ISSUES
    if not path.exists():
        return {}
    lines = path.read_text().splitlines()
    known = {}
    inside = False
    for number, line in enumerate(lines):
        underline = lines[number + 1] if number + 1 < len(lines) else ""
        if re.fullmatch(r"[-=~^]{3,}", underline.strip()):
            inside = line.strip() == section
            continue
        match = re.match(r"\*\s+``([^`]+)``\s*:?\s*(.*)", line) if inside else None
        if match:
            known[match.group(1)] = match.group(2)
    return known


def read_results(path, with_class):
    cases = []
    tree = ElementTree.parse(path)
    for testcase in tree.getroot().iter("testcase"):
        name = testcase.get("name")
        if with_class and testcase.get("classname"):
            name = f"{testcase.get('classname')}.{name}"
        failure = testcase.find("failure")
        if failure is None:
            failure = testcase.find("error")
        if failure is not None:
            message = (failure.get("message") or failure.text or "").strip().splitlines()
            cases.append(Case(name, "failed", message[0] if message else ""))
        elif testcase.find("skipped") is not None:
            cases.append(Case(name, "skipped"))
        else:
            cases.append(Case(name, "passed"))
    return cases


def run_entry(entry, sim, build_root, threads):
    build = build_root / entry.name
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    log = build / "sim.log"
    results.unlink(missing_ok=True)

    environment = dict(os.environ)
    environment["TDM_BUILD_DIR"] = str(build)
    paths = [str(ROOT / path) for path in entry.pythonpath]
    if environment.get("PYTHONPATH"):
        paths.append(environment["PYTHONPATH"])
    environment["PYTHONPATH"] = os.pathsep.join(paths)

    if entry.pytest:
        # Python tests of the model
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                   f"--junitxml={results}"] + entry.pytest
        if entry.filter:
            command += ["-k", entry.filter]
    else:
        # Simulator command
        command = shlex.split(sim) + ["--top", entry.toplevel, "--seed", str(entry.seed),
                                      "--threads", str(threads)]
        if entry.module:
            command.append("--cocotb")
        for name, value in entry.parameters.items():
            command += ["--param", f"{name}={value}"]
        for define in entry.defines:
            command += ["--define", define]
        if entry.random_init is not None:
            command += ["--random-init", str(entry.random_init)]
        command.append("--")
        if entry.unit:
            command += unit_files(entry.unit)
        command += entry.files + entry.sources

    # cocotb settings
    if entry.module:
        environment.update({
            "COCOTB_TEST_MODULES": entry.module,
            "COCOTB_RESULTS_FILE": str(results),
            "COCOTB_RANDOM_SEED": str(entry.seed),
        })
        if entry.filter:
            environment["COCOTB_TEST_FILTER"] = entry.filter

    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=entry.timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
    seconds = time.monotonic() - start

    # Judge the run: a missing result, a crash or a time-out is a failure
    cases = []
    reads_results = bool(entry.module or entry.pytest)
    if reads_results:
        if results.exists():
            try:
                cases = read_results(results, with_class=bool(entry.pytest))
            except ElementTree.ParseError as error:
                cases.append(Case("results", "failed", f"unreadable results file: {error}"))
            if not cases:
                cases.append(Case("results", "failed", "no test case ran"))
        elif not timed_out and code == 0:
            cases.append(Case("results", "failed", "no results file"))
    elif code == 0:
        cases.append(Case("testbench", "passed"))
    if timed_out:
        cases.append(Case("run", "failed", f"timed out after {entry.timeout} s"))
    elif code != 0:
        # pytest exits with 1 for the failures that its results already hold
        explained = entry.pytest and any(case.status == "failed" for case in cases)
        if not explained:
            cases.append(Case("run", "failed", f"exit status {code}, an assertion, error or crash"))
    for case in cases:
        case.name = f"{entry.name}.{case.name}"
    return Outcome(entry, cases, seconds, log)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--tests", default="*", help="glob patterns of test names, comma separated")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    arguments = parser.parse_args()

    entries = load_manifests()
    patterns = arguments.tests.split(",")
    entries = [entry for entry in entries
               if any(fnmatch.fnmatch(entry.name, pattern) for pattern in patterns)]
    if arguments.list:
        for entry in entries:
            print(f"{entry.name:32} {entry.toplevel or 'pytest':28} {entry.manifest}")
        return 0
    if not entries:
        print("no test matches")
        print("0 passed, 0 failed")
        return 1

    known = load_known_failures()
    jobs = max(1, min(arguments.jobs, len(entries)))
    threads = max(1, (os.cpu_count() or 1) // jobs)
    build_root = ROOT / arguments.build

    # Start the longest tests first
    entries.sort(key=lambda entry: -entry.timeout)
    print(f"running {len(entries)} test{'s' if len(entries) > 1 else ''} on {jobs} "
          f"worker{'s' if jobs > 1 else ''}", flush=True)

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_entry, entry, arguments.sim, build_root, threads)
                   for entry in entries]
        for done, future in enumerate(concurrent.futures.as_completed(futures), start=1):
            outcome = future.result()
            outcomes.append(outcome)
            failed = [case for case in outcome.cases if case.status == "failed"]
            word = "FAIL" if failed else "PASS"
            counts = ", ".join(f"{sum(case.status == status for case in outcome.cases)} {status}"
                               for status in ("passed", "failed", "skipped"))
            print(f"[{done}/{len(entries)}] {word} {outcome.entry.name} ({counts}) "
                  f"{outcome.seconds:.1f} s", flush=True)
            for case in failed:
                print(f"    {case.name}: {case.message}", flush=True)
            if failed:
                shown = outcome.log.relative_to(ROOT) if outcome.log.is_relative_to(ROOT) else outcome.log
                print(f"    log: {shown}", flush=True)

    # Sort known failures from new ones
    passed = failed = skipped = 0
    expected = []
    fixed = []
    new_failures = []
    for outcome in outcomes:
        entry_known = outcome.entry.name in known
        entry_failed = any(case.status == "failed" for case in outcome.cases)
        for case in outcome.cases:
            is_known = entry_known or case.name in known
            if case.status == "failed" and is_known:
                expected.append(case.name)
            elif case.status == "failed":
                failed += 1
                new_failures.append(case.name)
            elif case.status == "skipped":
                skipped += 1
            else:
                passed += 1
                if case.name in known:
                    fixed.append(case.name)
        if entry_known and not entry_failed:
            fixed.append(outcome.entry.name)

    print()
    for name in sorted(expected):
        print(f"expected failure: {name}")
    for name in sorted(fixed):
        print(f"known failure passed: {name} (remove it from {KNOWN_ISSUES})")
    for name in sorted(new_failures):
        print(f"failed: {name}")
    summary = f"{passed} passed, {failed} failed"
    if skipped:
        summary += f", {skipped} skipped"
    print(summary, flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
