#!/usr/bin/env python3
"""Throughput target run."""

import argparse
import json
import os
import shlex
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default="tools/sim.sh", help="simulator command")
    parser.add_argument("--build", default="build/throughput", help="build folder")
    parser.add_argument("--prbs", type=int, default=273, help="PRBs in the job")
    arguments = parser.parse_args()

    build = ROOT / arguments.build
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    (build / "throughput.json").unlink(missing_ok=True)

    # Run the throughput test alone
    environment = dict(os.environ)
    paths = [str(ROOT / path) for path in ("dv/top", "dv/model", "dv/unit/common")]
    environment.update({
        "PYTHONPATH": os.pathsep.join(paths + [environment.get("PYTHONPATH", "")]),
        "COCOTB_TEST_MODULES": "test_top_throughput",
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_RANDOM_SEED": "1",
        "TDM_BUILD_DIR": str(build),
        "TDM_THROUGHPUT_PRBS": str(arguments.prbs),
    })
    command = shlex.split(arguments.sim) + ["--top", "tdm_top", "--cocotb", "--", "-f", "rtl/tdm_sim.f"]
    print(f"throughput: {arguments.prbs} PRBs, log in {build / 'sim.log'}", flush=True)
    with open(build / "sim.log", "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, env=environment, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            log.write(line)
            if "cocotb.top" in line or "cocotb.tdm_top" in line:
                print(line.rstrip(), flush=True)
        process.wait()

    # Print the figures and the verdict
    figures_path = build / "throughput.json"
    if not results.exists() or not figures_path.exists():
        print("throughput: the run left no figures, see the log")
        return 1
    figures = json.loads(figures_path.read_text())
    print(f"point                         {figures['point']}, C {figures['c']}, M {figures['m']}")
    print(f"PRBs                          {figures['prbs']}")
    print(f"cycles per vector             {figures['cycles_per_vector']:.3f} (limit 6.0)")
    print(f"QR busy cycles per PRB        {figures['qr_cycles_per_prb']:.1f}")
    print(f"LLL busy cycles per PRB       {figures['lll_cycles_per_prb']:.1f}")
    print(f"preprocessing cycles per PRB  {figures['preprocessing_per_prb']:.1f} (limit 800)")
    print(f"tightened REs                 {figures['tightened_res']} (limit 0)")
    root = ElementTree.parse(results).getroot()
    failed = [case for case in root.iter("testcase")
              if case.find("failure") is not None or case.find("error") is not None]
    for case in failed:
        element = case.find("failure") if case.find("failure") is not None else case.find("error")
        print(f"throughput: FAILED {(element.get('message') or '').splitlines()[0:1]}")
    print("throughput: " + ("missed" if failed else "met"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
