#!/usr/bin/env python3
"""Write stimulus and expected values for tb_synth.

The expected values come from a model of the channel sum, the 16-point
transform and the synthesis bank written from doc/datapath.rst.
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
CHANNELS = 16
PHASES = 8
TAPS = 128
SAMPLE_RATE_MHZ = 1800.0
FLAT_EDGE_MHZ = 84.0
STOP_EDGE_MHZ = 141.0
IDLE_INDICES = 64
FLUSH_INDICES = 24
FFT_VECTORS = 200
TONE_COUNTS = (1024, 64)
SEED = 20261220


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return np.clip(value, low, high)


def times_j_power(re, im, power):
    power %= 4
    if power == 0:
        return re, im
    if power == 1:
        return -im, re
    if power == 2:
        return -re, -im
    return im, -re


def twiddles():
    angle = 2.0 * np.pi * np.arange(10) / 16.0
    table_re = np.round(16384.0 * np.cos(angle)).astype(np.int64)
    table_im = np.round(16384.0 * np.sin(angle)).astype(np.int64)
    listed = [(16384, 0), (15137, 6270), (11585, 11585), (6270, 15137), (0, 16384),
              (-6270, 15137), (-11585, 11585), (-15137, 6270), (-16384, 0), (-15137, -6270)]
    assert [tuple(int(v) for v in pair) for pair in zip(table_re, table_im)] == listed
    return table_re, table_im


TWIDDLE_RE, TWIDDLE_IM = twiddles()


def transform(z_re, z_im):
    """Rounded 16-point transform with the positive kernel, last axis of length 16."""
    z_re = np.asarray(z_re, dtype=np.int64)
    z_im = np.asarray(z_im, dtype=np.int64)
    shape = z_re.shape
    b_re = np.zeros(shape[:-1] + (4, 4), dtype=np.int64)
    b_im = np.zeros_like(b_re)
    for b in range(4):
        for s in range(4):
            a_re = np.zeros(shape[:-1], dtype=np.int64)
            a_im = np.zeros_like(a_re)
            for a in range(4):
                term_re, term_im = times_j_power(z_re[..., 4 * a + b], z_im[..., 4 * a + b], a * s)
                a_re = a_re + term_re
                a_im = a_im + term_im
            t_re = int(TWIDDLE_RE[b * s])
            t_im = int(TWIDDLE_IM[b * s])
            b_re[..., b, s] = rnd(a_re * t_re - a_im * t_im, 14)
            b_im[..., b, s] = rnd(a_re * t_im + a_im * t_re, 14)
    f_re = np.zeros(shape, dtype=np.int64)
    f_im = np.zeros_like(f_re)
    for s in range(4):
        for t in range(4):
            for b in range(4):
                term_re, term_im = times_j_power(b_re[..., b, s], b_im[..., b, s], b * t)
                f_re[..., s + 4 * t] += term_re
                f_im[..., s + 4 * t] += term_im
    return f_re, f_im


def channel_sum(lane_re, lane_im, headroom):
    """X_c[g] and the clip flag of every generator index."""
    count, tones = lane_re.shape
    slots = tones // CHANNELS
    sum_re = lane_re.reshape(count, CHANNELS, slots).sum(axis=2)
    sum_im = lane_im.reshape(count, CHANNELS, slots).sum(axis=2)
    assert np.abs(sum_re).max() < (1 << 19) and np.abs(sum_im).max() < (1 << 19)
    shifted_re = sum_re >> headroom[:, None]
    shifted_im = sum_im >> headroom[:, None]
    x_re = sat(shifted_re, 16)
    x_im = sat(shifted_im, 16)
    clip = np.any((x_re != shifted_re) | (x_im != shifted_im), axis=1)
    return x_re, x_im, clip


def synthesis(x_re, x_im, proto):
    """DAC samples y[n] and the synth clip flag of every generator index."""
    count = x_re.shape[0]
    channel = np.arange(CHANNELS)
    sign = np.where((np.arange(count)[:, None] * channel[None, :]) % 2 == 1, -1, 1)
    f_re, f_im = transform(x_re * sign, x_im * sign)
    raw_re = rnd(f_re, 2)
    raw_im = rnd(f_im, 2)
    v_re = sat(raw_re, 16)
    v_im = sat(raw_im, 16)
    clip = np.any((v_re != raw_re) | (v_im != raw_im), axis=1)

    y_re = np.zeros(PHASES * count, dtype=np.int64)
    y_im = np.zeros_like(y_re)
    for index in range(count):
        for r in range(PHASES):
            acc_re = 0
            acc_im = 0
            for i in range(16):
                if index - i < 0:
                    continue
                coeff = int(proto[r + 8 * i])
                point = (r + 8 * i) % 16
                acc_re += coeff * int(v_re[index - i, point])
                acc_im += coeff * int(v_im[index - i, point])
            out_re = rnd(acc_re, 14)
            out_im = rnd(acc_im, 14)
            y_re[PHASES * index + r] = sat(out_re, 16)
            y_im[PHASES * index + r] = sat(out_im, 16)
            if y_re[PHASES * index + r] != out_re or y_im[PHASES * index + r] != out_im:
                clip[index] = True
    return y_re, y_im, clip


def cordic_like(rng, shape):
    """Lane parts as the tone lanes form them: +/-31 at most, shifted by the amplitude."""
    angle = rng.uniform(0.0, 2.0 * np.pi, shape)
    part_re = np.round(31.0 * np.cos(angle)).astype(np.int64)
    part_im = np.round(31.0 * np.sin(angle)).astype(np.int64)
    return part_re, part_im


def stimulus(tones, rng):
    """Lane values per generator index and tone, and the headroom per index."""
    segments = []

    def add(lane_re, lane_im, headroom, name):
        segments.append((lane_re, lane_im, headroom, name))

    zeros = np.zeros((IDLE_INDICES, tones), dtype=np.int64)
    add(zeros, zeros, np.zeros(IDLE_INDICES, dtype=np.int64), "idle")

    # Random tones with random amplitude and enable
    count = 64
    part_re, part_im = cordic_like(rng, (count, tones))
    amp = rng.choice(8, size=(count, tones), p=[0.4, 0.2, 0.1, 0.1, 0.05, 0.05, 0.05, 0.05])
    enable = rng.random((count, tones)) < 0.8
    scale = np.where(enable, 1 << (7 - amp), 0)
    headroom = np.repeat(rng.integers(0, 5, count // 8), 8)
    add(part_re * scale, part_im * scale, headroom, "random tones")

    # Full 13-bit range of the lane type
    count = 32
    lane_re = rng.integers(-4096, 4096, (count, tones))
    lane_im = rng.integers(-4096, 4096, (count, tones))
    lane_re[:4] = -4096
    lane_im[:4] = -4096
    lane_re[4:8] = 4095
    lane_im[4:8] = 4095
    headroom = np.repeat(np.arange(4), 8)
    add(lane_re, lane_im, headroom, "full range")

    # One tone in channel 5
    count = 32
    lane_re = np.zeros((count, tones), dtype=np.int64)
    lane_im = np.zeros_like(lane_re)
    tone = 5 * (tones // CHANNELS) + 1
    angle = 2.0 * np.pi * 0.137 * np.arange(count)
    lane_re[:, tone] = np.round(31.0 * np.cos(angle)).astype(np.int64) << 7
    lane_im[:, tone] = np.round(31.0 * np.sin(angle)).astype(np.int64) << 7
    add(lane_re, lane_im, np.zeros(count, dtype=np.int64), "single tone")

    # Every tone in phase, at every headroom
    count = 64
    index = np.arange(count)
    sign = np.where((index // 4) % 2 == 0, 1, -1)
    lane_re = np.repeat((31 * 128 * sign)[:, None], tones, axis=1)
    lane_im = np.repeat((-31 * 128 * sign)[:, None], tones, axis=1)
    lane_im[(index // 2) % 2 == 1] = 0
    headroom = index // 8
    add(lane_re, lane_im, headroom, "in phase")

    # Negative half only
    count = 32
    part_re, part_im = cordic_like(rng, (count, tones))
    lower = np.arange(tones) < tones // 2
    part_re[:, lower] = 0
    part_im[:, lower] = 0
    add(part_re << 7, part_im << 7, np.full(count, 2, dtype=np.int64), "negative half")

    # Strong channels in phase across the bank
    count = 32
    part_re, part_im = cordic_like(rng, (count, 1))
    lane_re = np.repeat(part_re << 7, tones, axis=1)
    lane_im = np.repeat(part_im << 7, tones, axis=1)
    shift = 3 if tones >= 1024 else 0
    add(lane_re, lane_im, np.full(count, shift, dtype=np.int64), "bank overload")

    zeros = np.zeros((FLUSH_INDICES, tones), dtype=np.int64)
    add(zeros, zeros, np.zeros(FLUSH_INDICES, dtype=np.int64), "flush")

    lane_re = np.concatenate([segment[0] for segment in segments])
    lane_im = np.concatenate([segment[1] for segment in segments])
    headroom = np.concatenate([segment[2] for segment in segments])
    names = []
    for segment in segments:
        names += [segment[3]] * segment[0].shape[0]
    return lane_re, lane_im, headroom, names


def to_hex(values, bits):
    mask = (1 << bits) - 1
    digits = (bits + 3) // 4
    return "".join(f"{int(v) & mask:0{digits}x}\n" for v in values)


def pack(high, low, bits):
    mask = (1 << bits) - 1
    return [((int(h) & mask) << bits) | (int(l) & mask) for h, l in zip(high, low)]


def write_hex(path, values, bits):
    path.write_text(to_hex(values, bits))


def prototype_response(proto):
    """Passband flatness and stopband rejection of the prototype, in dB."""
    points = 1 << 16
    response = np.fft.fft(proto.astype(np.float64), points)
    freq = np.fft.fftfreq(points, d=1.0 / SAMPLE_RATE_MHZ)
    magnitude = 20.0 * np.log10(np.abs(response) / proto.sum() + 1e-30)
    flat = magnitude[np.abs(freq) <= FLAT_EDGE_MHZ]
    stop = magnitude[np.abs(freq) >= STOP_EDGE_MHZ]
    return flat.max() - flat.min(), -stop.max()


def write_fft(out, rng):
    for in_bits in (16, 18):
        out_bits = in_bits + 5
        full = 1 << (in_bits - 1)
        z_re = rng.integers(-full, full, (FFT_VECTORS, 16))
        z_im = rng.integers(-full, full, (FFT_VECTORS, 16))
        z_re[0], z_im[0] = -full, -full
        z_re[1], z_im[1] = full - 1, full - 1
        z_re[2], z_im[2] = 0, 0
        z_re[2, 3] = full - 1
        z_re[3], z_im[3] = np.where(np.arange(16) % 2 == 0, -full, full - 1), -full
        z_re[4], z_im[4] = -full, full - 1
        z_re[5:8] = rng.integers(-full, full, (3, 1)) * np.ones(16, dtype=np.int64)
        z_im[5:8] = 0
        f_re, f_im = transform(z_re, z_im)
        exact = np.fft.ifft(z_re + 1j * z_im, axis=1) * 16.0
        error = max(np.abs(f_re - exact.real).max(), np.abs(f_im - exact.imag).max())
        tolerance = (1 << (in_bits - 11)) + 4
        print(f"fft {in_bits}-bit inputs: {FFT_VECTORS} vectors, largest difference from numpy.fft {error:.2f} (limit {tolerance})")
        if error > tolerance:
            raise SystemExit("rounded transform is outside the numpy.fft tolerance")
        assert np.abs(f_re).max() < (1 << (out_bits - 1)) and np.abs(f_im).max() < (1 << (out_bits - 1))
        write_hex(out / f"fft{in_bits}_in.hex", pack(z_im.ravel(), z_re.ravel(), in_bits), 2 * in_bits)
        write_hex(out / f"fft{in_bits}_out.hex", pack(f_im.ravel(), f_re.ravel(), out_bits), 2 * out_bits)
        float_re = np.round(exact.real).astype(np.int64)
        float_im = np.round(exact.imag).astype(np.int64)
        write_hex(out / f"fft{in_bits}_float.hex", pack(float_im.ravel(), float_re.ravel(), out_bits), 2 * out_bits)
        (out / f"fft{in_bits}_tolerance.txt").write_text(f"{tolerance}\n")


def write_bank(out, tones, proto, rng):
    print(f"build with {tones} tones")
    lane_re, lane_im, headroom, names = stimulus(tones, rng)
    count = lane_re.shape[0]
    x_re, x_im, csum_clip = channel_sum(lane_re, lane_im, headroom)
    y_re, y_im, synth_clip = synthesis(x_re, x_im, proto)

    start = 0
    for name in dict.fromkeys(names):
        length = names.count(name)
        part = slice(start, start + length)
        print(f"  {name:15s} indices {start:3d} to {start + length - 1:3d}: "
              f"csum clips {int(csum_clip[part].sum()):2d}, synth clips {int(synth_clip[part].sum()):2d}")
        start += length
    print(f"  {count} generator indices, {int(csum_clip.sum())} csum clip events, {int(synth_clip.sum())} synth clip events")

    folder = out / f"t{tones}"
    folder.mkdir(parents=True, exist_ok=True)
    write_hex(folder / "lanes.hex", pack(lane_im.ravel(), lane_re.ravel(), 13), 26)
    write_hex(folder / "headroom.hex", headroom, 4)
    write_hex(folder / "chan.hex", pack(x_im.ravel(), x_re.ravel(), 16), 32)
    write_hex(folder / "csum_clip.hex", csum_clip.astype(np.int64), 4)
    write_hex(folder / "dac.hex", pack(y_im, y_re, 16), 32)
    write_hex(folder / "synth_clip.hex", synth_clip.astype(np.int64), 4)
    (folder / "counts.txt").write_text(f"{count} {int(csum_clip.sum())} {int(synth_clip.sum())}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", default=SEED, type=int)
    args = parser.parse_args()

    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    proto = np.array([int(line) for line in (ROOT / "dv" / "model" / "prototype.txt").read_text().split("\n")
                      if line and not line.startswith("#")], dtype=np.int64)
    assert proto.size == TAPS

    flatness, rejection = prototype_response(proto)
    print(f"prototype: flatness over +/-{FLAT_EDGE_MHZ:.0f} MHz {flatness:.4f} dB, "
          f"rejection beyond +/-{STOP_EDGE_MHZ:.0f} MHz {rejection:.2f} dB")

    rng = np.random.default_rng(args.seed)
    write_fft(out, rng)
    for tones in TONE_COUNTS:
        write_bank(out, tones, proto, rng)
    print(f"vectors written to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
