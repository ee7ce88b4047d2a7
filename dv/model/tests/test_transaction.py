# Stream beats and the job-level model
import numpy as np

from tdm_model import bittrue as bt
from tdm_model import stimulus, stream, transaction
from tdm_model.job import Config, Job
from tdm_model.transaction import PrbInput


def make_prbs(rng, job, count, ebn0_db=20.0):
    prbs = []
    for _ in range(count):
        H = stimulus.rayleigh_channel(rng, job.layers)
        case = stimulus.transmit(rng, H, job, ebn0_db, stream.RE_PER_PRB)
        H_words = case.H_q.copy()
        H_words[:, job.layers:] = rng.integers(-30000, 30000, (8, 8 - job.layers, 2))
        prbs.append(PrbInput(H=H_words, nvar=case.nvar_q, y=case.y_q))
    return prbs


def test_input_beats_round_trip():
    rng = np.random.default_rng(1)
    job = Job(layers=3, mods=(0, 1, 2), tag=0xA5, first_prb=270, prb_count=2)
    prbs = make_prbs(rng, job, 2)
    channel, samples = transaction.input_beats(job, prbs)
    assert len(channel) == 66 and len(samples) == 2 * 576
    assert channel[0].tuser == 1 | 2 | (270 << 2) | (0xA5 << 11)
    assert channel[33].tuser == 1 | (271 << 2) | (0xA5 << 11)
    assert [beat.tlast for beat in channel].count(1) == 2 and channel[32].tlast == 1
    assert all(beat.tuser == 0 for n, beat in enumerate(channel) if n % 33)
    assert samples[575].tlast == 1 and samples[576].tuser & 1
    H, nvar = stream.decode_channel(channel[33:66])
    assert np.array_equal(H, prbs[1].H) and nvar == prbs[1].nvar
    assert np.array_equal(stream.decode_re(samples[:576]), prbs[0].y)


