"""Bank tag assertions of the stages and the LLR unit, with a matching and a wrong token."""

import os
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TOP = "tdm_bank_tag_tb"
TIMEOUT = 240


def files():
    lines = (ROOT / "rtl/tdm_top.f").read_text().splitlines()
    base = [line.strip() for line in lines if re.match(r"\s*rtl/(pkg|if)/", line)]
    return base + [
        "-f", "rtl/common/common.f",
        "-f", "rtl/checkers/tdm_common_checkers.f",
        "-f", "rtl/search/tdm_search_pipe.f",
        "-f", "rtl/checkers/tdm_search_pipe_checker.f",
        "-f", "rtl/llr/tdm_llr.f",
        "-f", "rtl/checkers/tdm_llr_checkers.f",
        "dv/unit/stages/tdm_bank_tag_tb.sv",
    ]


def simulate(mismatch):
    build = Path(os.environ.get("TDM_BUILD_DIR", ROOT / "build/bank_tag"))
    build.mkdir(parents=True, exist_ok=True)
    log = build / f"mismatch{mismatch}.log"
    command = ["tools/sim.sh", "--top", TOP, "--param", f"MISMATCH={mismatch}", "--"] + files()
    print(f"running the bank tag testbench with MISMATCH={mismatch}", flush=True)
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=TIMEOUT)
    text = result.stdout + result.stderr
    log.write_text(text)
    print(f"exit status {result.returncode}, log {log}", flush=True)
    return result.returncode, text


def test_matching_tag_passes():
    code, text = simulate(0)
    assert code == 0, f"matching token failed:\n{text[-2000:]}"
    assert "token left the LLR unit" in text
    assert "used bank" not in text


def test_wrong_tag_fires():
    code, text = simulate(1)
    assert code != 0, "a token of another PRB used the bank without an assertion"
    fired = re.findall(r"Scope: \S+\.(u_\w+_checker)\.a_bank_tag", text)
    print(f"assertions fired in: {sorted(set(fired))}", flush=True)
    assert "u_search_stage_checker" in fired, "stage bank tag assertion did not fire"
    assert "u_llr_checker" in fired, "LLR bank tag assertion did not fire"
