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
from tdm_model.framing import FramingModel, combine  # noqa: E402
from tdm_top_env import (OUT_BYTES, RE_PER_PRB, JobExpect, OutRe, Scoreboard, TopEnv,  # noqa: E402
                         make_stimulus, random_job)
from test_top_gate import count_swaps  # noqa: E402

# Register script operations, one a line as op, address, data and mask. The streams step gives the
# channel and RE beats released so far in the data and mask fields, and the drain step the LLR beats
# that must have left before the next step. The hold step holds the output ready low while its data is 1,
# and the settle step waits until every released beat is taken and, with data 1, an LLR beat is valid.
OP_WRITE = 0
OP_READ = 1
OP_POLL = 2
OP_STREAMS = 3
OP_DRAIN = 4
OP_IDLE = 5
OP_HOLD = 6
OP_SETTLE = 7

PAUSE_LENGTH = 64
FULL_WORD = 0xFFFFFFFF
EVENT_COUNT_MASK = 0xFFFF

# Error log sources
SOURCE_CTL = 0
SOURCE_INGEST = 1

# Faults of the error cases
SKIPPED_PRBS = 10
CHANNEL_FAULT_PRB = 1
RE_FAULT_PRB = 2
DROPPED_BEAT = 5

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


def write_lines(path, lines):
    path.write_text("".join(line + "\n" for line in lines))
    print(f"write_gate_case: {len(lines)} lines to {path.name}", flush=True)


def beat_tuple(beat):
    return int(beat.tdata), int(beat.tuser), int(beat.tlast)


def model_inputs(stim):
    return [transaction.PrbInput(H=prb.H_q, nvar=prb.nvar_q, y=prb.y_q) for prb in stim.prbs]


