# Joint period of the loop
from math import gcd

import numpy as np


def rotation_period(channels=16, limit=64):
    """Smallest p with (-1)^(c(M + p)) = (-1)^(cM) for every channel c and index M."""
    c = np.arange(channels)[:, None]
    m = np.arange(limit)[None, :]
    signs = (c * m) % 2
    for p in range(1, limit):
        if np.array_equal(signs[:, p:], signs[:, :-p]):
            return p
    raise ValueError("no rotation period found")


def generator_period(length):
    # The accumulators restart at every window start, so the tones repeat with the window itself.
    return length


def joint_period(channels=16):
    synthesis = rotation_period(channels)
    analysis = rotation_period(channels)
    return synthesis * analysis // gcd(synthesis, analysis)


def legal_length(length, channels=16):
    period = joint_period(channels)
    return 1024 <= length <= 65535 and length % period == 0 and generator_period(length) % period == 0
