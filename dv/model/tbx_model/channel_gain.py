# Per-channel converter gain
import numpy as np

from .fixed import rnd, sat, saturates

CHANNELS = 16
TAPS = 97
CENTRE = (TAPS - 1) // 2
KAISER_BETA = 5.0
TAP_SHIFT = 14


def prototype():
    """Low-pass prototype with its cutoff at half the channel spacing, 1/32 of the converter rate."""
    k = np.arange(TAPS) - CENTRE
    return np.sinc(k / CHANNELS) / CHANNELS * np.kaiser(TAPS, KAISER_BETA)


def channel_taps(gains):
    """Integer taps (real, imaginary), 2^14 is unity, from 16 complex gains given as [re, im] pairs."""
    gains = np.array([complex(float(re), float(im)) for re, im in gains])
    if len(gains) != CHANNELS:
        raise ValueError(f"channel_gains needs {CHANNELS} entries, found {len(gains)}")
    if np.abs(gains).max() > 1.0:
        raise ValueError("channel gains must not exceed 1 in magnitude")

    # Shift the prototype to every channel centre, c x 1/16 of the converter rate
    k = np.arange(TAPS) - CENTRE
    carriers = np.exp(2j * np.pi * np.outer(np.arange(CHANNELS), k) / CHANNELS)
    taps = prototype() * (gains @ carriers)
    scale = 1 << TAP_SHIFT
    return (np.round(taps.real * scale).astype(np.int64), np.round(taps.imag * scale).astype(np.int64))


def channel_filter(d_re, d_im, taps_re, taps_im):
    """f[n] = sat16(rnd(sum over k of h[k] x d[n - k], 14)), part by part, with d zero before index 0.
    Returns both parts and the samples where either part saturated."""
    count = len(d_re)
    real = np.convolve(d_re, taps_re)[:count] - np.convolve(d_im, taps_im)[:count]
    imag = np.convolve(d_re, taps_im)[:count] + np.convolve(d_im, taps_re)[:count]
    real = rnd(real, TAP_SHIFT)
    imag = rnd(imag, TAP_SHIFT)
    clipped = saturates(real, 16) | saturates(imag, 16)
    return sat(real, 16), sat(imag, 16), clipped


def measured_gains(completed, reference, tones):
    """Complex gain of each channel, from the tone values of clean sent windows of a run with the channel
    gains against a run of the same case whose converter has a plain delay in their place."""
    per_channel = tones // CHANNELS
    numerator = np.zeros(CHANNELS, dtype=complex)
    denominator = np.zeros(CHANNELS)
    used = 0
    for entry, base in zip(completed, reference):
        if entry["window"].sequence != base["window"].sequence:
            raise ValueError("the two runs completed different windows")
        if entry["flags"] or base["flags"] or entry["output"] != "sent":
            continue
        value = entry["i"] + 1j * entry["q"]
        plain = base["i"] + 1j * base["q"]
        numerator += (value * np.conj(plain)).reshape(CHANNELS, per_channel).sum(axis=1)
        denominator += (np.abs(plain) ** 2).reshape(CHANNELS, per_channel).sum(axis=1)
        used += 1
    if used == 0 or (denominator == 0).any():
        raise ValueError("no clean window with every channel's tones to measure the gains")
    return numerator / denominator, used
