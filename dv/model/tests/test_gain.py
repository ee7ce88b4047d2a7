# Saturation of the distance ahead of the LLR gain
import random

from tdm_model import bittrue as bt
from tdm_model.fixed import rnd, rsqrt

DIFF_MAX = (1 << bt.DIFF_W) - 1


def qr_gains(scale):
    """Every gain that tdm_qr writes for one LLR scale, over every noise variance."""
    gains = set()
    for nvar in range(1 << 16):
        mant, e = rsqrt(max(nvar, 1))
        gains.add((rnd(mant * mant, 15) * scale, 19 + 2 * e))
    return sorted(gains)


def magnitude(diff, gain, clip):
    mant, shift = gain
    return min(clip, max(1, rnd(diff * mant, shift)))


def test_saturated_distance_reaches_the_llr_limit():
    # Check every gain of the smallest nonzero scale, which holds the smallest gains
    gains = qr_gains(1)
    print(f"checking {len(gains)} gains of scale 1")
    assert min(mant for mant, _ in gains) >= 1 << 13
    assert max(shift for _, shift in gains) <= 33
    for mant, shift in gains:
        assert rnd(DIFF_MAX * mant, shift) >= 128, (mant, shift)
    print(f"magnitude at the limit and the smallest gain: {rnd(DIFF_MAX * (1 << 13), 33)}")


def test_saturation_changes_no_magnitude_of_a_qr_gain():
    # Compare saturated and unsaturated distances at random gains of tdm_qr
    rng = random.Random(27)
    gains = qr_gains(1)
    checked = 0
    for _ in range(20000):
        mant, shift = rng.choice(gains)
        gain = (mant * rng.choice([1, 2, 16, 100, 255]), shift)
        diff = rng.choice([rng.randint(0, 1 << 30), rng.randint(DIFF_MAX - 1000, DIFF_MAX + 1000),
                           rng.randint(0, (1 << 40) - 1)])
        clip = rng.choice([127, 64, 1])
        assert magnitude(min(diff, DIFF_MAX), gain, clip) == magnitude(diff, gain, clip)
        checked += 1
    print(f"{checked} distances give the same magnitude with and without the saturation")


def test_limit_is_tight_at_the_smallest_gain():
    # Show that a narrower saturation would change an LLR at the smallest gain
    half = (1 << (bt.DIFF_W - 1)) - 1
    assert rnd(half * (1 << 13), 33) < 127
