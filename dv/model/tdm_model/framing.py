# Framing rules of one input stream
from dataclasses import dataclass, field

from .stream import CH_BEATS, PRB_SHIFT, RE_BEATS, RE_PER_PRB, SOJ, SOP, TAG_SHIFT


@dataclass
class PrbOutcome:
    prb: int
    beats: list = None
    erased: bool = False


@dataclass
class JobOutcome:
    job: object
    prbs: list = field(default_factory=list)
    complete: bool = False


class FramingModel:
    """Applies the framing checks of one stream to a beat sequence.

    jobs: the queued jobs in push order. kind: "ch" or "re".
    """

    def __init__(self, jobs, kind):
        self.pending = list(jobs)
        self.length = CH_BEATS if kind == "ch" else RE_BEATS * RE_PER_PRB
        self.current = None
        self.next_prb = 0
        self.collecting = None
        self.draining = False
        self.started = []
        self.events = 0
        self.restarting = False

    # job bookkeeping
    def _last(self):
        return self.current.job.first_prb + self.current.job.prb_count - 1

    def _erase_until(self, number):
        while self.current is not None and self.next_prb < number and self.next_prb <= self._last():
            self.current.prbs.append(PrbOutcome(self.next_prb, None, True))
            self.next_prb += 1
        self._close_if_done()

    def _close_if_done(self):
        if self.current is not None and self.next_prb > self._last():
            self.current.complete = True
            self.current = None

    def _start(self, job):
        self.current = JobOutcome(job)
        self.started.append(self.current)
        self.next_prb = job.first_prb

    def _take(self, number, beat):
        # a PRB taken by its received number
        if self.current is None:
            return
        if number < self.next_prb or number > self._last():
            self.events += 1
            self.draining = True
            return
        if number > self.next_prb:
            self.events += 1
            self._erase_until(number)
        self.collecting = PrbOutcome(number, [beat], False)

    def _finish_prb(self, erased):
        outcome = self.collecting
        self.collecting = None
        if self.current is None:
            return
        if erased:
            outcome.erased = True
            outcome.beats = None
            self.draining = True
            self.events += 1
        self.current.prbs.append(outcome)
        self.next_prb = outcome.prb + 1
        self._close_if_done()

    def _sop(self, beat):
        soj = bool(beat.tuser & SOJ)
        number = (beat.tuser >> PRB_SHIFT) & 0x1FF
        tag = (beat.tuser >> TAG_SHIFT) & 0xFF
        self.draining = False

        # after an abort, wait without events for a job that this stream may start
        if self.restarting:
            if not soj or tag not in [job.tag for job in self.pending]:
                return
            self.restarting = False
        if not soj:
            if self.current is None:
                self.events += 1
                self.draining = True
                return
            self._take(number, beat)
            return

        # start of job, ending the current one first
        if self.current is not None:
            self.events += 1
            self._erase_until(self._last() + 1)
        if not self.pending:
            self.draining = True
            return
        tags = [job.tag for job in self.pending]
        if tag in tags:
            index = tags.index(tag)
            for skipped in self.pending[:index]:
                self.events += 1
                self._start(skipped)
                self._erase_until(self._last() + 1)
            job = self.pending[index]
            del self.pending[:index + 1]
            self._start(job)
            self._take(number, beat)
        else:
            # an unknown tag starts the oldest job, and this PRB is erased
            self.events += 1
            job = self.pending.pop(0)
            self._start(job)
            self._take(number, beat)
            if self.collecting is not None:
                self._finish_prb(True)

    def abort(self):
        """End the open job and drop the PRB in progress."""
        self.current = None
        self.collecting = None
        self.draining = False
        self.restarting = True

    def feed(self, beats):
        for beat in beats:
            if beat.tuser & SOP:
                if self.collecting is not None:
                    self._finish_prb(True)
                self._sop(beat)
                if self.collecting is not None and beat.tlast:
                    self._finish_prb(True)
                continue
            if self.collecting is None:
                continue
            self.collecting.beats.append(beat)
            count = len(self.collecting.beats)
            if beat.tlast:
                self._finish_prb(count != self.length)
            elif count == self.length:
                self._finish_prb(True)
        return self.started


def ended_by_abort(queued, channel_starts, effect_cycle):
    """Split the queued jobs at an abort into the jobs that it ends and those still queued.

    queued: the jobs not yet started before the first of channel_starts, in push order.
    channel_starts: (cycle, tag) of every start-of-job beat that the channel port took.
    effect_cycle: the cycle in which the CONTROL write takes effect.
    """
    pending = list(queued)
    ended = []
    for cycle, tag in sorted(channel_starts):
        if cycle >= effect_cycle:
            break

        # a later tag starts every job ahead of it too
        tags = [job.tag for job in pending]
        if tag in tags:
            index = tags.index(tag)
            ended += pending[:index + 1]
            del pending[:index + 1]
    return ended, pending


def combine(job, channel, samples):
    """PRB inputs of one job from its channel and RE stream outcomes."""
    from .stream import decode_channel, decode_re
    from .transaction import PrbInput
    import numpy as np

    prbs = []
    for ch, re in zip(channel.prbs, samples.prbs):
        if ch.erased:
            H, nvar = np.zeros((8, 8, 2), dtype=np.int64), 0
        else:
            H, nvar = decode_channel(ch.beats)
        y = np.zeros((RE_PER_PRB, 8, 2), dtype=np.int64) if re.erased else decode_re(re.beats)
        prbs.append(PrbInput(H=H, nvar=nvar, y=y, ch_erased=ch.erased, re_erased=re.erased))
    return prbs