class CaseWriter:
    """Register script, stream beats and expected LLR beats of one case."""

    def __init__(self, seed):
        self.script = [(OP_READ, regs.ID, regs.ID_VALUE, FULL_WORD)]
        self.channel = []
        self.received = []
        self.llr = []
        self.pushes = 0
        self.scoreboard = Scoreboard(logging.getLogger("write_gate_case"))
        self.env = TopEnv(None, seed)
        self.results = []

    def push(self, job):
        print(f"write_gate_case: job tag {job.tag}, {job.layers} layers, mods {job.mods[:job.layers]}, "
              f"PRBs {job.first_prb}+{job.prb_count}, {job.beats} beats an RE", flush=True)

        # Push the descriptor and check the push result
        for index, word in enumerate(TopEnv.descriptor(job)):
            self.script.append((OP_WRITE, regs.DESC0 + 4 * index, word, FULL_WORD))
        self.script.append((OP_WRITE, regs.PUSH, 0, FULL_WORD))
        self.pushes += 1
        push_result = regs.put((self.pushes - 1) % 16, "PUSH_RESULT_SEQ") \
            | regs.put(job.tag, "PUSH_RESULT_TAG") | regs.put(self.pushes % 256, "PUSH_RESULT_COUNT")
        self.script.append((OP_READ, regs.PUSH_RESULT, push_result, FULL_WORD))

    def release(self, channel, received):
        # Release stream beats, counted from the start of the case
        self.channel += channel
        self.received += received
        self.script.append((OP_STREAMS, 0, len(self.channel), len(self.received)))

    def expect(self, stim, result, aborted=False):
        """Add the model's LLR beats of a job and check them against the top-level scoreboard."""
        job_expect = JobExpect(stim, self.env.cfg)
        job_expect.aborted = aborted
        self.scoreboard.add_job(job_expect)
        for re in result.res:
            beats = stream.out_beats(re)
            data = b"".join(int(beat.tdata).to_bytes(OUT_BYTES, "little") for beat in beats)
            self.scoreboard.check(OutRe(data=data, keeps=[beat.tkeep for beat in beats],
                                        users=[beat.tuser for beat in beats], tlast=bool(beats[-1].tlast)))
        self.llr += [f"{int(beat.tdata):032x} {int(beat.tkeep):04x} {int(beat.tuser):08x} {int(beat.tlast)}"
                     for beat in result.beats()]
        record = vars(result.record)
        if record != job_expect.record():
            sys.exit(f"write_gate_case: model record {record} differs from the scoreboard's "
                     f"{job_expect.record()}")
        print(f"write_gate_case: record of tag {stim.job.tag}: {record}", flush=True)
        self.results.append(result)
        return len(self.llr)

    def record(self, result, drained):
        """Wait for the completion record and the LLR beats before it, then check it and pop it."""
        prb_mask = (1 << regs.REC_PRBS_WIDTH) - 1
        masks = [
            regs.REC0_VALID | field_mask("REC0_TAG") | field_mask("REC0_STATUS"),
            field_mask("REC1_RE_COUNT") | field_mask("REC1_ERASED_COUNT"),
            field_mask("REC2_CLIP_COUNT"),
            (prb_mask << regs.REC3_CAPPED_SHIFT) | (prb_mask << regs.REC3_RECOMPUTED_SHIFT),
            (prb_mask << regs.REC4_RANK_DEF_SHIFT) | (prb_mask << regs.REC4_ERASED_SHIFT),
        ]
        self.script.append((OP_POLL, regs.REC0, regs.REC0_VALID, regs.REC0_VALID))
        self.script.append((OP_DRAIN, 0, drained, 0))
        for index, (word, mask) in enumerate(zip(result.record.words(), masks)):
            self.script.append((OP_READ, regs.REC0 + 4 * index, word, mask))
        self.script.append((OP_WRITE, regs.REC_POP, 0, FULL_WORD))

    def normal_job(self, stim):
        channel, received = self.env.job_beats(stim)
        self.push(stim.job)
        self.release([tuple(beat) for prb in channel for beat in prb],
                     [tuple(beat) for prb in received for beat in prb])
        result = transaction.run_job(stim.job, model_inputs(stim))
        self.record(result, self.expect(stim, result))

    def events(self, counts):
        # Read the event counters of the classes that the case reaches
        for event_class, count in counts.items():
            self.script.append((OP_READ, regs.event_count(event_class), count, EVENT_COUNT_MASK))
        print(f"write_gate_case: event counts {counts}", flush=True)

    def first_log(self, event_class, source, reason=0, prb=None, tag=None):
        # Check the oldest error log entry
        word = regs.LOG0_VALID | (1 << event_class) | regs.put(source, "LOG0_SOURCE") \
            | regs.put(reason, "LOG0_REASON")
        mask = regs.LOG0_VALID | field_mask("LOG0_EVENTS") | field_mask("LOG0_SOURCE") \
            | field_mask("LOG0_REASON")
        self.script.append((OP_READ, regs.LOG0, word, mask))
        if prb is not None:
            self.script.append((OP_READ, regs.LOG1, regs.put(prb, "LOG1_PRB") | regs.put(tag, "LOG1_TAG"),
                                field_mask("LOG1_PRB") | field_mask("LOG1_TAG")))

    def check_quiet(self):
        # The log checks need a case without flags other than its own errors
        for result in self.results:
            for re in result.res:
                if re.watchdog or re.rank_def or re.capped or re.tightened or re.recomputed:
                    sys.exit(f"write_gate_case: tag {re.tag} PRB {re.prb} carries flags other than erasure")

    def finish(self, out, seed, input_gaps, backpressure):
        # Check that the block is idle at the end
        status_mask = field_mask("STATUS_IDLE") | field_mask("STATUS_QUEUED") | field_mask("STATUS_RUNNING")
        self.script.append((OP_IDLE, 20, 0, 0))
        self.script.append((OP_READ, regs.STATUS, regs.put(1, "STATUS_IDLE"), status_mask))
        if self.scoreboard.queue:
            sys.exit(f"write_gate_case: {len(self.scoreboard.queue)} REs left without an expected output")

        # Write the files
        channel_pause, re_pause, llr_pause = pauses(seed, input_gaps, backpressure)
        write_lines(out / "registers.txt", [f"{op:x} {address:03x} {data:08x} {mask:08x}"
                                            for op, address, data, mask in self.script])
        write_lines(out / "channel.txt", [f"{int(data):016x} {int(user):06x} {int(last)}"
                                          for data, user, last in self.channel])
        write_lines(out / "re.txt", [f"{int(data):016x} {int(user):06x} {int(last)}"
                                     for data, user, last in self.received])
        write_lines(out / "llr.txt", self.llr)
        write_lines(out / "pauses.txt", [f"{a} {b} {c}"
                                         for a, b, c in zip(channel_pause, re_pause, llr_pause)])
        print(f"write_gate_case: {self.scoreboard.checked} REs, {len(self.llr)} LLR beats expected",
              flush=True)


