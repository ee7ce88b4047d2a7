"""Framing rules of the input streams, and the packed records seen at the ingest ports."""

from dataclasses import dataclass, field

CH_BEATS = 33
RE_PER_PRB = 144
RE_BEATS = 4
PRB_BEATS_RE = RE_PER_PRB * RE_BEATS

JOB_FIELDS = [
    ("seq", 4),
    ("tag", 8),
    ("first_prb", 9),
    ("prb_count", 9),
    ("layers", 4),
    ("mods", 16),
    ("delta", 7),
    ("m", 4),
    ("c", 8),
    ("adaptive_en", 1),
    ("lll_en", 1),
    ("swap_cap", 8),
    ("llr_scale", 8),
]
JOB_W = sum(width for _, width in JOB_FIELDS)

PRB_INFO_FIELDS = [
    ("job", JOB_W),
    ("prb", 9),
    ("chan_entry", 3),
    ("first_of_job", 1),
    ("last_of_job", 1),
    ("recompute", 1),
    ("erased", 1),
    ("rank_def", 1),
    ("capped", 1),
    ("recomputed", 1),
]

CHAN_ENTRY_FIELDS = [
    ("flag", 1),
    ("seq", 4),
    ("prb", 9),
    ("entry", 3),
]

CHAN_OLDEST_FIELDS = [
    ("flag", 1),
    ("erased", 1),
    ("seq", 4),
    ("prb", 9),
    ("entry", 3),
]

RE_FIELDS = [
    ("job", JOB_W),
    ("prb", 9),
    ("re_idx", 8),
    ("first_of_prb", 1),
    ("last_of_prb", 1),
    ("first_of_job", 1),
    ("last_of_job", 1),
    ("erased", 1),
    ("no_state", 1),
    ("marker", 1),
    ("y", 256),
]


def pack(fields, values):
    """Pack a dict into an integer, first field in the most significant bits."""
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    """Split an integer into a dict of fields."""
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


@dataclass
class Job:
    seq: int
    tag: int
    first_prb: int
    prb_count: int
    layers: int = 4
    mods: int = 0x5A5A
    delta: int = 75
    m: int = 4
    c: int = 32
    adaptive_en: int = 1
    lll_en: int = 1
    swap_cap: int = 40
    llr_scale: int = 16

    @property
    def last_prb(self):
        return self.first_prb + self.prb_count - 1

    def fields(self):
        return {name: getattr(self, name) for name, _ in JOB_FIELDS}

    def packed(self):
        return pack(JOB_FIELDS, self.fields())


@dataclass
class Beat:
    data: int
    sop: int = 0
    soj: int = 0
    prb: int = 0
    tag: int = 0
    last: int = 0
    reserved: int = 0

    @property
    def user(self):
        return (self.sop | (self.soj << 1) | ((self.prb & 0x1FF) << 2) | ((self.tag & 0xFF) << 11)
                | ((self.reserved & 0x1F) << 19))


@dataclass
class PrbOutcome:
    """One PRB as a stream delivers it: its words, or None when erased."""

    job: Job
    prb: int
    words: list | None

    @property
    def erased(self):
        return self.words is None


@dataclass
class StreamResult:
    prbs: list = field(default_factory=list)
    errors: int = 0
    events: int = 0


def prb_beats(rng, job, prb, beats, first):
    """Beats of one well-formed PRB with random payload."""
    out = []
    for index in range(beats):
        beat = Beat(data=rng.getrandbits(64))
        if index == 0:
            beat.sop = 1
            beat.prb = prb
            if first:
                beat.soj = 1
                beat.tag = job.tag
        beat.last = int(index == beats - 1)
        out.append(beat)
    return out


def job_beats(rng, job, beats):
    """Beats of a whole job."""
    out = []
    for prb in range(job.first_prb, job.last_prb + 1):
        out.extend(prb_beats(rng, job, prb, beats, prb == job.first_prb))
    return out


