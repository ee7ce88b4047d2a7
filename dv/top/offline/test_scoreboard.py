# Scoreboard rules for recomputed and erased PRBs
import logging

import pytest

from tdm_model import bittrue, stream, transaction
from tdm_model.job import Config
from tdm_model.transaction import PrbInput
from tdm_top_env import (CheckError, JobExpect, OutRe, Scoreboard, U_FIRST_RE, U_PRB_ERASED,
                         U_RECOMPUTED, allow_replays)
from test_top_recovery import heavy_stimulus


def model_inputs(stim):
    return [PrbInput(H=prb.H_q, nvar=prb.nvar_q, y=prb.y_q) for prb in stim.prbs]


def output_res(result):
    # Turn the model's REs into captured output REs, as the monitor builds them
    captured = []
    for re in result.res:
        beats = stream.out_beats(re)
        data = b"".join(int(beat.tdata).to_bytes(16, "little") for beat in beats)
        captured.append(OutRe(data=data, keeps=[beat.tkeep for beat in beats],
                              users=[beat.tuser for beat in beats], tlast=bool(beats[-1].tlast)))
    return captured


def replay(stim, captured, cfg=None):
    scoreboard = Scoreboard(logging.getLogger("scoreboard"))
    job_expect = JobExpect(stim, cfg or Config())
    scoreboard.add_job(job_expect)
    for out in captured:
        scoreboard.check(out)
    return job_expect


def set_user_bit(captured, index, position, value):
    out = captured[index]
    out.users = [(user & ~(1 << position)) | (value << position) for user in out.users]


@pytest.fixture(scope="module")
def heavy():
    stim = heavy_stimulus(10)
    state = bittrue.prepare(stim.prbs[0].H_q, stim.prbs[0].nvar_q, stim.job, recomputed=True)
    assert state.capped and stim.job.swap_cap > bittrue.RECOMPUTE_CAP
    return stim


def hit_prb_zero(stim):
    stim.prbs[0].recomputed = True
    stim.prbs[0].may_erase = True
    allow_replays([stim], 0, 0)
    return stim


def test_capped_recompute_erased(heavy):
    stim = hit_prb_zero(heavy_stimulus(10))
    result = transaction.run_job(stim.job, model_inputs(stim), recomputed=[True, True],
                                 prb_erased=[True, False])
    job_expect = replay(stim, output_res(result))
    record = job_expect.record()
    assert job_expect.seen == 288 and job_expect.erased_seen == 144
    assert record["erased_prbs"] == 1 and record["recomputed_prbs"] == 2
    assert record["capped_prbs"] == result.record.capped_prbs
    assert record["clip_count"] == result.record.clip_count


def test_capped_recompute_kept(heavy):
    stim = hit_prb_zero(heavy_stimulus(10))
    result = transaction.run_job(stim.job, model_inputs(stim), recomputed=[True, False],
                                 prb_erased=[False, False])
    job_expect = replay(stim, output_res(result))
    assert job_expect.erased_seen == 0 and job_expect.record()["recomputed_prbs"] == 1
    assert result.res[0].capped


def test_erased_without_leave_fails(heavy):
    # Only a hit PRB whose recompute is capped may leave erased
    stim = heavy_stimulus(10)
    stim.prbs[0].recomputed = True
    result = transaction.run_job(stim.job, model_inputs(stim), recomputed=[True, False],
                                 prb_erased=[True, False])
    with pytest.raises(CheckError):
        replay(stim, output_res(result))


def test_erase_of_uncapped_recompute_fails(heavy):
    stim = hit_prb_zero(heavy_stimulus(10))
    light = stim.job.with_(swap_cap=16)
    stim.job = light
    result = transaction.run_job(light, model_inputs(stim), recomputed=[True, False],
                                 prb_erased=[True, False])
    with pytest.raises(CheckError):
        replay(stim, output_res(result))


def test_erase_of_part_of_prb_fails(heavy):
    stim = hit_prb_zero(heavy_stimulus(10))
    result = transaction.run_job(stim.job, model_inputs(stim), recomputed=[True, False],
                                 prb_erased=[False, False])
    captured = output_res(result)
    erased = output_res(transaction.run_job(stim.job, model_inputs(stim), recomputed=[True, False],
                                            prb_erased=[True, False]))
    captured[10:144] = erased[10:144]
    with pytest.raises(CheckError):
        replay(stim, captured)


def test_recomputed_flag_rules(heavy):
    # The hit PRB must carry the flag, and a PRB before it never does
    stim = heavy_stimulus(10)
    stim.prbs[1].recomputed = True
    allow_replays([stim], 0, 1)
    result = transaction.run_job(stim.job, model_inputs(stim), recomputed=[False, True])
    captured = output_res(result)
    replay(stim, captured)
    for index in range(144):
        set_user_bit(captured, index, U_RECOMPUTED, 1)
    with pytest.raises(CheckError):
        replay(stim, captured)
    captured = output_res(result)
    for index in range(144, 288):
        set_user_bit(captured, index, U_RECOMPUTED, 0)
    with pytest.raises(CheckError):
        replay(stim, captured)


def test_replay_flag_must_agree_within_prb(heavy):
    stim = hit_prb_zero(heavy_stimulus(10))
    result = transaction.run_job(stim.job, model_inputs(stim), recomputed=[True, True],
                                 prb_erased=[False, False])
    captured = output_res(result)
    replay(stim, captured)
    set_user_bit(captured, 200, U_RECOMPUTED, 0)
    with pytest.raises(CheckError):
        replay(stim, captured)
    captured = output_res(result)
    assert all(out.users[0] >> U_FIRST_RE & 1 for out in captured)
    set_user_bit(captured, 5, U_PRB_ERASED, 1)
    with pytest.raises(CheckError):
        replay(stim, captured)
