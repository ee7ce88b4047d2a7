# Channels, symbols and noise
from dataclasses import dataclass

import numpy as np

from . import constellation as con
from .fixed import sat, usat

ENTRY_POWER = 0.5
IN_SCALE = 1 << 12
NVAR_SCALE = 1 << 18


@dataclass
class Case:
    H: np.ndarray
    nvar: float
    bits: np.ndarray
    x: np.ndarray
    y: np.ndarray
    H_q: np.ndarray
    y_q: np.ndarray
    nvar_q: int


def rayleigh_channel(rng, layers, entry_power=ENTRY_POWER):
    shape = (8, layers)
    scale = np.sqrt(entry_power / 2)
    return scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def noise_variance(job, ebn0_db, entry_power=ENTRY_POWER):
    # Eb/N0 per transmit layer: N0 = E|h|^2 * Es / (bits per layer * Eb/N0) with Es = 1
    bits_per_layer = job.bits / job.layers
    return entry_power / (bits_per_layer * 10 ** (ebn0_db / 10))


def quantize(values, width=16):
    values = np.asarray(values)
    parts = np.stack([values.real, values.imag], axis=-1) * IN_SCALE
    return sat(np.rint(parts).astype(np.int64), width)


def quantize_nvar(nvar):
    return int(usat(int(np.rint(nvar * NVAR_SCALE)), 16))


def channel_words(H):
    # full 8x8 s16.12 matrix, columns past the layer count zero
    H_q = np.zeros((8, 8, 2), dtype=np.int64)
    H_q[:, :H.shape[1]] = quantize(H)
    return H_q


def random_bits(rng, job, count):
    return rng.integers(0, 2, (count, job.bits), dtype=np.int64)


def symbols_of(bits, job):
    count = bits.shape[0]
    x = np.zeros((count, job.layers), dtype=complex)
    start = 0
    for layer in range(job.layers):
        mod = job.mods[layer]
        width = con.BITS[mod]
        s = con.map_bits(bits[:, start:start + width], mod)
        x[:, layer] = (s[:, 0] + 1j * s[:, 1]) * con.SCALE[mod]
        start += width
    return x


def transmit(rng, H, job, ebn0_db, count, entry_power=ENTRY_POWER):
    nvar = noise_variance(job, ebn0_db, entry_power)
    bits = random_bits(rng, job, count)
    x = symbols_of(bits, job)
    noise = np.sqrt(nvar / 2) * (rng.standard_normal((count, 8)) + 1j * rng.standard_normal((count, 8)))
    y = x @ H.T + noise
    return Case(H=H, nvar=nvar, bits=bits, x=x, y=y, H_q=channel_words(H), y_q=quantize(y),
                nvar_q=quantize_nvar(nvar))
