# Noise-floor scoring
import numpy as np
import pytest

from noise_floor import LIMIT_DB, compare_noise, report_noise


def series(gains_db, windows=64, seed=7):
    """Float64 noise for each tone and the same noise scaled by the tone's gain in dB."""
    generator = np.random.default_rng(seed)
    shape = (len(gains_db), windows)
    reference = generator.normal(size=shape) + 1j * generator.normal(size=shape)
    scale = 10 ** (np.asarray(gains_db, dtype=float) / 20)
    return reference * scale[:, None], reference


def test_two_db_below_is_a_miss():
    print("noise floor: a tone 2 dB below the float64 chain")
    measured, reference = series([0.0, -2.0, 0.0])

    difference, misses = compare_noise(measured, reference, np.ones(3, dtype=bool))

    assert difference[1] == pytest.approx(-2.0)
    assert list(misses) == [1]


def test_two_db_above_is_a_miss():
    print("noise floor: a tone 2 dB above the float64 chain")
    measured, reference = series([0.0, 2.0, 0.0])

    difference, misses = compare_noise(measured, reference, np.ones(3, dtype=bool))

    assert difference[1] == pytest.approx(2.0)
    assert list(misses) == [1]


def test_within_the_limit_on_each_side_passes():
    print("noise floor: tones 1.4 dB below and above the float64 chain")
    gains = [-1.4, 1.4, -1.0, 1.0, 0.0]
    measured, reference = series(gains)

    difference, misses = compare_noise(measured, reference, np.ones(len(gains), dtype=bool))

    assert difference == pytest.approx(gains, abs=1e-9)
    assert len(misses) == 0


def test_every_miss_printed_with_its_side():
    print("noise floor: report of the range and of both misses")
    gains = [0.5, -2.0, 2.0, -0.3]
    measured, reference = series(gains)
    difference, misses = compare_noise(measured, reference, np.ones(len(gains), dtype=bool))
    lines = []

    report_noise(difference, misses, say=lines.append)

    assert "lowest -2.00 dB (tone 1)" in lines[0]
    assert "median 0.10 dB" in lines[0]
    assert "highest 2.00 dB (tone 2)" in lines[0]
    assert any("tone 1 -2.00 dB, below" in line for line in lines[1:])
    assert any("tone 2 +2.00 dB, above" in line for line in lines[1:])
    assert len(lines) == 3


def test_disabled_tone_is_not_scored():
    print("noise floor: a disabled tone far off the float64 chain")
    measured, reference = series([0.0, -20.0, 0.0])

    difference, misses = compare_noise(measured, reference, np.array([True, False, True]))

    assert np.isnan(difference[1])
    assert len(misses) == 0


def test_silent_tone_is_a_miss():
    print("noise floor: a tone with no noise at all")
    measured, reference = series([0.0, 0.0])
    measured[1] = 0

    difference, misses = compare_noise(measured, reference, np.ones(2, dtype=bool))

    assert difference[1] == -np.inf
    assert list(misses) == [1]


def test_unusable_estimate_is_refused():
    print("noise floor: estimates that cannot be compared")
    measured, reference = series([0.0, 0.0])
    silent_reference = reference.copy()
    silent_reference[0] = 0
    broken = measured.copy()
    broken[1, 5] = np.nan

    with pytest.raises(ValueError):
        compare_noise(measured, silent_reference, np.ones(2, dtype=bool))
    with pytest.raises(ValueError):
        compare_noise(broken, reference, np.ones(2, dtype=bool))
    with pytest.raises(ValueError):
        compare_noise(measured, reference[:, :32], np.ones(2, dtype=bool))
    with pytest.raises(ValueError):
        compare_noise(measured, reference, np.zeros(2, dtype=bool))


def test_limit_is_the_requirement():
    print("noise floor: limit of 1.5 dB")
    assert LIMIT_DB == 1.5
