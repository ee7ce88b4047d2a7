#!/usr/bin/env python3
"""Write the stimulus and expected output of a gate-level top case."""

import argparse
import logging
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parent / "unit" / "common"):
    sys.path.insert(0, str(folder))

import tdm_regs as regs  # noqa: E402
from tdm_model import stream, transaction  # noqa: E402
from tdm_top_env import (OUT_BYTES, JobExpect, OutRe, Scoreboard, TopEnv, make_stimulus,  # noqa: E402
                         random_job)
from test_top_gate import count_swaps  # noqa: E402

# Register script operations, one a line as op, address, data and mask. The streams step gives the
# channel and RE beats released so far in the data and mask fields, and the drain step the LLR beats
# that must have left before the next step.
OP_WRITE = 0
OP_READ = 1
OP_POLL = 2
OP_STREAMS = 3
OP_DRAIN = 4
OP_IDLE = 5

PAUSE_LENGTH = 64
FULL_WORD = 0xFFFFFFFF

# Cases of test_top_gate.py: seed, input gaps, backpressure and jobs
CASES = {
    "short": (54, 0.2, 0.4, [(dict(layers=7, mods=(0, 1, 2, 3, 1, 2, 3, 0), m=4, prb_count=3), 18.0)]),
    "layers": (55, 0.2, 0.4, [(dict(layers=2, mods=(3, 0) + (0,) * 6, m=4, prb_count=1), 18.0),
                              (dict(layers=5, mods=(2, 0, 3, 1, 2, 0, 0, 0), m=4, prb_count=1), 18.0),
                              (dict(layers=8, mods=(1, 2, 2, 0, 3, 1, 0, 2), m=4, prb_count=1), 18.0)]),
}


class PauseTap:
    """Stands in for a bus model and keeps the pause pattern it is given."""

    def __init__(self):
        self.pattern = None

    def set_pause_generator(self, generator):
        self.pattern = [0] * PAUSE_LENGTH if generator is None else \
            [next(generator) for _ in range(PAUSE_LENGTH)]


def field_mask(name):
    return ((1 << regs.REG[f"{name}_WIDTH"]) - 1) << regs.REG[f"{name}_SHIFT"]


def pauses(seed, input_gaps, backpressure):
    # Draw the patterns from the environment's own generator, in its order
    env = TopEnv(None, seed)
    env.ch_source, env.re_source, env.sink = PauseTap(), PauseTap(), PauseTap()
    env.set_pauses(input_gaps, backpressure)
    return env.ch_source.pattern, env.re_source.pattern, env.sink.pattern


def model_res(stim):
    """Output REs and completion record of a job from the transaction model."""
    prbs = [transaction.PrbInput(H=prb.H_q, nvar=prb.nvar_q, y=prb.y_q) for prb in stim.prbs]
    result = transaction.run_job(stim.job, prbs)
    captured = []
    for re in result.res:
        beats = stream.out_beats(re)
        data = b"".join(int(beat.tdata).to_bytes(OUT_BYTES, "little") for beat in beats)
        captured.append(OutRe(data=data, keeps=[beat.tkeep for beat in beats],
                              users=[beat.tuser for beat in beats], tlast=bool(beats[-1].tlast)))
    return result, captured