def normal_case(writer, seed, jobs):
    """Jobs run one after the other, each with its record."""
    rng = random.Random(seed)
    stims = []
    for fixed, ebn0_db in jobs:
        job = random_job(rng, lll_en=1, adaptive_en=1, swap_cap=255, delta=99, **fixed)
        stims.append(make_stimulus(job, rng.getrandbits(32), ebn0_db=ebn0_db))
    swaps = sum(count_swaps(stim) for stim in stims)
    print(f"write_gate_case: seed {seed}, {len(stims)} jobs, {swaps} LLL swaps in the model", flush=True)
    if swaps == 0:
        sys.exit("write_gate_case: no PRB of the case needs a swap")
    for stim in stims:
        writer.normal_job(stim)


def error_stims(seed, jobs):
    rng = random.Random(seed)
    stims = []
    for tag, fixed in jobs:
        job = random_job(rng, lll_en=1, adaptive_en=1, swap_cap=255, delta=99, m=4, tag=tag, **fixed)
        stims.append(make_stimulus(job, rng.getrandbits(32), ebn0_db=18.0))
    print(f"write_gate_case: seed {seed}, {sum(count_swaps(stim) for stim in stims)} LLL swaps in the model",
          flush=True)
    return stims


def framed_results(stims, channel, received):
    """Results of queued jobs after the framing rules of both streams."""
    jobs = [stim.job for stim in stims]
    channel_jobs = FramingModel(jobs, "ch")
    re_jobs = FramingModel(jobs, "re")
    started_channel = channel_jobs.feed(channel)
    started_re = re_jobs.feed(received)
    if len(started_channel) != len(jobs) or len(started_re) != len(jobs):
        sys.exit("write_gate_case: the framing model left a queued job unstarted")
    results = [transaction.run_job(job, combine(job, ch, re))
               for job, ch, re in zip(jobs, started_channel, started_re)]
    return results, channel_jobs.events, re_jobs.events


def skip_case(writer, seed):
    """Both streams skip a queued job of more than 8 PRBs and start the job behind it."""
    skipped, tagged = error_stims(seed, [
        (10, dict(layers=3, mods=(1, 2, 0) + (0,) * 5, prb_count=SKIPPED_PRBS, first_prb=20)),
        (11, dict(layers=4, mods=(2, 1, 3, 0) + (0,) * 4, prb_count=1, first_prb=150))])
    writer.push(skipped.job)
    writer.push(tagged.job)
    channel, received = transaction.input_beats(tagged.job, model_inputs(tagged))
    writer.release([beat_tuple(beat) for beat in channel], [beat_tuple(beat) for beat in received])
    results, channel_events, re_events = framed_results([skipped, tagged], channel, received)

    # Cross-check the skipped job against the scoreboard's erasure rules
    for prb in skipped.prbs:
        prb.erased = True
        prb.re_erased = True
    drained = [writer.expect(stim, result) for stim, result in zip((skipped, tagged), results)]
    for result, count in zip(results, drained):
        writer.record(result, count)
    writer.events({regs.EV_FRAMING_CH: channel_events, regs.EV_FRAMING_RE: re_events,
                   regs.EV_PRB_ERASED: sum(result.record.erased_prbs for result in results),
                   regs.EV_ABORT: 0})


