"""Top-level tests of the normal path."""

import random

import cocotb
import numpy as np
import py3gpp

from tdm_model import bittrue, stimulus
from tdm_model import constellation as con
from tdm_top_env import (RE_PER_PRB, CheckError, JobStim, PrbData, make_stimulus, random_job,
                         setup)


def mods_for(rng, layers, mod):
    """One modulation on every used layer and random codes above them."""
    return tuple(mod if layer < layers else rng.randint(0, 3) for layer in range(8))


async def run_fixed(dut, layer_counts, seed):
    env = await setup(dut, seed, input_gaps=0.2, backpressure=0.3)
    rng = random.Random(seed)
    for layers in layer_counts:
        for mod in range(4):
            job = random_job(rng, layers=layers, mods=mods_for(rng, layers, mod), lll_en=0,
                             adaptive_en=0, prb_count=2 if mod == layers % 4 else 1)
            stim = make_stimulus(job, rng.getrandbits(32), ebn0_db=rng.uniform(8.0, 26.0))
            await env.run_job(stim)
    await env.finish()


@cocotb.test()
async def test_fixed_layers_1_2(dut):
    await run_fixed(dut, (1, 2), seed=11)


@cocotb.test()
async def test_fixed_layers_3_4(dut):
    await run_fixed(dut, (3, 4), seed=12)


@cocotb.test()
async def test_fixed_layers_5_6(dut):
    await run_fixed(dut, (5, 6), seed=13)


@cocotb.test()
async def test_fixed_layers_7_8(dut):
    await run_fixed(dut, (7, 8), seed=14)


def equal_norm_channel(rng, job):
    """Orthonormal columns of one norm, so scaling alone decides the sort order."""
    gaussian = rng.standard_normal((8, 8)) + 1j * rng.standard_normal((8, 8))
    unitary, _ = np.linalg.qr(gaussian)
    return 0.9 * unitary[:, :job.layers]


@cocotb.test()
async def test_mixed_modulations(dut):
    env = await setup(dut, 21)
    rng = random.Random(21)

    # Check QPSK on layer 0 and 256QAM on layer 1 with equal norms, which sorting swaps
    job = random_job(rng, layers=2, mods=(0, 3, 1, 1, 1, 1, 1, 1), m=8, prb_count=2)
    stim = make_stimulus(job, 2101, ebn0_db=30.0, channel=equal_norm_channel)
    perm = [list(bittrue.prepare(prb.H_q, prb.nvar_q, job).perm[:2]) for prb in stim.prbs]
    if any(order != [1, 0] for order in perm):
        raise CheckError(f"sorted order {perm} does not swap the two layers")
    dut._log.info("sorted order of the equal-norm case: %s", perm)
    await env.run_job(stim)

    # Run random mixes over more layers
    for layers in (3, 5, 8):
        job = random_job(rng, layers=layers, prb_count=1, mods=tuple(rng.randint(0, 3) for _ in range(8)))
        await env.run_job(make_stimulus(job, rng.getrandbits(32), ebn0_db=rng.uniform(12.0, 28.0)))
    await env.finish()


def identity_case(rng, job, mod, ebn0_db):
    """A single layer on antenna 0 only, with NR symbols from py3gpp."""
    bits = rng.integers(0, 2, RE_PER_PRB * con.BITS[mod])
    x = np.asarray(py3gpp.nrSymbolModulate(bits, con.NAMES[mod]))
    nvar = stimulus.noise_variance(job, ebn0_db)
    noise = np.sqrt(nvar / 2) * (rng.standard_normal((RE_PER_PRB, 8)) + 1j * rng.standard_normal((RE_PER_PRB, 8)))
    y = noise
    y[:, 0] += x
    H = np.zeros((8, 1), dtype=complex)
    H[0, 0] = 1.0
    H_q = stimulus.channel_words(H)
    return PrbData(H_q=H_q, nvar_q=stimulus.quantize_nvar(nvar), y_q=stimulus.quantize(y)), y[:, 0], nvar


PY3GPP_SOFT = ("QPSK", "16QAM")


def py3gpp_reference(received, mod, nvar):
    """Soft LLRs where py3gpp has them, else hard decisions on py3gpp's constellation as +-1."""
    name = con.NAMES[mod]
    width = con.BITS[mod]
    if name in PY3GPP_SOFT:
        return np.asarray(py3gpp.nrSymbolDemodulate(received, name, nvar, "soft")).reshape(-1, width)

    # Find the nearest point of every bit pattern that py3gpp maps
    patterns = ((np.arange(1 << width)[:, None] >> np.arange(width - 1, -1, -1)) & 1)
    points = np.asarray(py3gpp.nrSymbolModulate(patterns.reshape(-1), name))
    nearest = np.argmin(np.abs(received[:, None] - points[None, :]), axis=1)
    return 1.0 - 2.0 * patterns[nearest]


@cocotb.test()
async def test_py3gpp_identity(dut):
    env = await setup(dut, 31)
    rng = np.random.default_rng(31)
    for mod in range(4):
        job = random_job(random.Random(mod), layers=1, mods=(mod,) * 8, m=8, llr_scale=16, prb_count=1)
        prb, received, nvar = identity_case(rng, job, mod, 30.0)
        stim = JobStim(job=job, prbs=[prb])
        job_expect = await env.run_job(stim)

        # Compare every sign with py3gpp
        reference = py3gpp_reference(received, mod, nvar)
        checked = 0
        for _, re_index, seen in job_expect.captured:
            signed = [value - 256 if value > 127 else value for value in seen]
            for position, value in enumerate(signed):
                if abs(reference[re_index, position]) < 1e-3:
                    continue
                if (value > 0) != (reference[re_index, position] > 0):
                    raise CheckError(f"{con.NAMES[mod]} RE {re_index} bit {position}: LLR {value}, "
                                     f"py3gpp {reference[re_index, position]:.3f}")
                checked += 1
        dut._log.info("%s: %d LLR signs agree with py3gpp", con.NAMES[mod], checked)
        if checked < RE_PER_PRB * con.BITS[mod] // 2:
            raise CheckError(f"only {checked} signs compared for {con.NAMES[mod]}")
    await env.finish()
