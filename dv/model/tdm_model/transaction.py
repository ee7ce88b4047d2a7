# Job-level transaction model
from dataclasses import dataclass, field

import numpy as np

from . import bittrue as bt
from .job import Config, Job
from .stream import RE_PER_PRB, OutRe, channel_beats, out_beats, re_beats

STATUS_OK = 0
STATUS_FLAGGED = 1
STATUS_ABORTED = 2


@dataclass
class PrbInput:
    H: np.ndarray
    nvar: int
    y: np.ndarray
    ch_erased: bool = False
    re_erased: bool = False
    re_parity: tuple = ()
    state_parity: int = 0


@dataclass
class Record:
    tag: int
    status: int
    re_count: int = 0
    erased_count: int = 0
    clip_count: int = 0
    capped_prbs: int = 0
    recomputed_prbs: int = 0
    rank_def_prbs: int = 0
    erased_prbs: int = 0

    def words(self):
        return [
            (self.tag & 0xFF) | (self.status << 8) | (1 << 31),
            (self.re_count & 0xFFFF) | ((self.erased_count & 0xFFFF) << 16),
            self.clip_count & 0xFFFFFF,
            (self.capped_prbs & 0x1FF) | ((self.recomputed_prbs & 0x1FF) << 16),
            (self.rank_def_prbs & 0x1FF) | ((self.erased_prbs & 0x1FF) << 16),
        ]


@dataclass
class JobResult:
    res: list
    record: Record
    states: list = field(default_factory=list)

    def beats(self):
        return [beat for re in self.res for beat in out_beats(re)]


def prb_state(job, prb, recomputed=None, erased=None):
    # an erased channel skips the arithmetic, a second state parity hit erases the PRB
    if erased is None:
        erased = prb.state_parity >= 2
    erased = bool(prb.ch_erased or erased)
    if recomputed is None:
        recomputed = prb.state_parity >= 1
    return bt.prepare(prb.H, prb.nvar, job, erased=erased, recomputed=bool(recomputed))


def run_job(job, prbs, cfg=None, tightened=None, aborted_from=None, accepted=None,
            recomputed=None, prb_erased=None):
    """Expected output REs and completion record of one job.

    tightened: per-RE flags in job order (taken from the output), or None.
    recomputed: per-PRB recomputed flags in job order (taken from the output), or None to
    take them from the injected state parity hits.
    prb_erased: per-PRB erased flags in job order (taken from the output), or None to erase
    only on a second state parity hit. A recompute ended by its swap cap erases the PRB
    when a consumer was loaded before the hit, which only the output shows.
    aborted_from, accepted: an abort lets REs 0 .. aborted_from-1 leave normally and
    REs aborted_from .. accepted-1 leave erased with the aborted flag.
    """
    cfg = cfg or Config()
    total = len(prbs) * RE_PER_PRB
    if tightened is None:
        tightened = np.zeros(total, dtype=bool)
    tightened = np.asarray(tightened, dtype=bool).reshape(-1)
    leaving = total if accepted is None else accepted
    cut = leaving if aborted_from is None else min(aborted_from, leaving)
    res = []
    states = []
    record = Record(tag=job.tag, status=STATUS_OK)
    flagged = False

    for index, prb in enumerate(prbs):
        start = index * RE_PER_PRB
        if start >= leaving:
            break
        number = job.first_prb + index
        state = prb_state(job, prb, None if recomputed is None else recomputed[index],
                          None if prb_erased is None else prb_erased[index])
        states.append(state)
        live = max(0, min(RE_PER_PRB, cut - start))
        erased_res = np.zeros(RE_PER_PRB, dtype=bool)
        erased_res[list(prb.re_parity)] = True
        if prb.re_erased or state.erased:
            erased_res[:] = True
        out = np.zeros((RE_PER_PRB, 64), dtype=np.int64)
        fired = np.zeros(RE_PER_PRB, dtype=bool)
        clips = np.zeros(RE_PER_PRB, dtype=np.int64)
        work = np.nonzero(~erased_res[:live])[0]
        if work.size:
            out[work], fired[work], clips[work], _ = bt.detect_batch(
                state, np.asarray(prb.y, dtype=np.int64)[work], job, cfg, tightened[start + work])

        count = min(RE_PER_PRB, leaving - start)
        for re_index in range(count):
            aborted = re_index >= live
            erased = aborted or bool(erased_res[re_index])
            flags = {} if aborted else dict(
                rank_def=bool(state.rank_def), capped=bool(state.prb_capped),
                recomputed=bool(state.recomputed), prb_erased=bool(state.erased))
            re = OutRe(llr=[0] * 64 if erased else [int(v) for v in out[re_index]],
                       byte_count=job.bits, prb=number, tag=job.tag, erased=erased,
                       tightened=bool(tightened[start + re_index]) and not aborted,
                       watchdog=bool(fired[re_index]) and not erased,
                       clipped=bool(clips[re_index]) and not erased,
                       first_of_prb=re_index == 0, first_of_job=start + re_index == 0,
                       last_of_prb=re_index == count - 1,
                       last_of_job=start + re_index == leaving - 1,
                       aborted=aborted, clip_count=0 if erased else int(clips[re_index]), **flags)
            res.append(re)

            # record counts
            record.re_count += 1
            record.erased_count += int(erased)
            record.clip_count += re.clip_count
            if re_index == 0:
                record.capped_prbs += int(re.capped)
                record.recomputed_prbs += int(re.recomputed)
                record.rank_def_prbs += int(re.rank_def)
                record.erased_prbs += int(re.prb_erased)
            flagged |= re.erased or re.tightened or re.watchdog or re.rank_def or re.capped \
                or re.recomputed or re.prb_erased

    if aborted_from is not None:
        record.status = STATUS_ABORTED
    elif flagged:
        record.status = STATUS_FLAGGED
    return JobResult(res=res, record=record, states=states)


def flushed_record(job):
    return Record(tag=job.tag, status=STATUS_ABORTED)


def input_beats(job, prbs):
    # channel and RE stream beats of one job
    channel = []
    samples = []
    for index, prb in enumerate(prbs):
        number = job.first_prb + index
        channel += channel_beats(prb.H, prb.nvar, number, soj=index == 0, tag=job.tag)
        samples += re_beats(prb.y, number, soj=index == 0, tag=job.tag)
    return channel, samples
