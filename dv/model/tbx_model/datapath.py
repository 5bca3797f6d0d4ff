# Bit-accurate datapath
import numpy as np

from .channel_gain import channel_filter
from .excite import generator_lut
from .fixed import rnd, sat, saturates, transform16
from .plant import apply_plants

CHANNELS = 16
DAC_LATENCY = 8 * 17
LOOPBACK_LATENCY = 8 * 18
ANALYSIS_LATENCY = 10
CHUNK = 4096


def tone_angles(params, k):
    product = (k[:, None] * params.word[None, :]) % params.modulus
    q = (product << 16) // params.modulus
    return (q + params.offset[None, :]) & 0xFFFF


def window_range(window, indices):
    end = window.end if window.end >= 0 else window.start + window.length
    return window.start, min(end, indices)


# Generate tones and channel sums
def channel_sums(control, progress=None):
    tones = control.tones
    indices = control.indices
    sum_re = np.zeros((indices, CHANNELS), dtype=np.int64)
    sum_im = np.zeros((indices, CHANNELS), dtype=np.int64)
    for number, window in enumerate(control.windows):
        params = control.params[window.params]
        lut_i, lut_q = generator_lut(window.excite)
        first, last = window_range(window, indices)
        scale = (np.int64(1) << (7 - params.shift)) * params.enable
        for begin in range(first, last, CHUNK):
            end = min(begin + CHUNK, last)
            k = np.arange(begin - window.start, end - window.start, dtype=np.int64)
            theta = tone_angles(params, k)
            lane_re = lut_i[theta] * scale[None, :]
            lane_im = lut_q[theta] * scale[None, :]
            sum_re[begin:end] = lane_re.reshape(end - begin, CHANNELS, tones // CHANNELS).sum(axis=2)
            sum_im[begin:end] = lane_im.reshape(end - begin, CHANNELS, tones // CHANNELS).sum(axis=2)
        if progress and number % 16 == 15:
            progress(f"generator: {number + 1} of {len(control.windows)} windows")
    headroom = control.headroom_by_index()[:, None]
    shifted_re = sum_re >> headroom
    shifted_im = sum_im >> headroom
    clipped = (saturates(shifted_re, 16) | saturates(shifted_im, 16)).any(axis=1)
    return sat(shifted_re, 16), sat(shifted_im, 16), clipped


def channel_signs(indices, channels=CHANNELS, offsets=None):
    m = np.arange(indices)[:, None] if offsets is None else (np.arange(indices) + offsets)[:, None]
    c = np.arange(channels)[None, :]
    return np.where((c * m) % 2 == 1, -1, 1).astype(np.int64)


# Run the synthesis bank
def synthesis(x_re, x_im, prototype, offsets=None, presat=False):
    """Saturated output samples and the clip marks, and with presat also the samples yr before the output
    saturation that the crest meter watches."""
    indices = x_re.shape[0]
    sign = channel_signs(indices, offsets=offsets)
    f_re, f_im = transform16(x_re * sign, x_im * sign)
    v_re = sat(rnd(f_re, 2), 16)
    v_im = sat(rnd(f_im, 2), 16)
    v_clip = (saturates(rnd(f_re, 2), 16) | saturates(rnd(f_im, 2), 16)).any(axis=1)

    pad_re = np.vstack([np.zeros((16, 16), dtype=np.int64), v_re])
    pad_im = np.vstack([np.zeros((16, 16), dtype=np.int64), v_im])
    acc_re = np.zeros((indices, 8), dtype=np.int64)
    acc_im = np.zeros((indices, 8), dtype=np.int64)
    for r in range(8):
        for i in range(16):
            tap = r + 8 * i
            column = tap % 16
            acc_re[:, r] += prototype[tap] * pad_re[16 - i:16 - i + indices, column]
            acc_im[:, r] += prototype[tap] * pad_im[16 - i:16 - i + indices, column]
    y_re = rnd(acc_re, 14)
    y_im = rnd(acc_im, 14)
    y_clip = (saturates(y_re, 16) | saturates(y_im, 16)).any(axis=1)
    outputs = (sat(y_re, 16).reshape(-1), sat(y_im, 16).reshape(-1), v_clip | y_clip, v_clip)
    if presat:
        return outputs + (y_re.reshape(-1), y_im.reshape(-1))
    return outputs


def delayed(samples, lag):
    out = np.zeros_like(samples)
    if lag < len(samples):
        out[lag:] = samples[:len(samples) - lag]
    return out


# Model the converters
def converter(y_re, y_im, delay, gain_re, gain_im, noise_re, noise_im, noise_ovr, glitch_re=0, glitch_im=0,
              taps=None, plants=()):
    return converter_port(delayed(y_re, DAC_LATENCY), delayed(y_im, DAC_LATENCY), delay, gain_re, gain_im,
                          noise_re, noise_im, noise_ovr, glitch_re, glitch_im, taps, plants)


def converter_port(dac_re, dac_im, delay, gain_re, gain_im, noise_re, noise_im, noise_ovr, glitch_re=0, glitch_im=0,
                   taps=None, plants=()):
    """ADC samples from the DAC port's samples, delayed by the converters, filtered by the channel taps and
    notched by the plants."""
    d_re = delayed(dac_re, delay)
    d_im = delayed(dac_im, delay)
    filter_over = False
    if taps is not None:
        d_re, d_im, filter_over = channel_filter(d_re, d_im, *taps)
    if plants:
        d_re, d_im, plant_over = apply_plants(d_re, d_im, plants)
        filter_over = filter_over | plant_over
    a_re = rnd(d_re * gain_re, 14) + noise_re + glitch_re
    a_im = rnd(d_im * gain_im, 14) + noise_im + glitch_im
    over = noise_ovr | filter_over | saturates(a_re, 16) | saturates(a_im, 16)
    return sat(a_re, 16), sat(a_im, 16), over


# Run the front end
def front_end(loop_re, loop_im, adc_re, adc_im, adc_ovr, fe_control, iq_gain, iq_phase, skip=()):
    """Corrected samples of every channel sample. The DC update of each channel sample in skip is left
    out, so the next one is corrected with the same estimate."""
    samples = len(loop_re)
    per_sample = np.repeat(np.arange(samples // 8), 8)
    control = fe_control[per_sample]
    select = control & 3
    use_adc = select == 0
    use_loop = select == 1
    sum_re = loop_re + adc_re
    sum_im = loop_im + adc_im
    sum_over = saturates(sum_re, 16) | saturates(sum_im, 16)
    x_re = np.select([use_adc, use_loop], [adc_re, loop_re], sat(sum_re, 16))
    x_im = np.select([use_adc, use_loop], [adc_im, loop_im], sat(sum_im, 16))
    over = np.where(use_loop, False, adc_ovr | ((select == 2) & sum_over))

    # Track the DC offset
    estimate_re = np.zeros(samples // 8, dtype=np.int64)
    estimate_im = np.zeros(samples // 8, dtype=np.int64)
    if np.any(fe_control & 0x10):
        sums_re = x_re.reshape(-1, 8).sum(axis=1)
        sums_im = x_im.reshape(-1, 8).sum(axis=1)
        e_re = e_im = 0
        for m, value in enumerate(fe_control[:samples // 8].tolist()):
            if not value & 0x10:
                e_re = e_im = 0
                continue
            estimate_re[m] = e_re
            estimate_im[m] = e_im
            if not value & 0x20 and m not in skip:
                shift = (value >> 8) & 15
                e_re = e_re + ((int(sums_re[m]) * 8192 - e_re) >> shift)
                e_im = e_im + ((int(sums_im[m]) * 8192 - e_im) >> shift)
    x1_re = sat(x_re - rnd(estimate_re[per_sample], 16), 16)
    x1_im = sat(x_im - rnd(estimate_im[per_sample], 16), 16)
    x1_re = np.where(control & 0x10, x1_re, x_re)
    x1_im = np.where(control & 0x10, x1_im, x_im)

    # Correct I/Q imbalance
    gain = iq_gain[per_sample]
    phase = iq_phase[per_sample]
    corrected = sat(rnd(x1_im * gain + x1_re * phase, 14), 16)
    x2_im = np.where(control & 0x1000, corrected, x1_im)
    return x1_re, x2_im, over, estimate_re, estimate_im


# Run the analysis bank
def analysis(x2_re, x2_im, over, prototype, offsets=None):
    indices = len(x2_re) // 8
    pad_re = np.concatenate([np.zeros(128, dtype=np.int64), x2_re])
    pad_im = np.concatenate([np.zeros(128, dtype=np.int64), x2_im])
    base = 128 + 8 * np.arange(indices)
    u_re = np.zeros((indices, 16), dtype=np.int64)
    u_im = np.zeros((indices, 16), dtype=np.int64)
    for p in range(16):
        for i in range(8):
            tap = p + 16 * i
            u_re[:, p] += pad_re[base - p - 16 * i] * prototype[tap]
            u_im[:, p] += pad_im[base - p - 16 * i] * prototype[tap]
    u_re = rnd(u_re, 15)
    u_im = rnd(u_im, 15)
    assert not saturates(u_re, 18).any() and not saturates(u_im, 18).any()
    f_re, f_im = transform16(u_re, u_im)
    sign = channel_signs(indices, offsets=offsets)
    y_re = sat(sign * rnd(f_re, 2), 16)
    y_im = sat(sign * rnd(f_im, 2), 16)

    count = np.concatenate([[0], np.cumsum(over.astype(np.int64))])
    high = np.minimum(8 * np.arange(indices) + 1, len(over))
    low = np.maximum(8 * np.arange(indices) - 127, 0)
    flagged = count[high] - count[low] > 0
    return y_re, y_im, flagged
