# LLR signs and order against py3gpp on an identity channel
import numpy as np
import pytest
from py3gpp import nrSymbolDemodulate

from tdm_model import bittrue as bt
from tdm_model import constellation as con
from tdm_model import stimulus
from tdm_model.job import Job


# py3gpp demodulates BPSK, QPSK and 16QAM only
@pytest.mark.parametrize("mod", [con.QPSK, con.QAM16])
def test_single_layer_identity_channel(mod):
    rng = np.random.default_rng(mod)
    job = Job(layers=1, mods=(mod,), m=8, llr_scale=16)
    count = 200
    bits = rng.integers(0, 2, (count, con.BITS[mod]))
    x = con.modulate(bits.reshape(-1), mod)
    nvar = 10 ** (-(6 + 6 * mod) / 10)
    noise = np.sqrt(nvar / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    received = x + noise

    # antenna 0 sees the layer with gain 1, the others see nothing
    H = np.zeros((8, 1), dtype=complex)
    H[0, 0] = 1.0
    y = np.zeros((count, 8), dtype=complex)
    y[:, 0] = received
    state = bt.prepare(stimulus.channel_words(H), stimulus.quantize_nvar(nvar), job)
    out, _, _, _ = bt.detect_batch(state, stimulus.quantize(y), job)
    ours = out[:, :con.BITS[mod]]

    theirs = np.asarray(nrSymbolDemodulate(received, con.NAMES[mod], nvar, "soft")).reshape(count, -1)
    confident = np.abs(theirs) > 1.0
    agree = (np.sign(ours) == np.sign(theirs))[confident].mean()
    print(f"{con.NAMES[mod]}: signs agree on {agree:.4f} of {confident.sum()} confident bits")
    assert agree > 0.995
    unsaturated = (np.abs(ours) < 100) & (np.abs(theirs) < 100) & confident
    if unsaturated.sum() > 20:
        correlation = np.corrcoef(ours[unsaturated], theirs[unsaturated])[0, 1]
        print(f"{con.NAMES[mod]}: LLR correlation {correlation:.3f} on {unsaturated.sum()} bits")
        assert correlation > 0.9
