"""Plain top-level testbench of the gate-level runs, on the RTL build."""

import os
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
WRITER = ROOT / "dv/top/write_gate_case.py"
BENCH = "dv/top/tdm_top_gate_tb.sv"
FAULT_BEAT = 700


@pytest.fixture(scope="module")
def work():
    folder = Path(os.environ.get("TDM_BUILD_DIR", ROOT / "build/test/top_gate_bench")) / "work"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    return folder


def write_case(work, case):
    out = work / case
    if not out.exists():
        print(f"writing case {case}", flush=True)
        subprocess.run([sys.executable, str(WRITER), "--case", case, "--out", str(out)], check=True)
    return out


def run_bench(work, case_dir, name, plusargs=()):
    """Run the testbench on the RTL build and return its exit status and result line."""
    print(f"running the testbench on {case_dir.name}", flush=True)
    command = ["tools/gate.sh", "--top", "tdm_top", "--rtl", "--threads", "1", "--tb", BENCH,
               "--plusarg", f"+case_dir={case_dir}", "--out", str(work / f"run_{name}")]
    for plusarg in plusargs:
        command += ["--plusarg", plusarg]
    command += ["--", "-f", "rtl/tdm_sim.f"]
    process = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    print(process.stdout, flush=True)
    log = (work / f"run_{name}" / "tb.log").read_text()
    lines = [line for line in log.splitlines() if line.startswith(("gate top: PASS", "gate top: FAIL"))]
    assert len(lines) == 1, f"expected one result line, found {lines}"
    return process.returncode, lines[0]


@pytest.mark.parametrize("case", ["short", "layers"])
def test_case_passes(work, case):
    code, line = run_bench(work, write_case(work, case), case)
    assert code == 0 and line.startswith("gate top: PASS"), line


def flip_llr_byte(folder):
    # Flip the low bit of the first byte of one expected LLR beat
    path = folder / "llr.txt"
    lines = path.read_text().splitlines()
    data, keep, user, last = lines[FAULT_BEAT].split()
    lines[FAULT_BEAT] = " ".join([data[:-1] + format(int(data[-1], 16) ^ 1, "x"), keep, user, last])
    path.write_text("\n".join(lines) + "\n")


def garble_register_line(folder):
    path = folder / "registers.txt"
    lines = path.read_text().splitlines()
    lines[4] = "0 044 zz 1"
    path.write_text("\n".join(lines) + "\n")


def drop_pauses(folder):
    (folder / "pauses.txt").unlink()


@pytest.mark.parametrize("fault, message", [
    (flip_llr_byte, f"LLR beat {FAULT_BEAT} differs"),
    (garble_register_line, "registers.txt line 5 unparsed"),
    (drop_pauses, "cannot open"),
])
def test_fault_fails(work, fault, message):
    # Plant the fault in a copy of the case files
    copy = work / f"short_{fault.__name__}"
    shutil.copytree(write_case(work, "short"), copy)
    fault(copy)
    code, line = run_bench(work, copy, fault.__name__)
    assert code != 0, f"the testbench passed with {fault.__name__}: {line}"
    assert line.startswith("gate top: FAIL") and message in line, line


def test_watchdog_fails(work):
    # Stop the short case long before its last LLR beat
    code, line = run_bench(work, write_case(work, "short"), "watchdog", ["+cycle_limit=1000"])
    assert code != 0, f"the testbench passed past its watchdog: {line}"
    assert line.startswith("gate top: FAIL at cycle 1000") and "watchdog" in line, line
