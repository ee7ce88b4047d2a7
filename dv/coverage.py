#!/usr/bin/env python3
"""Coverage runner."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import tomllib
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402
from run_tests import ROOT, Case  # noqa: E402

EXCLUSIONS = ROOT / "dv/coverage/exclusions.toml"
COVER_FILE_GLOB = "rtl/checkers/tdm_cover_*.sv"
RTL_DIR = "rtl/"
NOT_RTL = ("rtl/checkers/", "rtl/lint/")
DEFAULT_TARGET = 90.0
VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")

# Verilator warnings are the lint's business, here they only fill the log
VERILATOR_OPTIONS = [
    "--timescale", "1ns/1ps",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]

# The top model is about 110 MB of C++. -O1 compiles its evaluation code in about half the time of the
# default -Os, and the set-up code, which runs once, is left unoptimized because its coverage set-up is one
# function that takes GCC over 15 minutes at -O1 and half a minute at -O0.
MAKE_OPTIONS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# The models that hold tdm_qr have files of about 15 MB of C++, each of which takes the compiler about
# 7.5 GB, and eight of them at once run the machine out of memory. A wrapper of the compiler holds every
# such file to a number of slots that the free memory allows, and leaves the smaller files to the job
# server alone.
COMPILE_WRAPPER = ROOT / "dv/coverage_compile.py"
LARGE_COMPILE_GB = 8
MEMORY_RESERVE_GB = 4

print_lock = threading.Lock()
children = set()


def say(text):
    with print_lock:
        print(text, flush=True)


@dataclass
class Build:
    name: str
    toplevel: str
    cocotb: bool
    sources: list[str]
    parameters: dict
    defines: list[str]
    entries: list = field(default_factory=list)
    error: str = ""
    seconds: float = 0.0

    @property
    def folder(self):
        return build_root / "models" / self.name

    @property
    def binary(self):
        return self.folder / "obj" / "Vtop"


@dataclass
class Run:
    entry: object
    cases: list[Case]
    seconds: float
    log: Path
    data: Path | None


build_root = ROOT / "build/coverage"


# Exclusions
def load_exclusions():
    """Every exclusion as a Verilator control line, each resolved to the line that holds its text."""
    with open(EXCLUSIONS, "rb") as handle:
        table = tomllib.load(handle)
    rules = []
    records = []
    for item in table.get("exclude", []):
        path = item.get("file", "")
        reason = item.get("reason", "").strip()
        if not path or not reason:
            sys.exit(f"{EXCLUSIONS.relative_to(ROOT)}: every exclusion needs a file and a reason")
        source = ROOT / path
        if not source.exists():
            sys.exit(f"{EXCLUSIONS.relative_to(ROOT)}: {path} does not exist")
        match = item.get("match")
        if match is None:
            rules.append(f'coverage_off -file "*{path}"')
            records.append((path, None, reason))
            continue
        text = source.read_text().splitlines()
        lines = [number for number, line in enumerate(text, start=1) if match in line]
        if len(lines) != 1:
            sys.exit(f"{EXCLUSIONS.relative_to(ROOT)}: '{match}' is on {len(lines)} lines of {path}, "
                     "it must name exactly one")
        first = last = lines[0]

        # Extend to the first line at or after it that holds the closing text
        through = item.get("through")
        if through is not None:
            ends = [number for number, line in enumerate(text, start=1) if number >= first and through in line]
            if not ends:
                sys.exit(f"{EXCLUSIONS.relative_to(ROOT)}: '{through}' follows no '{match}' in {path}")
            last = ends[0]
        span = str(first) if first == last else f"{first}-{last}"
        rules.append(f'coverage_off -file "*{path}" -lines {span}')
        records.append((path, span, reason))
    return rules, records


def write_control_file(rules):
    path = build_root / "exclusions.vlt"
    path.write_text("`verilator_config\n" + "".join(rule + "\n" for rule in rules))
    return path


# Builds
def entry_sources(entry):
    sources = run_tests.unit_files(entry.unit) if entry.unit else []
    return sources + entry.files + entry.sources


def group_builds(entries):
    """One model per top, file list, parameter set and define set, shared by its tests."""
    builds = {}
    for entry in entries:
        sources = entry_sources(entry)
        key = repr((entry.toplevel, bool(entry.module), sources, sorted(entry.parameters.items()),
                    sorted(entry.defines)))
        if key not in builds:
            digest = hashlib.sha1(key.encode()).hexdigest()[:6]
            builds[key] = Build(f"{entry.toplevel}-{digest}", entry.toplevel, bool(entry.module),
                                sources, dict(entry.parameters), list(entry.defines))
        builds[key].entries.append(entry)
    return list(builds.values())


def verilate_command(build, control):
    command = [VERILATOR, "-cc", "--exe", "-Mdir", str(build.folder / "obj"),
               "--top-module", build.toplevel, "--prefix", "Vtop", "-o", "Vtop"]
    command += VERILATOR_OPTIONS
    if build.cocotb:
        library = subprocess.check_output(["cocotb-config", "--lib-dir"], text=True).strip()
        main = subprocess.check_output(["cocotb-config", "--share"], text=True).strip()
        command += ["--vpi", "--public-flat-rw",
                    "-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator"]
    else:
        command += ["--timing", "--main"]
    for name, value in build.parameters.items():
        command.append(f"-G{name}={value}")
    for define in build.defines:
        command.append(f"-D{define}")
    command.append(str(control))
    command += build.sources
    if build.cocotb:
        command.append(f"{main}/lib/verilator/verilator.cpp")
    return command


class JobServer:
    """A make job server shared by every model build, so that all compiles together keep to the job count."""

    def __init__(self, jobs):
        self.path = build_root / "jobserver.fifo"
        self.path.unlink(missing_ok=True)
        os.mkfifo(self.path)
        self.handle = os.open(self.path, os.O_RDWR)
        os.write(self.handle, b"+" * max(0, jobs - 1))
        self.jobs = jobs

    def flags(self):
        return f"-j{self.jobs} --jobserver-auth=fifo:{self.path}"

    def close(self):
        os.close(self.handle)
        self.path.unlink(missing_ok=True)


def run_logged(command, log, environment=None, timeout=None):
    with open(log, "a") as handle:
        handle.write(" ".join(shlex.quote(str(word)) for word in command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        children.add(process.pid)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        finally:
            children.discard(process.pid)


def stop(number, frame):
    """Take down every compile and simulation still running, each in its own process group."""
    for pid in list(children):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + number)


def first_error(log):
    for line in log.read_text(errors="replace").splitlines():
        if re.match(r"%Error|.*error:|make.*Error", line):
            return line.strip()[:200]
    return "see the log"


class Runtime:
    """Verilator's run-time library, compiled by the first cocotb model and copied into the others."""

    NAMES = ("verilated", "verilated_cov", "verilated_covergroup", "verilated_dpi", "verilated_threads",
             "verilated_vpi")

    def __init__(self):
        self.ready = threading.Event()
        self.folder = build_root / "runtime"
        self.donor = None

    def claim(self, build):
        with print_lock:
            if self.donor is None:
                self.donor = build.name
            return self.donor == build.name

    def publish(self, objects):
        shutil.rmtree(self.folder, ignore_errors=True)
        self.folder.mkdir(parents=True)
        if all((objects / f"{name}.o").exists() for name in self.NAMES):
            for name in self.NAMES:
                shutil.copy(objects / f"{name}.o", self.folder)
        self.ready.set()

    def install(self, objects):
        """Copy the objects and make them newer than the model's makefile, which they depend on."""
        self.ready.wait()
        for name in self.NAMES:
            if not (self.folder / f"{name}.o").exists():
                return
        for name in self.NAMES:
            shutil.copy(self.folder / f"{name}.o", objects)
            os.utime(objects / f"{name}.o")


