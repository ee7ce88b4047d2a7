# Framing rules on beat sequences
import numpy as np

from tdm_model import stream, transaction
from tdm_model.framing import FramingModel, combine, ended_by_abort
from tdm_model.job import Job


def beats_of(job, count=None, rng=None):
    rng = rng or np.random.default_rng(job.tag)
    channel = []
    samples = []
    for index in range(count or job.prb_count):
        number = job.first_prb + index
        H = rng.integers(-2000, 2000, (8, 8, 2))
        y = rng.integers(-2000, 2000, (144, 8, 2))
        channel.append(stream.channel_beats(H, 100 + index, number, soj=index == 0, tag=job.tag))
        samples.append(stream.re_beats(y, number, soj=index == 0, tag=job.tag))
    return channel, samples


def flat(groups):
    return [beat for group in groups for beat in group]


def summary(started):
    return [(outcome.job.tag, [(prb.prb, prb.erased) for prb in outcome.prbs], outcome.complete)
            for outcome in started]


JOB_A = Job(tag=1, first_prb=10, prb_count=3)
JOB_B = Job(tag=2, first_prb=0, prb_count=2)
JOB_C = Job(tag=3, first_prb=5, prb_count=1)


def test_clean_jobs():
    a, _ = beats_of(JOB_A)
    b, _ = beats_of(JOB_B)
    model = FramingModel([JOB_A, JOB_B], "ch")
    started = model.feed(flat(a) + flat(b))
    assert summary(started) == [(1, [(10, False), (11, False), (12, False)], True),
                                (2, [(0, False), (1, False)], True)]
    assert model.events == 0


def test_early_and_missing_tlast():
    a, _ = beats_of(JOB_A)
    a[0][10] = stream.Beat(a[0][10].tdata, 0, 1)
    a[1][32] = stream.Beat(a[1][32].tdata, 0, 0)
    model = FramingModel([JOB_A], "ch")
    started = model.feed(flat(a))
    assert summary(started) == [(1, [(10, True), (11, True), (12, False)], True)]


def test_dropped_beat_on_re_stream():
    _, a = beats_of(JOB_A)
    del a[1][100]
    model = FramingModel([JOB_A], "re")
    started = model.feed(flat(a))
    assert summary(started) == [(1, [(10, False), (11, True), (12, False)], True)]


def test_skipped_and_repeated_prb_numbers():
    a, _ = beats_of(Job(tag=1, first_prb=10, prb_count=4))
    skipped = [a[0], a[2], a[3]]
    model = FramingModel([JOB_A.with_(prb_count=4)], "ch")
    assert summary(model.feed(flat(skipped))) == [
        (1, [(10, False), (11, True), (12, False), (13, False)], True)]
    repeated = [a[0], a[1], a[1], a[2], a[3]]
    model = FramingModel([JOB_A.with_(prb_count=4)], "ch")
    assert summary(model.feed(flat(repeated))) == [
        (1, [(10, False), (11, False), (12, False), (13, False)], True)]
    assert model.events == 1


def test_start_of_job_in_mid_job_and_later_tag():
    a, _ = beats_of(JOB_A)
    c, _ = beats_of(JOB_C)
    model = FramingModel([JOB_A, JOB_B, JOB_C], "ch")
    started = model.feed(flat(a[:1]) + flat(c))
    assert summary(started) == [(1, [(10, False), (11, True), (12, True)], True),
                                (2, [(0, True), (1, True)], True),
                                (3, [(5, False)], True)]


def test_unknown_tag_and_stray_sop():
    b, _ = beats_of(JOB_B)
    unknown = [stream.Beat(beat.tdata, beat.tuser, beat.tlast) for beat in b[0]]
    unknown[0] = stream.Beat(unknown[0].tdata, stream.in_tuser(0, soj=True, tag=99), 0)
    model = FramingModel([JOB_B], "ch")
    started = model.feed(unknown + b[1])
    assert summary(started) == [(2, [(0, True), (1, False)], True)]
    stray = [stream.Beat(b[1][0].tdata, stream.in_tuser(1), 0)] + b[1][1:]
    model = FramingModel([JOB_B], "ch")
    assert summary(model.feed(stray + flat(b))) == [(2, [(0, False), (1, False)], True)]
    assert model.events == 1


def test_combine_feeds_the_job_model():
    rng = np.random.default_rng(5)
    job = Job(layers=2, mods=(0, 1), tag=4, first_prb=0, prb_count=2)
    channel, samples = beats_of(job, rng=rng)
    del samples[1][7]
    ch = FramingModel([job], "ch").feed(flat(channel))[0]
    re = FramingModel([job], "re").feed(flat(samples))[0]
    prbs = combine(job, ch, re)
    assert not prbs[0].re_erased and prbs[1].re_erased and not prbs[1].ch_erased
    result = transaction.run_job(job, prbs)
    assert all(res.erased for res in result.res[144:]) and not result.res[0].erased


def test_abort_ends_jobs_started_before_it():
    queued = [JOB_A, JOB_B, JOB_C]

    # A start taken in the cycle of the write is handled after the abort
    ended, left = ended_by_abort(queued, [(100, 1), (400, 2)], 400)
    assert [job.tag for job in ended] == [1] and [job.tag for job in left] == [2, 3]
    ended, left = ended_by_abort(queued, [(100, 1), (400, 2)], 401)
    assert [job.tag for job in ended] == [1, 2] and [job.tag for job in left] == [3]

    # A skip to a later tag starts the jobs ahead of it, an unknown tag starts none
    ended, left = ended_by_abort(queued, [(50, 99), (120, 3)], 200)
    assert [job.tag for job in ended] == [1, 2, 3] and left == []
    ended, left = ended_by_abort(queued, [(50, 99)], 200)
    assert ended == [] and [job.tag for job in left] == [1, 2, 3]


def test_restart_after_abort_on_a_later_job():
    a, ra = beats_of(JOB_A)
    _, rb = beats_of(JOB_B)
    c, rc = beats_of(JOB_C)

    # Channel stream: A ends at the abort, C's start skips B
    model = FramingModel([JOB_A, JOB_B, JOB_C], "ch")
    model.feed(flat(a[:1]) + a[1][:10])
    model.abort()
    started = model.feed(a[1][10:] + flat(a[2:]) + flat(c))
    assert summary(started) == [(1, [(10, False)], False), (2, [(0, True), (1, True)], True),
                                (3, [(5, False)], True)]
    assert model.events == 1

    # RE stream: beats of started or unknown jobs are dropped without an event
    stray = [stream.Beat(beat.tdata, beat.tuser, beat.tlast) for beat in rb[0]]
    stray[0] = stream.Beat(stray[0].tdata, stream.in_tuser(0, soj=True, tag=99), 0)
    model = FramingModel([JOB_A, JOB_B, JOB_C], "re")
    model.feed(ra[0][:40])
    model.abort()
    started = model.feed(flat(ra) + stray + flat(rb) + flat(rc))
    assert summary(started) == [(1, [], False), (2, [(0, False), (1, False)], True),
                                (3, [(5, False)], True)]
    assert model.events == 0