def write_lines(path, lines):
    path.write_text("".join(line + "\n" for line in lines))
    print(f"write_gate_case: {len(lines)} lines to {path.name}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(CASES), default="short")
    parser.add_argument("--out", required=True, help="folder for the case files")
    arguments = parser.parse_args()
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    seed, input_gaps, backpressure, jobs = CASES[arguments.case]
    log = logging.getLogger("write_gate_case")

    # Draw the jobs and stimulus as the cocotb case does
    rng = random.Random(seed)
    stims = []
    for fixed, ebn0_db in jobs:
        job = random_job(rng, lll_en=1, adaptive_en=1, swap_cap=255, delta=99, **fixed)
        stims.append(make_stimulus(job, rng.getrandbits(32), ebn0_db=ebn0_db))
    swaps = sum(count_swaps(stim) for stim in stims)
    print(f"write_gate_case: case {arguments.case}, seed {seed}, {len(stims)} jobs, {swaps} LLL swaps "
          "in the model", flush=True)
    if swaps == 0:
        sys.exit("write_gate_case: no PRB of the case needs a swap")

    # Read the identity first
    script = [(OP_READ, regs.ID, regs.ID_VALUE, FULL_WORD)]
    channel = []
    received = []
    llr = []
    scoreboard = Scoreboard(log)
    env = TopEnv(None, seed)
    for count, stim in enumerate(stims, start=1):
        job = stim.job
        print(f"write_gate_case: job tag {job.tag}, {job.layers} layers, mods {job.mods[:job.layers]}, "
              f"PRBs {job.first_prb}+{job.prb_count}, {job.beats} beats an RE", flush=True)

        # Push the descriptor and check the push result
        for index, word in enumerate(TopEnv.descriptor(job)):
            script.append((OP_WRITE, regs.DESC0 + 4 * index, word, FULL_WORD))
        script.append((OP_WRITE, regs.PUSH, 0, FULL_WORD))
        push_result = regs.put(count - 1, "PUSH_RESULT_SEQ") | regs.put(job.tag, "PUSH_RESULT_TAG") \
            | regs.put(count % 256, "PUSH_RESULT_COUNT")
        script.append((OP_READ, regs.PUSH_RESULT, push_result, FULL_WORD))

        # Release the stream beats of the job, counted from the start of the case
        job_channel, job_received = env.job_beats(stim)
        channel += [beat for prb in job_channel for beat in prb]
        received += [beat for prb in job_received for beat in prb]
        script.append((OP_STREAMS, 0, len(channel), len(received)))

        # Expected LLRs from the model, checked by the top-level scoreboard on the way
        result, captured = model_res(stim)
        job_expect = JobExpect(stim, env.cfg)
        scoreboard.add_job(job_expect)
        for out_re in captured:
            scoreboard.check(out_re)
        llr += [f"{int(beat.tdata):032x} {int(beat.tkeep):04x} {int(beat.tuser):08x} {int(beat.tlast)}"
                for beat in result.beats()]

        # Wait for the completion record, then check it and pop it
        record = vars(result.record)
        if record != job_expect.record():
            sys.exit(f"write_gate_case: model record {record} differs from the scoreboard's "
                     f"{job_expect.record()}")
        print(f"write_gate_case: record of tag {job.tag}: {record}", flush=True)
        words = result.record.words()
        prb_mask = (1 << regs.REC_PRBS_WIDTH) - 1
        masks = [
            regs.REC0_VALID | field_mask("REC0_TAG") | field_mask("REC0_STATUS"),
            field_mask("REC1_RE_COUNT") | field_mask("REC1_ERASED_COUNT"),
            field_mask("REC2_CLIP_COUNT"),
            (prb_mask << regs.REC3_CAPPED_SHIFT) | (prb_mask << regs.REC3_RECOMPUTED_SHIFT),
            (prb_mask << regs.REC4_RANK_DEF_SHIFT) | (prb_mask << regs.REC4_ERASED_SHIFT),
        ]
        script.append((OP_POLL, regs.REC0, regs.REC0_VALID, regs.REC0_VALID))
        script.append((OP_DRAIN, 0, len(llr), 0))
        for index, (word, mask) in enumerate(zip(words, masks)):
            script.append((OP_READ, regs.REC0 + 4 * index, word, mask))
        script.append((OP_WRITE, regs.REC_POP, 0, FULL_WORD))

    # Check that the block is idle at the end
    status_mask = field_mask("STATUS_IDLE") | field_mask("STATUS_QUEUED") | field_mask("STATUS_RUNNING")
    script.append((OP_IDLE, 20, 0, 0))
    script.append((OP_READ, regs.STATUS, regs.put(1, "STATUS_IDLE"), status_mask))
    if scoreboard.queue:
        sys.exit(f"write_gate_case: {len(scoreboard.queue)} REs left without an expected output")

    # Write the files
    channel_pause, re_pause, llr_pause = pauses(seed, input_gaps, backpressure)
    write_lines(out / "registers.txt", [f"{op:x} {address:03x} {data:08x} {mask:08x}"
                                        for op, address, data, mask in script])
    write_lines(out / "channel.txt", [f"{int(data):016x} {int(user):06x} {int(last)}"
                                      for data, user, last in channel])
    write_lines(out / "re.txt", [f"{int(data):016x} {int(user):06x} {int(last)}"
                                 for data, user, last in received])
    write_lines(out / "llr.txt", llr)
    write_lines(out / "pauses.txt", [f"{a} {b} {c}" for a, b, c in zip(channel_pause, re_pause, llr_pause)])
    print(f"write_gate_case: {scoreboard.checked} REs, {len(llr)} LLR beats expected", flush=True)


if __name__ == "__main__":
    main()
