#!/usr/bin/env python3
"""Write stimulus and expected results for the front-end and analysis-bank testbench.

The expected values follow the sections Front end, Transform and Analysis bank
of the datapath chapter (doc/datapath.rst). Each segment starts from reset with
counter C = 0. A channel sample uses the front-end settings presented in its
first cycle.
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
SAMPLE_RATE_MHZ = 1800.0
CHANNEL_SPACING_MHZ = 112.5
CHANNELS = 16
DECIMATION = 8
LANES = 4
TAPS = 128
LAT_ANLY = 10
FIRST_CHECKED = TAPS // DECIMATION
SEED = 20261220

INPUT_ADC = 0
INPUT_LOOPBACK = 1
INPUT_SUM = 2

TWIDDLES = [(16384, 0), (15137, 6270), (11585, 11585), (6270, 15137), (0, 16384),
            (-6270, 15137), (-11585, 11585), (-15137, 6270), (-16384, 0), (-15137, -6270)]

SWEEP_CHANNELS = (0, 4, 8, 12)
SWEEP_EDGE_MHZ = 84.0
SWEEP_POINTS = 31
SWEEP_BLOCK = 20
SWEEP_MEASURED = 4
SWEEP_AMPLITUDE = 7000


def rnd(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def clips(value, bits):
    return (value < -(1 << (bits - 1))) | (value > (1 << (bits - 1)) - 1)


def load_prototype():
    lines = (ROOT / "dv" / "model" / "prototype.txt").read_text().splitlines()
    taps = np.array([int(line) for line in lines if line and not line.startswith("#")], dtype=np.int64)
    assert taps.size == TAPS
    return taps


class Segment:
    """Converter samples and per-channel-sample settings of one run after reset."""

    def __init__(self, name, length):
        self.name = name
        self.length = length
        count = length * DECIMATION
        self.adc_re = np.zeros(count, dtype=np.int64)
        self.adc_im = np.zeros(count, dtype=np.int64)
        self.adc_ovr = np.zeros(count, dtype=bool)
        self.loop_re = np.zeros(count, dtype=np.int64)
        self.loop_im = np.zeros(count, dtype=np.int64)
        self.select = np.full(length, INPUT_ADC, dtype=np.int64)
        self.dc_enable = np.zeros(length, dtype=bool)
        self.dc_freeze = np.zeros(length, dtype=bool)
        self.dc_shift = np.zeros(length, dtype=np.int64)
        self.iq_enable = np.zeros(length, dtype=bool)
        self.iq_gain = np.full(length, 16384, dtype=np.int64)
        self.iq_phase = np.zeros(length, dtype=np.int64)
        self.sweep = []

    def set_adc(self, value):
        self.adc_re = sat(np.round(value.real), 16).astype(np.int64)
        self.adc_im = sat(np.round(value.imag), 16).astype(np.int64)


# Front end, one channel sample at a time
def front_end(seg):
    count = seg.length * DECIMATION
    per = np.repeat(np.arange(seg.length), DECIMATION)
    select = seg.select[per]

    sum_re = seg.adc_re + seg.loop_re
    sum_im = seg.adc_im + seg.loop_im
    x_re = np.where(select == INPUT_ADC, seg.adc_re,
                    np.where(select == INPUT_LOOPBACK, seg.loop_re, sat(sum_re, 16)))
    x_im = np.where(select == INPUT_ADC, seg.adc_im,
                    np.where(select == INPUT_LOOPBACK, seg.loop_im, sat(sum_im, 16)))
    over = np.where(select == INPUT_LOOPBACK, False, seg.adc_ovr)
    over = over | ((select == INPUT_SUM) & (clips(sum_re, 16) | clips(sum_im, 16)))

    estimate = np.zeros((seg.length, 2), dtype=np.int64)
    x1_re = x_re.copy()
    x1_im = x_im.copy()
    e = [0, 0]
    for m in range(seg.length):
        estimate[m] = e
        span = slice(DECIMATION * m, DECIMATION * (m + 1))
        if seg.dc_enable[m]:
            x1_re[span] = sat(x_re[span] - int(rnd(e[0], 16)), 16)
            x1_im[span] = sat(x_im[span] - int(rnd(e[1], 16)), 16)
            if not seg.dc_freeze[m]:
                sums = (int(x_re[span].sum()), int(x_im[span].sum()))
                e = [e[part] + ((sums[part] * 8192 - e[part]) >> int(seg.dc_shift[m])) for part in range(2)]
        else:
            e = [0, 0]

    gain = seg.iq_gain[per]
    phase = seg.iq_phase[per]
    corrected = sat(rnd(x1_im * gain + x1_re * phase, 14), 16)
    x2_im = np.where(seg.iq_enable[per], corrected, x1_im)
    assert x1_re.size == count
    return x1_re, x2_im, over, estimate


# Transform of section Transform, rows of 16 points
def transform(z_re, z_im):
    a_re = np.zeros(z_re.shape[:-1] + (4, 4), dtype=np.int64)
    a_im = np.zeros_like(a_re)
    for b in range(4):
        for s in range(4):
            for a in range(4):
                power = (a * s) % 4
                zr = z_re[..., 4 * a + b]
                zi = z_im[..., 4 * a + b]
                rotated = [(zr, zi), (-zi, zr), (-zr, -zi), (zi, -zr)][power]
                a_re[..., b, s] += rotated[0]
                a_im[..., b, s] += rotated[1]
    b_re = np.zeros_like(a_re)
    b_im = np.zeros_like(a_re)
    for b in range(4):
        for s in range(4):
            tr, ti = TWIDDLES[b * s]
            ar = a_re[..., b, s]
            ai = a_im[..., b, s]
            b_re[..., b, s] = rnd(ar * tr - ai * ti, 14)
            b_im[..., b, s] = rnd(ar * ti + ai * tr, 14)
    f_re = np.zeros(z_re.shape, dtype=np.int64)
    f_im = np.zeros(z_re.shape, dtype=np.int64)
    for s in range(4):
        for t in range(4):
            for b in range(4):
                power = (b * t) % 4
                br = b_re[..., b, s]
                bi = b_im[..., b, s]
                rotated = [(br, bi), (-bi, br), (-br, -bi), (bi, -br)][power]
                f_re[..., s + 4 * t] += rotated[0]
                f_im[..., s + 4 * t] += rotated[1]
    return f_re, f_im


def check_transform():
    rng = np.random.default_rng(1)
    z = rng.integers(-1000, 1000, size=(4, 16)) + 1j * rng.integers(-1000, 1000, size=(4, 16))
    f_re, f_im = transform(z.real.astype(np.int64), z.imag.astype(np.int64))
    exact = np.fft.ifft(z, axis=-1) * 16
    assert np.max(np.abs(f_re + 1j * f_im - exact)) < 8, "transform does not follow the positive kernel"


# Analysis bank for outputs FIRST_CHECKED and later
def analysis(x2_re, x2_im, over, prototype, outputs):
    index = np.arange(outputs)
    u_re = np.zeros((outputs, CHANNELS), dtype=np.int64)
    u_im = np.zeros((outputs, CHANNELS), dtype=np.int64)
    valid = index >= FIRST_CHECKED
    newest = DECIMATION * index[valid]
    for p in range(CHANNELS):
        for i in range(DECIMATION):
            tap = p + CHANNELS * i
            u_re[valid, p] += x2_re[newest - tap] * prototype[tap]
            u_im[valid, p] += x2_im[newest - tap] * prototype[tap]
    u_re = rnd(u_re, 15)
    u_im = rnd(u_im, 15)
    assert not clips(u_re, 18).any() and not clips(u_im, 18).any()
    f_re, f_im = transform(u_re, u_im)
    odd = (np.arange(CHANNELS)[None, :] * index[:, None]) % 2 == 1
    y_re = sat(np.where(odd, -rnd(f_re, 2), rnd(f_re, 2)), 16)
    y_im = sat(np.where(odd, -rnd(f_im, 2), rnd(f_im, 2)), 16)

    flags = np.zeros(outputs, dtype=bool)
    for m in range(outputs):
        low = max(DECIMATION * m - (TAPS - 1), 0)
        flags[m] = bool(over[low:DECIMATION * m + 1].any())
    return y_re, y_im, flags


def tones(count, parts):
    n = np.arange(count)
    value = np.zeros(count, dtype=complex)
    for freq_mhz, amplitude, phase in parts:
        value += amplitude * np.exp(1j * (2 * np.pi * freq_mhz / SAMPLE_RATE_MHZ * n + phase))
    return value


# Segments
def random_segment(rng):
    seg = Segment("random_and_rails", 120)
    count = seg.length * DECIMATION
    seg.adc_re = rng.integers(-32768, 32768, count)
    seg.adc_im = rng.integers(-32768, 32768, count)
    seg.adc_ovr = rng.random(count) < 0.004
    seg.loop_re = rng.integers(-32768, 32768, count)
    seg.loop_im = rng.integers(-32768, 32768, count)
    # full-scale DC and a full-scale tone at the centre of channel 1 drive
    # the outputs past both rails, also in the negated odd channels
    seg.adc_re[8 * 40:8 * 60] = 32767
    seg.adc_im[8 * 40:8 * 60] = 32767
    seg.adc_re[8 * 60:8 * 80] = -32768
    seg.adc_im[8 * 60:8 * 80] = -32768
    span = np.arange(8 * 80, 8 * 110)
    centre = tones(span.size, [(CHANNEL_SPACING_MHZ, 32767, 0.0)]) * np.exp(2j * np.pi * span[0] / CHANNELS)
    seg.adc_re[span] = sat(np.round(centre.real), 16).astype(np.int64)
    seg.adc_im[span] = sat(np.round(centre.imag), 16).astype(np.int64)
    return seg


def tone_segment(rng):
    seg = Segment("tones_dc_iq", 200)
    count = seg.length * DECIMATION
    parts = [
        (0.0, 4000, 0.3),
        (3 * CHANNEL_SPACING_MHZ + 84.0, 4000, 1.1),
        (-7 * CHANNEL_SPACING_MHZ - 84.0, 4000, 2.0),
        (5 * CHANNEL_SPACING_MHZ + 56.25, 3500, 0.7),
        (-2 * CHANNEL_SPACING_MHZ, 3000, 2.9),
    ]
    value = tones(count, parts) + (1500 - 900j)
    value += rng.normal(0, 60, count) + 1j * rng.normal(0, 60, count)
    seg.set_adc(value)
    seg.adc_ovr = rng.random(count) < 0.001
    seg.dc_enable[:] = True
    seg.dc_enable[170:176] = False
    seg.dc_shift[:60] = 2
    seg.dc_shift[60:150] = 5
    seg.dc_shift[150:155] = 0
    seg.dc_shift[155:] = 3
    seg.dc_freeze[100:131] = True
    seg.iq_enable[40:185] = True
    seg.iq_gain[:120] = 17000
    seg.iq_phase[:120] = -2500
    seg.iq_gain[120:] = 12000
    seg.iq_phase[120:] = 3000
    return seg


def loopback_segment(rng):
    seg = Segment("loopback", 70)
    count = seg.length * DECIMATION
    seg.select[:] = INPUT_LOOPBACK
    seg.loop_re = rng.integers(-32768, 32768, count)
    seg.loop_im = rng.integers(-32768, 32768, count)
    seg.adc_re = rng.integers(-32768, 32768, count)
    seg.adc_im = rng.integers(-32768, 32768, count)
    seg.adc_ovr = rng.random(count) < 0.2
    seg.dc_enable[:] = True
    seg.dc_shift[:] = 3
    seg.iq_enable[:] = True
    seg.iq_gain[:] = -20000
    seg.iq_phase[:] = 9000
    return seg


def sum_segment(rng):
    seg = Segment("sum", 90)
    count = seg.length * DECIMATION
    seg.select[:] = INPUT_SUM
    seg.adc_re = rng.integers(-12000, 12000, count)
    seg.adc_im = rng.integers(-12000, 12000, count)
    spikes = rng.random(count) < 0.01
    seg.adc_re[spikes] = 30000
    seg.loop_re = rng.integers(-20000, 20000, count)
    seg.loop_im = rng.integers(-20000, 20000, count)
    seg.adc_ovr = rng.random(count) < 0.003
    seg.dc_enable[:] = True
    seg.dc_shift[:] = 1
    seg.iq_enable[:] = True
    seg.iq_gain[:] = 16000
    seg.iq_phase[:] = -700
    return seg


def edge_segment(rng):
    seg = Segment("overrange_edges", 140)
    count = seg.length * DECIMATION
    seg.adc_re = rng.integers(-200, 200, count)
    seg.adc_im = rng.integers(-200, 200, count)
    # last sample of the support of output 30, first sample of output 95's
    for sample in (8 * 30, 8 * 50 + 7, 8 * 70 + 1, 8 * 95 - 127):
        seg.adc_ovr[sample] = True
    # one saturating sum and nothing else in the summing stretch
    seg.select[100:] = INPUT_SUM
    seg.adc_re[8 * 120 + 2] = 5000
    seg.loop_re[8 * 120 + 2] = 30000
    # over-range just before the next reset
    seg.adc_ovr[-3:] = True
    return seg


def sweep_segment():
    seg = Segment("flatness_sweep", SWEEP_POINTS * SWEEP_BLOCK + LAT_ANLY + 1)
    count = seg.length * DECIMATION
    value = np.zeros(count, dtype=complex)
    offsets = np.linspace(-SWEEP_EDGE_MHZ, SWEEP_EDGE_MHZ, SWEEP_POINTS)
    for point, offset in enumerate(offsets):
        start = point * SWEEP_BLOCK
        stop = count if point == SWEEP_POINTS - 1 else (start + SWEEP_BLOCK) * DECIMATION
        span = np.arange(start * DECIMATION, stop)
        for channel in SWEEP_CHANNELS:
            centre = channel * CHANNEL_SPACING_MHZ
            freq = centre + offset
            value[span] += SWEEP_AMPLITUDE * np.exp(2j * np.pi * freq / SAMPLE_RATE_MHZ * span)
            seg.sweep.append((channel, start + FIRST_CHECKED, SWEEP_MEASURED, int(round(offset * 1000))))
    seg.set_adc(value)
    return seg


# Output files
def hex_word(value, bits):
    return format(int(value) & ((1 << bits) - 1), f"0{(bits + 3) // 4}x")


def pack_word(re, im):
    word = 0
    for lane in range(LANES):
        word |= (int(re[lane]) & 0xFFFF) << (32 * lane)
        word |= (int(im[lane]) & 0xFFFF) << (32 * lane + 16)
    return word


def cfg_word(seg, m):
    word = int(seg.select[m]) << 39
    word |= int(seg.dc_enable[m]) << 38
    word |= int(seg.dc_freeze[m]) << 37
    word |= int(seg.dc_shift[m]) << 33
    word |= int(seg.iq_enable[m]) << 32
    word |= (int(seg.iq_gain[m]) & 0xFFFF) << 16
    word |= int(seg.iq_phase[m]) & 0xFFFF
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    check_transform()
    prototype = load_prototype()
    rng = np.random.default_rng(SEED)
    segments = [random_segment(rng), tone_segment(rng), loopback_segment(rng), sum_segment(rng),
                edge_segment(rng), sweep_segment()]

    stim_lines = []
    expect_lines = []
    estimate_lines = []
    segment_lines = []
    sweep_lines = []
    for number, seg in enumerate(segments):
        print(f"segment {seg.name}: {seg.length} channel samples")
        x2_re, x2_im, over, estimate = front_end(seg)
        outputs = seg.length - LAT_ANLY
        y_re, y_im, flags = analysis(x2_re, x2_im, over, prototype, outputs)
        rails = int(((np.abs(y_re[FIRST_CHECKED:]) >= 32767) | (np.abs(y_im[FIRST_CHECKED:]) >= 32767)).sum())
        print(f"  {int(over.sum())} samples over range, {int(flags[FIRST_CHECKED:].sum())} flagged outputs, "
              f"{rails} channel outputs at a rail")

        segment_lines.append(f"{len(stim_lines)} {seg.length * 2} {len(expect_lines)} {outputs} "
                             f"{len(estimate_lines)} {seg.name}")
        for cycle in range(seg.length * 2):
            m = cycle // 2
            span = slice(LANES * cycle, LANES * (cycle + 1))
            ovr_bits = sum(int(bit) << lane for lane, bit in enumerate(seg.adc_ovr[span]))
            event = int(over[span].any())
            stim = (event << 301) | (cfg_word(seg, m) << 260) | (ovr_bits << 256)
            stim |= pack_word(seg.loop_re[span], seg.loop_im[span]) << 128
            stim |= pack_word(seg.adc_re[span], seg.adc_im[span])
            stim_lines.append(hex_word(stim, 302))
        for m in range(outputs):
            word = int(flags[m]) << 512
            for chan in range(CHANNELS):
                word |= (int(y_re[m, chan]) & 0xFFFF) << (32 * chan)
                word |= (int(y_im[m, chan]) & 0xFFFF) << (32 * chan + 16)
            expect_lines.append(hex_word(word, 513))
        for m in range(seg.length):
            estimate_lines.append(hex_word((int(estimate[m, 1]) << 32) | (int(estimate[m, 0]) & 0xFFFFFFFF), 64))
        for channel, first, count, offset_khz in seg.sweep:
            sweep_lines.append(f"{number} {channel} {first} {count} {offset_khz}")

    (args.out / "stim.hex").write_text("\n".join(stim_lines) + "\n")
    (args.out / "expect.hex").write_text("\n".join(expect_lines) + "\n")
    (args.out / "estimate.hex").write_text("\n".join(estimate_lines) + "\n")
    (args.out / "segments.txt").write_text("\n".join(segment_lines) + "\n")
    (args.out / "sweep.txt").write_text("\n".join(sweep_lines) + "\n")
    print(f"wrote {len(stim_lines)} cycles, {len(expect_lines)} outputs and {len(sweep_lines)} sweep points "
          f"to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
