# Excitation mode and phase plan
from dataclasses import dataclass

import numpy as np

from .fixed import cordic_lut

SINE, SQUARE = 0, 1
SQUARE_LEVEL = 24
SEED_MASK = 0xFFFFFFFF

_SQUARE_LUT = None


def square_lut():
    """Lane values (I, Q) of a square tone for every angle theta, before the amplitude shift."""
    global _SQUARE_LUT
    if _SQUARE_LUT is None:
        theta = np.arange(65536, dtype=np.int64)
        sine_sign = (theta >> 15) & 1
        cosine_sign = sine_sign ^ ((theta >> 14) & 1)
        _SQUARE_LUT = (np.where(cosine_sign == 1, -SQUARE_LEVEL, SQUARE_LEVEL).astype(np.int64),
                       np.where(sine_sign == 1, -SQUARE_LEVEL, SQUARE_LEVEL).astype(np.int64))
    return _SQUARE_LUT


def generator_lut(mode):
    """Lane values of one mode. The reference sign of a part is set where its value is negative."""
    return square_lut() if mode == SQUARE else cordic_lut()


def xorshift32(x):
    x ^= (x << 13) & SEED_MASK
    x ^= x >> 17
    x ^= (x << 5) & SEED_MASK
    return x & SEED_MASK


def dither(seed, tones):
    """d_t of tones 0 to tones - 1: the top 16 bits of x_(t+1) from x_0 = seed."""
    values = np.zeros(tones, dtype=np.int64)
    x = seed & SEED_MASK
    for tone in range(tones):
        x = xorshift32(x)
        values[tone] = x >> 16
    return values


@dataclass(frozen=True)
class Plan:
    enable: bool = False
    seed: int = 1

    def offsets(self, offsets):
        """Phase offsets that a staging pass loads with this plan."""
        offsets = np.asarray(offsets, dtype=np.int64)
        if not self.enable:
            return offsets.copy()
        return (offsets + dither(self.seed, len(offsets))) & 0xFFFF


PLAN_RESET = Plan(False, 1)
