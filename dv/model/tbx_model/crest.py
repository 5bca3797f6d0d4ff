# Crest meter arithmetic
from dataclasses import dataclass
import math

import numpy as np

SAMPLES_PER_INDEX = 8
PEAK_BITS = 20
POWER_BITS = 50
DAC_LOW = -(1 << 15)
DAC_HIGH = (1 << 15) - 1


@dataclass(frozen=True)
class CrestReport:
    start: int
    length: int
    peak: int
    power: int
    dac_sats: int
    csum_sats: int

    @property
    def saturations(self):
        return self.dac_sats + self.csum_sats

    @property
    def crest_factor(self):
        return crest_factor(self.peak, self.power, self.length)

    @property
    def crest_db(self):
        return crest_db(self.peak, self.power, self.length)


def window_peak(yr_re, yr_im):
    yr_re = np.asarray(yr_re, dtype=np.int64)
    yr_im = np.asarray(yr_im, dtype=np.int64)
    if yr_re.size == 0:
        return 0
    peak = int(max(np.abs(yr_re).max(), np.abs(yr_im).max()))
    if peak >= 1 << PEAK_BITS:
        raise ValueError(f"peak {peak} does not fit {PEAK_BITS} bits")
    return peak


def window_power(yr_re, yr_im):
    # Sum in int64 because 8 x 65,534 samples of two squares below 2^30 stay under 2^50.
    dac_re = np.clip(np.asarray(yr_re, dtype=np.int64), DAC_LOW, DAC_HIGH)
    dac_im = np.clip(np.asarray(yr_im, dtype=np.int64), DAC_LOW, DAC_HIGH)
    if dac_re.size > SAMPLES_PER_INDEX * 65534:
        raise ValueError(f"{dac_re.size} samples exceed the longest window")
    power = int(np.sum(dac_re * dac_re)) + int(np.sum(dac_im * dac_im))
    if power >= 1 << POWER_BITS:
        raise ValueError(f"power {power} does not fit {POWER_BITS} bits")
    return power


def dac_saturations(yr_re, yr_im):
    yr_re = np.asarray(yr_re, dtype=np.int64)
    yr_im = np.asarray(yr_im, dtype=np.int64)
    outside = (yr_re < DAC_LOW) | (yr_re > DAC_HIGH) | (yr_im < DAC_LOW) | (yr_im > DAC_HIGH)
    return int(np.count_nonzero(outside))


def csum_saturations(clipped):
    """Generator indices with any channel clipped, from flags per index or per index and channel."""
    clipped = np.asarray(clipped, dtype=bool)
    if clipped.ndim == 2:
        clipped = clipped.any(axis=1)
    return int(np.count_nonzero(clipped))


def measure_window(yr_re, yr_im, clipped, start, length):
    """The report of the window at generator index start, with yr indexed by output sample and the
    clip flags by generator index, both from index zero."""
    first, last = SAMPLES_PER_INDEX * start, SAMPLES_PER_INDEX * (start + length)
    if last > len(yr_re) or start + length > len(clipped):
        raise ValueError(f"window {start} + {length} runs past the samples given")
    window_re = yr_re[first:last]
    window_im = yr_im[first:last]
    return CrestReport(start=start, length=length, peak=window_peak(window_re, window_im),
                       power=window_power(window_re, window_im),
                       dac_sats=dac_saturations(window_re, window_im),
                       csum_sats=csum_saturations(clipped[start:start + length]))


def crest_factor(peak, power, length):
    if power == 0:
        return math.inf if peak else 0.0
    return peak / math.sqrt(power / (2 * SAMPLES_PER_INDEX * length))


def crest_db(peak, power, length):
    factor = crest_factor(peak, power, length)
    if factor == 0.0:
        return -math.inf
    return 20 * math.log10(factor)


def rank_key(report):
    return (report.saturations, report.peak)


def strictly_better(candidate, best):
    return rank_key(candidate) < rank_key(best)


def best_candidate(reports):
    """Index of the winner, the earlier one on a tie."""
    best = None
    for index, report in enumerate(reports):
        if best is None or strictly_better(report, reports[best]):
            best = index
    return best
