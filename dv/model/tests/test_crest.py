# Crest meter arithmetic
import math

import numpy as np
import pytest

from tbx_model.crest import (CrestReport, best_candidate, crest_db, crest_factor, csum_saturations,
                             dac_saturations, measure_window, rank_key, strictly_better, window_peak,
                             window_power)


def report(saturations, peak, dac=None):
    dac = saturations if dac is None else dac
    return CrestReport(start=0, length=1040, peak=peak, power=1, dac_sats=dac, csum_sats=saturations - dac)


def test_small_window_by_hand():
    print("crest: two-index window worked by hand")
    # Window at index 1 of length 2 covers samples 8 to 23.
    yr_re = np.zeros(40, dtype=np.int64)
    yr_im = np.zeros(40, dtype=np.int64)
    yr_re[8], yr_im[8] = 3, -4
    yr_re[9], yr_im[9] = 40000, 40000
    yr_re[12] = -32768
    yr_im[15] = 32768
    yr_im[23] = -50000
    yr_re[7] = yr_re[24] = 90000
    clipped = np.zeros((5, 16), dtype=bool)
    clipped[1, 3] = clipped[1, 9] = clipped[2, 0] = clipped[0, 0] = clipped[3, 5] = True

    result = measure_window(yr_re, yr_im, clipped, 1, 2)

    assert result.peak == 50000
    # 9 + 16 + 2 x 32,767^2 + 32,768^2 + 32,767^2 + 32,768^2
    assert result.power == 25 + 3 * 32767 ** 2 + 2 * 32768 ** 2
    # Samples 9, 15 and 23 lie outside, -32,768 does not
    assert result.dac_sats == 3
    assert result.csum_sats == 2
    assert result.saturations == 5


def test_power_is_exact_at_the_longest_window():
    length = 65534
    print(f"crest: power of a saturated window at N = {length}")
    samples = 8 * length
    low = np.full(samples, -60000, dtype=np.int64)
    assert window_power(low, low) == 2 * samples * 2 ** 30
    assert window_power(low, low) < 2 ** 50
    high = np.full(samples, 60000, dtype=np.int64)
    assert window_power(high, -high) == samples * (32767 ** 2 + 32768 ** 2)
    assert dac_saturations(high, low) == samples
    assert window_peak(high, low) == 60000


def test_power_has_no_wrap_in_random_windows():
    rng = np.random.default_rng(5)
    print("crest: power against Python integers")
    for _ in range(4):
        yr_re = rng.integers(-70000, 70000, 8 * 1040)
        yr_im = rng.integers(-70000, 70000, 8 * 1040)
        clip = lambda v: max(-32768, min(32767, int(v)))
        expected = sum(clip(a) ** 2 + clip(b) ** 2 for a, b in zip(yr_re, yr_im))
        assert window_power(yr_re, yr_im) == expected
        assert window_peak(yr_re, yr_im) == max(abs(int(v)) for v in np.r_[yr_re, yr_im])


def test_peak_beyond_twenty_bits_is_refused():
    print("crest: peak wider than 20 bits")
    with pytest.raises(ValueError):
        window_peak(np.array([1 << 20]), np.array([0]))
    assert window_peak(np.array([0]), np.array([-(1 << 20) + 1])) == (1 << 20) - 1


def test_csum_flags_per_index():
    print("crest: channel clips counted once per index")
    flags = np.array([[0, 1, 1], [0, 0, 0], [1, 0, 0]], dtype=bool)
    assert csum_saturations(flags) == 2
    assert csum_saturations(flags.any(axis=1)) == 2


def test_crest_factor_of_a_sine_and_a_square():
    length = 1040
    print("crest: sine at 3.01 dB and square at 0 dB")
    # A complex exponential of amplitude A puts A^2 in every sample and A^2 / 2 in each part.
    phase = 2 * np.pi * 7 * np.arange(8 * length) / (8 * length)
    amplitude = 20000
    sine_re = np.rint(amplitude * np.cos(phase)).astype(np.int64)
    sine_im = np.rint(amplitude * np.sin(phase)).astype(np.int64)
    factor = crest_factor(window_peak(sine_re, sine_im), window_power(sine_re, sine_im), length)
    assert abs(factor - math.sqrt(2)) < 1e-3

    level = 24 * 128
    square_re = np.where(np.cos(phase) < 0, -level, level)
    square_im = np.where(np.sin(phase) < 0, -level, level)
    power = window_power(square_re, square_im)
    assert power == 2 * 8 * length * level ** 2
    assert crest_factor(level, power, length) == 1.0
    assert crest_db(level, power, length) == 0.0


def test_ranking_key():
    print("crest: saturations first, then peak")
    assert rank_key(report(3, 100)) == (3, 100)
    assert strictly_better(report(0, 40000), report(1, 20000))
    assert strictly_better(report(0, 19999), report(0, 20000))
    assert not strictly_better(report(0, 20000), report(0, 20000))
    assert not strictly_better(report(2, 10, dac=0), report(2, 10, dac=2))
    assert not strictly_better(report(1, 100), report(0, 30000))


def test_best_keeps_the_earlier_on_a_tie():
    print("crest: first best wins ties")
    reports = [report(4, 10), report(0, 30000), report(0, 25000), report(0, 25000), report(1, 100)]
    assert best_candidate(reports) == 2
    assert best_candidate([report(0, 5)] * 3) == 0
    assert best_candidate([]) is None