def apply_rules(jobs, beats, beats_per_prb):
    """Run one stream's beats through the framing rules of the interface document.

    jobs is the push order. Every job that this stream starts or completes appears in the result
    with each of its PRBs exactly once, in order, erased where the rules say so. errors counts the
    failed checks, and events the beats that fail at least one, which is the number of framing
    events that the stream raises.
    """
    result = StreamResult()
    pending = list(jobs)
    job = None
    expected = 0
    current = None
    current_words = []
    draining = False
    beat_failed = False

    def emit(prb, words):
        result.prbs.append(PrbOutcome(job, prb, words))

    def fail():
        nonlocal beat_failed
        result.errors += 1
        beat_failed = True

    def end_if_done():
        nonlocal job
        if expected > job.last_prb:
            job = None

    for beat in beats:
        # Count one event for the beat before
        result.events += int(beat_failed)
        beat_failed = False

        # Inside a PRB
        if current is not None:
            complete = len(current_words) + 1 == beats_per_prb
            if beat.sop:
                fail()
                emit(current, None)
                expected = current + 1
                current = None
                end_if_done()
            elif beat.last != complete:
                fail()
                emit(current, None)
                expected = current + 1
                current = None
                end_if_done()
                draining = True
                continue
            else:
                current_words.append(beat.data)
                if complete:
                    emit(current, current_words)
                    expected = current + 1
                    current = None
                    end_if_done()
                continue

        # Discard up to the next start of PRB
        if draining:
            if not beat.sop:
                continue
            draining = False

        if not beat.sop:
            fail()
            draining = True
            continue

        # A start of a job this stream may start ends the running job, with the rest of it erased.
        # Any other start of job is a stray beat that erases the expected PRB, and the job goes on.
        startable = any(waiting.tag == beat.tag for waiting in pending)
        if beat.soj and job is not None:
            fail()
            if not startable:
                emit(expected, None)
                expected += 1
                end_if_done()
                draining = True
                continue
            for prb in range(expected, job.last_prb + 1):
                emit(prb, None)
            job = None

        if job is None:
            if not beat.soj:
                fail()
                draining = True
                continue
            if not pending:
                continue
            if beat.tag != pending[0].tag:
                fail()
                if not startable:
                    draining = True
                    continue
                # Start each job ahead of the tagged one and erase all of it, then take the beat
                while pending[0].tag != beat.tag:
                    job = pending.pop(0)
                    for prb in range(job.first_prb, job.last_prb + 1):
                        emit(prb, None)
            job = pending.pop(0)
            expected = job.first_prb

        # PRB number
        if beat.prb < expected or beat.prb > job.last_prb:
            fail()
            draining = True
            continue
        if beat.prb > expected:
            fail()
            for prb in range(expected, beat.prb):
                emit(prb, None)

        # A PRB that ends on its first beat is erased
        if beat.last:
            fail()
            emit(beat.prb, None)
            expected = beat.prb + 1
            end_if_done()
            draining = True
            continue
        current = beat.prb
        current_words = [beat.data]
        if beats_per_prb == 1:
            raise ValueError("a PRB has more than one beat")

    result.events += int(beat_failed)
    return result


def expected_records(result):
    """PRB records that the channel side sends, in order."""
    records = []
    for outcome in result.prbs:
        job = outcome.job
        records.append({
            "seq": job.seq,
            "tag": job.tag,
            "prb": outcome.prb,
            "erased": int(outcome.erased),
            "first_of_job": int(outcome.prb == job.first_prb),
            "last_of_job": int(outcome.prb == job.last_prb),
        })
    return records


def expected_tokens(result):
    """RE tokens that the RE side sends, in order."""
    tokens = []
    for outcome in result.prbs:
        job = outcome.job
        for re_idx in range(RE_PER_PRB):
            if outcome.erased:
                y = 0
            else:
                y = 0
                for part in range(RE_BEATS):
                    y |= outcome.words[RE_BEATS * re_idx + part] << (64 * part)
            tokens.append({
                "seq": job.seq,
                "tag": job.tag,
                "prb": outcome.prb,
                "re_idx": re_idx,
                "first_of_prb": int(re_idx == 0),
                "last_of_prb": int(re_idx == RE_PER_PRB - 1),
                "first_of_job": int(re_idx == 0 and outcome.prb == job.first_prb),
                "last_of_job": int(re_idx == RE_PER_PRB - 1 and outcome.prb == job.last_prb),
                "erased": int(outcome.erased),
                "no_state": 0,
                "marker": 0,
                "y": y,
            })
    return tokens


class ChannelEntries:
    """Channel entries in the order that the PRB records name them, and the oldest live one.

    The unit takes an entry when a PRB opens, before its record leaves, so an entry can be live in
    the unit and not yet known here. Such an entry is younger than every entry named by a record,
    and it can turn erased when its PRB breaks, so its erased flag is final only with its record.
    """

    def __init__(self):
        self.held = []
        self.stale = set()
        self.live_records = []

    def job_started(self, seq):
        # Count later records of this sequence number as the new job's
        self.stale.discard(seq)

    def record(self, record):
        # Forget what was held under this index, which the unit has freed to take it again
        self.held = [item for item in self.held if item["entry"] != record["chan_entry"]]
        live = record["seq"] not in self.stale
        self.held.append({"entry": record["chan_entry"], "seq": record["seq"], "prb": record["prb"],
                          "erased": record["erased"], "live": live})
        if live:
            self.live_records.append((record["seq"], record["prb"], record["chan_entry"], record["erased"]))

    def release(self, word):
        fields = unpack(CHAN_ENTRY_FIELDS, word)
        if fields["flag"]:
            # Release every live entry of that name
            self.held = [item for item in self.held
                         if not (item["live"] and item["seq"] == fields["seq"] and item["prb"] == fields["prb"])]
        else:
            self.held = [item for item in self.held if item["entry"] != fields["entry"]]

    def abort(self, started_seqs):
        """Every held entry waits for its ended job, and so do the records still to come of every
        job started before the abort."""
        for item in self.held:
            item["live"] = False
        self.stale |= set(started_seqs)

    def oldest(self):
        """(seq, prb, entry, erased) of the oldest live entry named by a record, or None."""
        for item in self.held:
            if item["live"]:
                return item["seq"], item["prb"], item["entry"], item["erased"]
        return None