def test_job_output_matches_unit_chain():
    rng = np.random.default_rng(2)
    job = Job(layers=5, mods=(0, 1, 2, 3, 2), tag=7, first_prb=10, prb_count=2, lll_en=1,
              adaptive_en=1, c=40)
    prbs = make_prbs(rng, job, 2, ebn0_db=10.0)
    tightened = np.zeros(288, dtype=bool)
    tightened[150:170] = True
    cfg = Config(watchdog_limit=1, tight_shift=2)
    result = transaction.run_job(job, prbs, cfg, tightened=tightened)
    assert len(result.res) == 288
    for n in (0, 3, 149, 160, 287):
        state = bt.prepare(prbs[n // 144].H, prbs[n // 144].nvar, job)
        expected = bt.detect_re(state, prbs[n // 144].y[n % 144], job, cfg, tightened=tightened[n])
        re = result.res[n]
        assert re.llr == expected.llr and re.watchdog == expected.watchdog
        assert re.clipped == expected.clipped and re.tightened == bool(tightened[n])
    assert result.res[0].first_of_job and result.res[0].first_of_prb
    assert result.res[143].last_of_prb and not result.res[143].last_of_job
    assert result.res[287].last_of_job and result.res[144].prb == 11
    assert result.record.status == transaction.STATUS_FLAGGED
    assert result.record.re_count == 288 and result.record.erased_count == 0


def test_out_beats_round_trip_and_packing():
    rng = np.random.default_rng(3)
    job = Job(layers=3, mods=(3, 3, 2), tag=9, first_prb=0, prb_count=1)
    prbs = make_prbs(rng, job, 1)
    result = transaction.run_job(job, prbs)
    beats = result.beats()
    assert len(beats) == 144 * 2
    assert beats[0].tkeep == 0xFFFF and beats[1].tkeep == 0x003F
    assert beats[-1].tlast == 1 and sum(beat.tlast for beat in beats) == 1
    assert beats[0].tuser & (1 << stream.OUT_FIRST_JOB) and beats[-1].tuser & (1 << stream.OUT_LAST_JOB)
    assert (beats[1].tdata >> 48) == 0
    parsed = stream.parse_out(beats, lambda tag: job.bits)
    for got, want in zip(parsed, result.res):
        assert got.llr == want.llr and got.prb == want.prb and got.tag == want.tag
        assert got.first_of_prb == want.first_of_prb and got.last_of_prb == want.last_of_prb
        assert got.clipped == want.clipped and got.watchdog == want.watchdog


def test_erasures_and_record():
    rng = np.random.default_rng(4)
    job = Job(layers=2, mods=(1, 1), tag=3, first_prb=5, prb_count=4)
    prbs = make_prbs(rng, job, 4)
    prbs[0].re_parity = (7,)
    prbs[1].ch_erased = True
    prbs[2].re_erased = True
    prbs[3].state_parity = 1
    result = transaction.run_job(job, prbs)
    res = result.res
    assert res[7].erased and res[7].llr == [0] * 64 and not res[7].prb_erased
    assert not res[6].erased
    assert all(re.erased and re.prb_erased for re in res[144:288])
    assert all(re.erased and not re.prb_erased for re in res[288:432])
    assert all(re.recomputed and not re.erased for re in res[432:])
    record = result.record
    assert record.status == transaction.STATUS_FLAGGED
    assert record.erased_count == 1 + 288 and record.erased_prbs == 1 and record.recomputed_prbs == 1
    words = record.words()
    assert words[0] == 3 | (1 << 8) | (1 << 31)
    assert words[1] == 576 | (289 << 16)


def test_abort_cuts_prb():
    rng = np.random.default_rng(5)
    job = Job(layers=1, mods=(0,), tag=1, first_prb=0, prb_count=2)
    prbs = make_prbs(rng, job, 2)
    result = transaction.run_job(job, prbs, aborted_from=100, accepted=200)
    res = result.res
    assert len(res) == 200
    assert not res[99].erased and res[100].erased and res[100].aborted
    assert res[143].last_of_prb and res[199].last_of_prb and res[199].last_of_job
    assert result.record.status == transaction.STATUS_ABORTED and result.record.erased_count == 100
    assert transaction.flushed_record(job).words()[1:] == [0, 0, 0, 0]


def test_ok_record_and_clip_does_not_flag():
    rng = np.random.default_rng(6)
    job = Job(layers=4, mods=(0,) * 4, tag=2, first_prb=0, prb_count=1)
    prbs = make_prbs(rng, job, 1, ebn0_db=0.0)
    result = transaction.run_job(job, prbs)
    flagged = any(re.watchdog or re.rank_def or re.capped for re in result.res)
    if not flagged:
        assert result.record.status == transaction.STATUS_OK
    assert result.record.clip_count == sum(re.clip_count for re in result.res)


def test_recomputed_flags_from_output():
    rng = np.random.default_rng(106)
    job = Job(layers=8, mods=(2,) * 8, tag=9, first_prb=40, prb_count=2, lll_en=1, delta=99,
              swap_cap=255)

    # Draw a PRB that needs more swaps than a recompute allows
    for trial in range(200):
        H = stimulus.rayleigh_channel(rng, 8)
        H[:, 1:] = H[:, 1:] + rng.uniform(0, 3) * H[:, :1]
        case = stimulus.transmit(rng, H / 4, job, 23.0, stream.RE_PER_PRB)
        if bt.prepare(case.H_q, case.nvar_q, job).swaps > bt.RECOMPUTE_CAP:
            break
    heavy = PrbInput(H=case.H_q, nvar=case.nvar_q, y=case.y_q)
    prbs = [heavy, make_prbs(rng, job, 1, ebn0_db=23.0)[0]]

    # The flags read from the output decide the cap, not the injected hits
    plain = transaction.run_job(job, prbs)
    again = transaction.run_job(job, prbs, recomputed=[True, False])
    assert not plain.res[0].capped and not plain.res[0].recomputed
    assert again.states[0].swaps == bt.RECOMPUTE_CAP
    assert again.res[0].capped and again.res[0].recomputed and again.res[143].recomputed
    assert not again.res[144].recomputed
    assert again.record.capped_prbs == 1 and again.record.recomputed_prbs == 1
    assert again.record.status == transaction.STATUS_FLAGGED
    assert [re.llr for re in again.res[144:]] == [re.llr for re in plain.res[144:]]
    prbs[0].state_parity = 1
    assert transaction.run_job(job, prbs).res[0].capped


def test_capped_recompute_erased_from_output():
    rng = np.random.default_rng(106)
    job = Job(layers=8, mods=(2,) * 8, tag=9, first_prb=40, prb_count=2, lll_en=1, delta=99,
              swap_cap=255)

    # Draw a PRB that the recompute cap ends
    for trial in range(200):
        H = stimulus.rayleigh_channel(rng, 8)
        H[:, 1:] = H[:, 1:] + rng.uniform(0, 3) * H[:, :1]
        case = stimulus.transmit(rng, H / 4, job, 23.0, stream.RE_PER_PRB)
        if bt.prepare(case.H_q, case.nvar_q, job).swaps > bt.RECOMPUTE_CAP:
            break
    prbs = [PrbInput(H=case.H_q, nvar=case.nvar_q, y=case.y_q, state_parity=1),
            make_prbs(rng, job, 1, ebn0_db=23.0)[0]]

    # Keep the capped entry when the output shows the PRB as not erased
    kept = transaction.run_job(job, prbs, recomputed=[True, True], prb_erased=[False, False])
    assert kept.states[0].capped and not kept.states[0].erased
    assert all(re.capped and re.recomputed and not re.erased for re in kept.res[:144])

    # Erase every RE of the PRB when the output shows it erased
    result = transaction.run_job(job, prbs, recomputed=[True, True], prb_erased=[True, False])
    first = result.res[:144]
    assert all(re.erased and re.prb_erased and re.recomputed for re in first)
    assert not any(re.capped or re.rank_def or any(re.llr) for re in first)
    assert all(re.recomputed and not re.erased for re in result.res[144:])
    assert [re.llr for re in result.res[144:]] == [re.llr for re in kept.res[144:]]
    record = result.record
    assert record.erased_prbs == 1 and record.recomputed_prbs == 2 and record.capped_prbs == 0
    assert record.erased_count == 144 and record.status == transaction.STATUS_FLAGGED

    # Follow the injected hits when no flags are given
    assert not transaction.run_job(job, prbs).res[0].erased
