#!/usr/bin/env python3
"""Formal proof runner."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"
DEFAULT_TIMEOUT = 900


@dataclass
class Proof:
    name: str
    job: str
    task: str | None = None
    timeout: int = DEFAULT_TIMEOUT


PROOFS = [
    Proof("fifo_depth4", "tdm_fifo.sby", "depth4"),
    Proof("fifo_depth3", "tdm_fifo.sby", "depth3"),
    Proof("fifo_depth1", "tdm_fifo.sby", "depth1"),
    Proof("fifo_depth4_registered", "tdm_fifo.sby", "depth4_registered"),
    Proof("fifo_depth3_registered", "tdm_fifo.sby", "depth3_registered"),
    Proof("fifo_depth4_head", "tdm_fifo.sby", "depth4_head"),
    Proof("fifo_depth3_head", "tdm_fifo.sby", "depth3_head"),
    Proof("fifo_depth1_head", "tdm_fifo.sby", "depth1_head"),
    Proof("elastic", "tdm_elastic.sby"),
    Proof("out", "tdm_out.sby", "order"),
    Proof("out_reach", "tdm_out.sby", "reach"),
    Proof("search_ctx", "tdm_search_ctx.sby"),
    Proof("search_stage_order", "tdm_search_stage.sby", "order"),
    Proof("search_stage_order_pairs", "tdm_search_stage.sby", "order_pairs"),
    Proof("search_stage_progress", "tdm_search_stage.sby", "progress"),
    Proof("search_pipe_order", "tdm_search_pipe.sby", "order"),
    Proof("search_pipe_progress", "tdm_search_pipe.sby", "progress"),
    Proof("search_pipe_reach", "tdm_search_pipe.sby", "reach"),
]


def workdir(proof, build):
    return build / proof.name


def read_config(folder):
    """Mode and depth as the job ran them."""
    mode, depth = None, None
    config = folder / "config.sby"
    if config.exists():
        for line in config.read_text().splitlines():
            match = re.match(r"\s*(mode|depth)\s+(\S+)", line)
            if match and match.group(1) == "mode":
                mode = match.group(2)
            elif match:
                depth = int(match.group(2))
    return mode, depth


def describe(mode, depth):
    if mode == "prove" and depth:
        return f"unbounded proof, induction depth {depth}"
    if mode == "prove":
        return "unbounded proof"
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"cover, depth {depth}"
    return f"mode {mode}"


def run_proof(proof, build):
    folder = workdir(proof, build)
    if folder.exists():
        shutil.rmtree(folder)
    command = ["sby", "-f", "-d", str(folder), proof.job]
    if proof.task:
        command.append(proof.task)

    # Keep temporary files on a short path, where the proof engines behave
    environment = dict(os.environ)
    scratch = build / "tmp"
    scratch.mkdir(parents=True, exist_ok=True)
    environment["TMPDIR"] = str(scratch)

    start = time.monotonic()
    log = build / f"{proof.name}.log"
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=FORMAL, env=environment, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=proof.timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
    seconds = time.monotonic() - start

    # Only a job that ends in PASS with exit status 0 passes
    mode, depth = read_config(folder)
    status = "ERROR"
    status_file = folder / "status"
    if status_file.exists():
        words = status_file.read_text().split()
        status = words[0] if words else "ERROR"
    if timed_out:
        status = f"TIMEOUT after {proof.timeout} s"
    elif code != 0 and status == "PASS":
        status = f"ERROR, exit status {code}"
    return proof, status, describe(mode, depth), seconds, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--proofs", default="*", help="glob patterns of proof names, comma separated")
    parser.add_argument("--list", action="store_true", help="list the proofs and stop")
    arguments = parser.parse_args()

    patterns = arguments.proofs.split(",")
    proofs = [proof for proof in PROOFS
              if any(fnmatch.fnmatch(proof.name, pattern) for pattern in patterns)]
    if arguments.list:
        for proof in proofs:
            print(f"{proof.name:26} {proof.job} {proof.task or ''}")
        return 0
    if not proofs:
        print(f"no proof matches {arguments.proofs}")
        return 1
    if shutil.which("sby") is None:
        print("sby is not on PATH, no proof can run")
        return 1

    build = Path(arguments.build)
    if not build.is_absolute():
        build = ROOT / build
    build.mkdir(parents=True, exist_ok=True)

    # Run the proofs in parallel and report each as it ends
    print(f"running {len(proofs)} proofs on {arguments.jobs} workers", flush=True)
    failed = []
    done = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run_proof, proof, build) for proof in proofs]
        for future in concurrent.futures.as_completed(futures):
            proof, status, kind, seconds, log = future.result()
            done += 1
            verdict = "PASS" if status == "PASS" else "FAIL"
            print(f"[{done}/{len(proofs)}] {verdict} {proof.name} ({kind}, {status}) {seconds:.0f} s",
                  flush=True)
            if verdict != "PASS":
                failed.append((proof, log))

    print()
    for proof, log in failed:
        shown = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
        print(f"failed: {proof.name}, see {shown}")
    print(f"{len(proofs) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
