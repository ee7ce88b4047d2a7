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
ERROR_CASES = ["skip", "abort", "framing"]

# Faults of the RTL, each applied to a copy of the tree, with the error case that must catch it:
# the skipped job erased as a job of 8 PRBs, aborted REs that keep their LLRs, and a channel PRB that
# closes without tlast
RTL_FAULTS = {
    "skip": ("rtl/ingest/tdm_ingest_frame.sv",
             "            last_prb_next = head_last;\n            next_prb_next = head_job.first_prb;\n"
             "            first_pending_next = (beat_tag == head_job.tag);",
             "            last_prb_next = (beat_tag == head_job.tag) ? head_last\n"
             "                                                       : head_job.first_prb + PRB_W'(7);\n"
             "            next_prb_next = head_job.first_prb;\n"
             "            first_pending_next = (beat_tag == head_job.tag);"),
    "abort": ("rtl/out/tdm_out.sv",
              "m_axis_llr_tdata <= cur_aborted ? '0 : cur_bytes[BEAT_BYTES*cur_beat +: BEAT_BYTES];",
              "m_axis_llr_tdata <= cur_bytes[BEAT_BYTES*cur_beat +: BEAT_BYTES];"),
    "framing": ("rtl/ingest/tdm_ingest_frame.sv",
                "if (!sop && beat.last && beat_count == LAST_BEAT) begin",
                "if (!sop && beat_count == LAST_BEAT) begin"),
}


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


def run_bench(work, case_dir, name, plusargs=(), tree=ROOT):
    """Run the testbench on the RTL build of a tree and return its exit status and result line."""
    print(f"running the testbench on {case_dir.name} in {tree.name}", flush=True)
    command = ["tools/gate.sh", "--top", "tdm_top", "--rtl", "--threads", "1", "--tb", BENCH,
               "--plusarg", f"+case_dir={case_dir}", "--out", str(work / f"run_{name}")]
    for plusarg in plusargs:
        command += ["--plusarg", plusarg]
    command += ["--", "-f", "rtl/tdm_sim.f"]
    process = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    print(process.stdout, flush=True)
    log = (work / f"run_{name}" / "tb.log").read_text()
    lines = [line for line in log.splitlines() if line.startswith(("gate top: PASS", "gate top: FAIL"))]
    assert len(lines) == 1, f"expected one result line, found {lines}"
    return process.returncode, lines[0]


@pytest.mark.parametrize("case", ["short", "layers"] + ERROR_CASES)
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


@pytest.mark.parametrize("case", ERROR_CASES)
def test_rtl_fault_fails(work, case):
    # Copy the RTL, the tools and the testbench, then plant the fault in the copy
    tree = work / f"tree_{case}"
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    shutil.copytree(ROOT / "tools", tree / "tools")
    (tree / BENCH).parent.mkdir(parents=True)
    shutil.copy2(ROOT / BENCH, tree / BENCH)
    name, old, new = RTL_FAULTS[case]
    path = tree / name
    text = path.read_text()
    assert text.count(old) == 1, f"the fault of case {case} does not match exactly once in {name}"
    path.write_text(text.replace(old, new))
    print(f"planted the {case} fault in {name}", flush=True)

    code, line = run_bench(work, write_case(work, case), f"fault_{case}", tree=tree)
    assert code != 0, f"the {case} case passed with its fault: {line}"
    assert line.startswith("gate top: FAIL"), line