def compile_slots():
    """Large compiles that fit in the memory available now, at least one."""
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            available = int(line.split()[1]) / (1024 * 1024)
            return max(1, int((available - MEMORY_RESERVE_GB) // LARGE_COMPILE_GB)), available
    raise RuntimeError("no MemAvailable line in /proc/meminfo")


def build_model(build, control, jobserver, runtime):
    start = time.monotonic()
    build.folder.mkdir(parents=True, exist_ok=True)
    log = build.folder / "build.log"
    log.write_text("")
    build.binary.unlink(missing_ok=True)
    objects = build.folder / "obj"
    donor = build.cocotb and runtime.claim(build)

    # Verilate
    if run_logged(verilate_command(build, control), log) != 0:
        build.error = f"Verilator refused it: {first_error(log)}"
        build.seconds = time.monotonic() - start
        if donor:
            runtime.publish(objects)
        return build

    # Compile through the shared job server
    if build.cocotb and not donor:
        runtime.install(objects)
    environment = dict(os.environ, MAKEFLAGS=jobserver.flags())
    command = ["make", "-C", str(objects), "-f", "Vtop.mk"] + MAKE_OPTIONS
    command.append(f"CXX={sys.executable} {COMPILE_WRAPPER} c++")
    if run_logged(command, log, environment) != 0 or not build.binary.exists():
        build.error = f"the C++ model did not compile: {first_error(log)}"
    if donor:
        runtime.publish(objects)
    build.seconds = time.monotonic() - start
    return build


# Tests
def run_entry(entry, build, timeout_scale):
    folder = build_root / "tests" / entry.name
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    data = folder / "coverage.dat"
    log = folder / "sim.log"
    for path in (results, data):
        path.unlink(missing_ok=True)
    log.write_text("")

    environment = dict(os.environ)
    environment["TDM_BUILD_DIR"] = str(folder)
    paths = [str(ROOT / path) for path in entry.pythonpath]
    if environment.get("PYTHONPATH"):
        paths.append(environment["PYTHONPATH"])
    environment["PYTHONPATH"] = os.pathsep.join(paths)

    # cocotb settings
    if entry.module:
        libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
        entry_point = subprocess.check_output(["cocotb-config", "--pygpi-entry-point"], text=True).strip()
        environment.update({
            "COCOTB_TOPLEVEL": entry.toplevel,
            "COCOTB_TEST_MODULES": entry.module,
            "COCOTB_RESULTS_FILE": str(results),
            "COCOTB_RANDOM_SEED": str(entry.seed),
            "PYGPI_PYTHON_BIN": sys.executable,
            "GPI_USERS": f"{libpython};{entry_point}",
        })
        environment.pop("COCOTB_TEST_FILTER", None)
        if entry.filter:
            environment["COCOTB_TEST_FILTER"] = entry.filter

    command = [str(build.binary), f"+verilator+coverage+file+{data}", f"+verilator+seed+{entry.seed}"]
    timeout = int(entry.timeout * timeout_scale)
    start = time.monotonic()
    code = run_logged(command, log, environment, timeout)
    seconds = time.monotonic() - start

    # Judge the run as the regression does
    cases = []
    if entry.module:
        if results.exists():
            try:
                cases = run_tests.read_results(results, with_class=False)
            except ElementTree.ParseError as error:
                cases.append(Case("results", "failed", f"unreadable results file: {error}"))
            if not cases:
                cases.append(Case("results", "failed", "no test case ran"))
        elif code == 0:
            cases.append(Case("results", "failed", "no results file"))
    elif code == 0:
        cases.append(Case("testbench", "passed"))
    if code is None:
        cases.append(Case("run", "failed", f"timed out after {timeout} s"))
    elif code != 0:
        cases.append(Case("run", "failed", f"exit status {code}, an assertion, error or crash"))
    for case in cases:
        case.name = f"{entry.name}.{case.name}"
    failed = any(case.status == "failed" for case in cases)
    return Run(entry, cases, seconds, log, None if failed or not data.exists() else data)


# Coverage data
def read_points(path):
    """Coverage points of a Verilator data file as dictionaries of their keys, with the count."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_info(path):
    """Line and branch counts per source file of an lcov file."""
    files = {}
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("SF:"):
            current = files.setdefault(line[3:], {"lines": {}, "branches": {}})
        elif line.startswith("DA:") and current is not None:
            number, count = line[3:].split(",")[:2]
            lines = current["lines"]
            lines[int(number)] = lines.get(int(number), 0) + int(count)
        elif line.startswith("BRDA:") and current is not None:
            number, block, branch, count = line[5:].split(",", 3)
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            current["branches"][key] = current["branches"].get(key, 0) + hits
    return files


def unit_of(path):
    if not path.startswith(RTL_DIR) or path.startswith(NOT_RTL):
        return None
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def ranges(numbers):
    numbers = sorted(set(numbers))
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(low) if low == high else f"{low}-{high}" for low, high in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    global build_root
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--tests", default="*", help="glob patterns of test names, comma separated")
    parser.add_argument("--target", type=float, default=DEFAULT_TARGET, help="percent of lines and branches")
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="factor on every test's time-out")
    parser.add_argument("--list", action="store_true", help="list the models and their tests and stop")
    arguments = parser.parse_args()
    build_root = ROOT / arguments.build
    build_root.mkdir(parents=True, exist_ok=True)
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    # Select the simulator tests
    patterns = arguments.tests.split(",")
    entries = [entry for entry in run_tests.load_manifests()
               if any(fnmatch.fnmatch(entry.name, pattern) for pattern in patterns)]
    skipped = [entry.name for entry in entries if entry.pytest]
    entries = [entry for entry in entries if entry.toplevel]
    builds = group_builds(entries)
    if arguments.list:
        for build in builds:
            print(f"{build.name:32} {', '.join(entry.name for entry in build.entries)}")
        return 0
    if not entries:
        print("no simulator test matches")
        return 1

    # Resolve the exclusions
    rules, exclusions = load_exclusions()
    control = write_control_file(rules)
    say(f"coverage: {len(entries)} tests on {len(builds)} models, {len(exclusions)} exclusions, "
        f"{arguments.jobs} jobs")
    if skipped:
        say(f"coverage: not simulated, no RTL: {', '.join(skipped)}")

    # Build the models, the longest test load first, and start each one's tests as soon as it is built.
    # The model with the shortest tests, likely the smallest, goes first of all, because the others wait for
    # its run-time library.
    builds.sort(key=lambda build: -sum(entry.timeout for entry in build.entries))
    donor = min((build for build in builds if build.cocotb),
                key=lambda build: sum(entry.timeout for entry in build.entries), default=None)
    builds.sort(key=lambda build: build is not donor)
    known = run_tests.load_known_failures()
    verilator_known = run_tests.load_known_failures(run_tests.VERILATOR_SECTION)
    jobserver = JobServer(arguments.jobs)
    slots, available = compile_slots()
    slot_folder = build_root / "compile_slots"
    slot_folder.mkdir(exist_ok=True)
    os.environ["TDM_COMPILE_SLOTS"] = str(slots)
    os.environ["TDM_COMPILE_SLOT_DIR"] = str(slot_folder)
    say(f"coverage: {slots} large compiles at a time, {available:.1f} GB of memory available")
    runtime = Runtime()
    runs = []
    failed_builds = []
    start = time.monotonic()
    total = len(entries)
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
            pending = {pool.submit(build_model, build, control, jobserver, runtime) for build in builds}
            while pending:
                done, pending = concurrent.futures.wait(pending,
                                                        return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    result = future.result()
                    if isinstance(result, Build):
                        if result.error:
                            failed_builds.append(result)
                            say(f"build FAIL {result.name} ({result.seconds:.0f} s): {result.error}")
                            say(f"    log: {(result.folder / 'build.log').relative_to(ROOT)}")
                            continue
                        say(f"build done {result.name} ({result.seconds:.0f} s), "
                            f"{len(result.entries)} tests")
                        # Longest tests first
                        for entry in sorted(result.entries, key=lambda entry: -entry.timeout):
                            pending.add(pool.submit(run_entry, entry, result, arguments.timeout_scale))
                        continue
                    runs.append(result)
                    failures = [case for case in result.cases if case.status == "failed"]
                    counts = ", ".join(f"{sum(case.status == status for case in result.cases)} {status}"
                                       for status in ("passed", "failed", "skipped"))
                    say(f"[{len(runs)}/{total}] {'FAIL' if failures else 'PASS'} {result.entry.name} "
                        f"({counts}) {result.seconds:.1f} s")
                    for case in failures:
                        say(f"    {case.name}: {case.message}")
                    if failures:
                        say(f"    log: {result.log.relative_to(ROOT)}")
    finally:
        jobserver.close()
    say(f"coverage: simulation done after {time.monotonic() - start:.0f} s")

    # Merge the data of the passing tests
    data = [str(run.data) for run in runs if run.data]
    merged = build_root / "merged.dat"
    info = build_root / "merged.info"
    annotated = build_root / "annotated"
    for path in (merged, info):
        path.unlink(missing_ok=True)
    if not data:
        say("coverage: no passing test left coverage data")
        return 1
    say(f"coverage: merging {len(data)} data files")
    merge_log = build_root / "merge.log"
    merge_log.write_text("")
    steps = [
        [VERILATOR_COVERAGE, "--write", str(merged)] + data,
        [VERILATOR_COVERAGE, "--write-info", str(info), str(merged)],
        [VERILATOR_COVERAGE, "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
    ]
    for step in steps:
        if run_logged(step, merge_log) != 0:
            say(f"coverage: {Path(step[0]).name} failed, see {merge_log.relative_to(ROOT)}")
            return 1

    # Sum lines and branches per unit
    units = {}
    missed = {}
    for path, counts in read_info(info).items():
        unit = unit_of(path)
        if unit is None:
            continue
        figures = units.setdefault(unit, [0, 0, 0, 0])
        figures[0] += sum(1 for count in counts["lines"].values() if count)
        figures[1] += len(counts["lines"])
        figures[2] += sum(1 for count in counts["branches"].values() if count)
        figures[3] += len(counts["branches"])
        lines = [number for number, count in counts["lines"].items() if not count]
        branches = sorted({number for (number, _, _), count in counts["branches"].items() if not count})
        if lines or branches:
            missed[path] = (lines, branches)

    # Cover points of the bound cover checkers
    cover_points = {}
    for point in read_points(merged):
        path = point.get("f", "")
        if fnmatch.fnmatch(path, COVER_FILE_GLOB) and point.get("page", "").startswith("v_user"):
            name = point.get("o") or f"{Path(path).stem}:{point.get('l')}"
            cover_points[name] = cover_points.get(name, 0) + point["count"]

    # Report
    report = []
    report.append(f"{'unit':12} {'lines':>17} {'branches':>17}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        for index, value in enumerate(units[unit]):
            totals[index] += value
        flag = "" if min(percent(line_hit, line_total), percent(branch_hit, branch_total)) >= arguments.target \
            else "  below target"
        report.append(f"{unit:12} {line_hit:5}/{line_total:5} {percent(line_hit, line_total):5.1f}% "
                      f"{branch_hit:5}/{branch_total:5} {percent(branch_hit, branch_total):5.1f}%{flag}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'overall':12} {totals[0]:5}/{totals[1]:5} {line_percent:5.1f}% "
                  f"{totals[2]:5}/{totals[3]:5} {branch_percent:5.1f}%")
    report.append("")
    report.append("not covered (line numbers):")
    for path in sorted(missed):
        lines, branches = missed[path]
        text = f"  {path}:"
        if lines:
            text += f" lines {ranges(lines)}"
        if branches:
            text += f"{';' if lines else ''} branches on {ranges(branches)}"
        report.append(text)
    if cover_points:
        report.append("")
        report.append("cover points:")
        for name, count in sorted(cover_points.items()):
            report.append(f"  {name:48} {count:8} {'' if count else 'MISSED'}")
    report.append("")
    report.append("exclusions:")
    for path, line, reason in exclusions:
        report.append(f"  {path}{'' if line is None else f':{line}'}: {reason}")

    # Failures
    expected = []
    new_failures = []
    for run in runs:
        entry_known = run.entry.name in known or any(
            fnmatch.fnmatchcase(run.entry.name, pattern) for pattern in verilator_known)
        for case in run.cases:
            if case.status != "failed":
                continue
            if entry_known or case.name in known:
                expected.append(f"{case.name}: {case.message}")
            else:
                new_failures.append(f"{case.name}: {case.message}")
    if failed_builds or expected or new_failures:
        report.append("")
        report.append("tests without coverage data:")
        for build in failed_builds:
            report.append(f"  {build.name} ({', '.join(entry.name for entry in build.entries)}): "
                          f"{build.error}")
        for text in expected:
            report.append(f"  expected failure {text}")
        for text in new_failures:
            report.append(f"  {text}")

    (build_root / "report.txt").write_text("\n".join(report) + "\n")
    print()
    print("\n".join(report))
    print()

    # Verdict
    status = 0
    if min(line_percent, branch_percent) < arguments.target:
        print(f"coverage: below {arguments.target:.0f}% "
              f"(lines {line_percent:.1f}%, branches {branch_percent:.1f}%)")
        status = 1
    missed_points = [name for name, count in cover_points.items() if not count]
    if missed_points:
        print(f"coverage: {len(missed_points)} cover points missed")
        status = 1
    if failed_builds or new_failures:
        print(f"coverage: {len(failed_builds)} models did not build, {len(new_failures)} test cases failed")
        status = 1
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(data)} of {total} tests merged, report in {(build_root / 'report.txt').relative_to(ROOT)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
