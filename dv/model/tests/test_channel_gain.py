# Per-channel converter gain
import numpy as np

from tbx_model.channel_gain import CENTRE, TAPS, channel_filter, channel_taps
from tbx_model.datapath import DAC_LATENCY, converter
from tbx_model.fixed import rnd, sat


def test_equal_gains_give_a_delay():
    print("channel gain: equal gains reduce to the centre tap")
    taps_re, taps_im = channel_taps([[0.5, -0.25]] * 16)
    expected_re = np.zeros(TAPS, dtype=np.int64)
    expected_im = np.zeros(TAPS, dtype=np.int64)
    expected_re[CENTRE] = 8192
    expected_im[CENTRE] = -4096
    assert np.array_equal(taps_re, expected_re) and np.array_equal(taps_im, expected_im)


def test_filter_against_scalar_formula():
    print("channel gain: scalar check of 3,000 samples")
    rng = np.random.default_rng(5)
    gains = rng.uniform(-0.7, 0.7, (16, 2)).tolist()
    taps_re, taps_im = channel_taps(gains)
    d_re = rng.integers(-32768, 32768, 3000)
    d_im = rng.integers(-32768, 32768, 3000)
    f_re, f_im, clipped = channel_filter(d_re, d_im, taps_re, taps_im)
    for n in range(0, 3000, 7):
        real = imag = 0
        for k in range(TAPS):
            if n - k >= 0:
                real += int(d_re[n - k]) * int(taps_re[k]) - int(d_im[n - k]) * int(taps_im[k])
                imag += int(d_re[n - k]) * int(taps_im[k]) + int(d_im[n - k]) * int(taps_re[k])
        assert f_re[n] == sat(rnd(real, 14), 16) and f_im[n] == sat(rnd(imag, 14), 16)
        assert clipped[n] == (sat(rnd(real, 14), 16) != rnd(real, 14) or sat(rnd(imag, 14), 16) != rnd(imag, 14))
    assert clipped.any() and not clipped.all()


def test_gain_follows_channel_centre():
    print("channel gain: response at each channel centre")
    gains = [[np.cos(c), np.sin(c) * 0.5] for c in range(16)]
    taps_re, taps_im = channel_taps(gains)
    taps = (taps_re + 1j * taps_im) / 16384
    k = np.arange(TAPS) - CENTRE
    for channel in range(16):
        centre = channel / 16 if channel < 8 else (channel - 16) / 16
        response = taps @ np.exp(-2j * np.pi * centre * k)
        assert abs(response - complex(*gains[channel])) < 0.01


def test_converter_applies_taps():
    print("channel gain: converter order of delay, taps, gain and noise")
    rng = np.random.default_rng(9)
    taps = channel_taps(rng.uniform(-0.6, 0.6, (16, 2)).tolist())
    samples = 4000
    y_re = rng.integers(-20000, 20000, samples)
    y_im = rng.integers(-20000, 20000, samples)
    noise_re = rng.integers(-5, 6, samples)
    noise_im = rng.integers(-5, 6, samples)
    over = np.zeros(samples, dtype=bool)
    a_re, a_im, a_over = converter(y_re, y_im, 24, 15000, 17000, noise_re, noise_im, over, taps=taps)
    lag = DAC_LATENCY + 24
    d_re = np.concatenate([np.zeros(lag, dtype=np.int64), y_re[:samples - lag]])
    d_im = np.concatenate([np.zeros(lag, dtype=np.int64), y_im[:samples - lag]])
    f_re, f_im, f_over = channel_filter(d_re, d_im, *taps)
    assert np.array_equal(a_re, sat(rnd(f_re * 15000, 14) + noise_re, 16))
    assert np.array_equal(a_im, sat(rnd(f_im * 17000, 14) + noise_im, 16))
    assert not (f_over & ~a_over).any()