def abort_case(writer, seed):
    """An abort while the output is held on the first RE of a running job, then a clean job."""
    aborted, clean = error_stims(seed, [
        (20, dict(layers=3, mods=(1, 2, 0) + (0,) * 5, prb_count=1, first_prb=40)),
        (21, dict(layers=4, mods=(2, 1, 3, 0) + (0,) * 4, prb_count=1, first_prb=41))])

    # Hold the output before the job's first RE, so the abort finds exactly that RE valid
    writer.script.append((OP_HOLD, 0, 1, 0))
    channel, received = writer.env.job_beats(aborted)
    writer.push(aborted.job)
    writer.release([tuple(beat) for prb in channel for beat in prb],
                   [tuple(beat) for prb in received for beat in prb])
    writer.script.append((OP_SETTLE, 0, 1, 0))
    writer.script.append((OP_WRITE, regs.CONTROL, regs.CONTROL_ABORT, FULL_WORD))
    writer.script.append((OP_HOLD, 0, 0, 0))

    # Every RE was accepted, and all but the first leave erased
    total = aborted.job.prb_count * RE_PER_PRB
    result = transaction.run_job(aborted.job, model_inputs(aborted), aborted_from=1, accepted=total)
    writer.record(result, writer.expect(aborted, result, aborted=True))
    writer.events({regs.EV_ABORT: 1, regs.EV_FRAMING_CH: 0, regs.EV_FRAMING_RE: 0, regs.EV_PRB_ERASED: 0})
    writer.first_log(regs.EV_ABORT, SOURCE_CTL)
    writer.normal_job(clean)
    writer.check_quiet()


def framing_case(writer, seed):
    """A channel PRB without tlast and an RE PRB with a dropped beat, then a clean job."""
    faulty, clean = error_stims(seed, [
        (30, dict(layers=3, mods=(1, 2, 0) + (0,) * 5, prb_count=3, first_prb=60)),
        (31, dict(layers=4, mods=(2, 1, 3, 0) + (0,) * 4, prb_count=1, first_prb=63))])
    job = faulty.job
    channel = [stream.channel_beats(prb.H_q, prb.nvar_q, job.first_prb + index, soj=index == 0, tag=job.tag)
               for index, prb in enumerate(faulty.prbs)]
    received = [stream.re_beats(prb.y_q, job.first_prb + index, soj=index == 0, tag=job.tag)
                for index, prb in enumerate(faulty.prbs)]
    channel[CHANNEL_FAULT_PRB][-1].tlast = 0
    del received[RE_FAULT_PRB][DROPPED_BEAT]
    channel = [beat for prb in channel for beat in prb]
    received = [beat for prb in received for beat in prb]
    writer.push(job)
    writer.release([beat_tuple(beat) for beat in channel], [beat_tuple(beat) for beat in received])
    results, channel_events, re_events = framed_results([faulty], channel, received)
    if (channel_events, re_events) != (1, 1):
        sys.exit(f"write_gate_case: framing model counts {channel_events} and {re_events} events, "
                 "expected 1 and 1")

    # Cross-check the erasures against the scoreboard
    faulty.prbs[CHANNEL_FAULT_PRB].erased = True
    faulty.prbs[RE_FAULT_PRB].re_erased = True
    writer.record(results[0], writer.expect(faulty, results[0]))
    writer.normal_job(clean)
    writer.check_quiet()
    writer.events({regs.EV_FRAMING_CH: 1, regs.EV_FRAMING_RE: 1,
                   regs.EV_PRB_ERASED: sum(result.record.erased_prbs for result in writer.results),
                   regs.EV_ABORT: 0})
    writer.first_log(regs.EV_FRAMING_CH, SOURCE_INGEST, prb=job.first_prb + CHANNEL_FAULT_PRB, tag=job.tag)


ERROR_CASES = {"skip": (56, skip_case), "abort": (57, abort_case), "framing": (58, framing_case)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(CASES) + sorted(ERROR_CASES), default="short")
    parser.add_argument("--out", required=True, help="folder for the case files")
    arguments = parser.parse_args()
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    print(f"write_gate_case: case {arguments.case}", flush=True)

    # Error cases run without pauses on the streams
    if arguments.case in CASES:
        seed, input_gaps, backpressure, jobs = CASES[arguments.case]
        writer = CaseWriter(seed)
        normal_case(writer, seed, jobs)
    else:
        seed, build = ERROR_CASES[arguments.case]
        input_gaps, backpressure = 0.0, 0.0
        writer = CaseWriter(seed)
        build(writer, seed)
    writer.finish(out, seed, input_gaps, backpressure)


if __name__ == "__main__":
    main()
