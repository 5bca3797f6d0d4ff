#!/usr/bin/env python3
"""Write stimulus and expected values for tb_synth.

The expected values come from a model of the channel sum, the 16-point
transform and the synthesis bank written from doc/datapath.rst. A second run
takes the bank through two counter loads, cycle by cycle.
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

# Timing in channel samples from generator index g: lanes, headroom, counting cycles, DAC
LANE_LAG = 6
HEADROOM_LAG = 8
CSUM_COUNT_LAG = 9
SYNTH_COUNT_LAG = 17
DAC_LAG = 17
SAMPLES_PER_CYCLE = 4
SETTLE_CYCLES = 128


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


def synthesis(x_re, x_im, proto, first=0):
    """DAC samples y[n] and the synth clip flag of every generator index from first on."""
    count = x_re.shape[0]
    channel = np.arange(CHANNELS)
    sign = np.where(((first + np.arange(count))[:, None] * channel[None, :]) % 2 == 1, -1, 1)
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


class Scale:
    """One stretch of the counter between loads, with the generator indices it presents.

    Index g of the stretch has its lanes in channel sample g + LANE_LAG and its headroom
    in channel sample g + HEADROOM_LAG. Indices from base on are modelled, those below
    base count as idle.
    """

    def __init__(self, first_cycle, first_count, base, lane_re, lane_im, headroom, proto):
        self.first_cycle = first_cycle
        self.first_count = first_count
        self.base = base
        self.lane_re = lane_re
        self.lane_im = lane_im
        self.headroom = headroom
        self.x_re, self.x_im, self.csum_clip = channel_sum(lane_re, lane_im, headroom)
        self.y_re, self.y_im, self.synth_clip = synthesis(self.x_re, self.x_im, proto, first=base)

    def count(self, cycle):
        return self.first_count + SAMPLES_PER_CYCLE * (cycle - self.first_cycle)

    def row(self, index):
        row = index - self.base
        return row if 0 <= row < self.lane_re.shape[0] else None

    def sample(self, n):
        """DAC sample y[n], zero before the modelled indices."""
        row = n - PHASES * self.base
        if row < 0:
            return 0, 0
        return int(self.y_re[row]), int(self.y_im[row])


def load_stimulus(tones, rng, count, clip_from):
    """Random tones, then strong channels in phase that clip both the sum and the bank."""
    part_re, part_im = cordic_like(rng, (count, tones))
    amp = rng.choice(4, size=(count, tones))
    lane_re = part_re << (7 - amp)
    lane_im = part_im << (7 - amp)
    strong_re, strong_im = cordic_like(rng, (count - clip_from, 1))
    lane_re[clip_from:] = np.repeat(strong_re << 7, tones, axis=1)
    lane_im[clip_from:] = np.repeat(strong_im << 7, tones, axis=1)
    headroom = np.zeros(count, dtype=np.int64)
    headroom[:clip_from] = rng.integers(0, 3, clip_from)
    return lane_re, lane_im, headroom


def write_load_run(out, tones, proto, rng):
    """Two counter loads in mid-run, the first moving the channel-sample phase.

    Each stretch ends with indices that clip both the channel sum and the bank right up
    to the load, and the lanes carry clipping samples of the old phase for a few cycles
    after it, as the tone pipeline would. From the load the time base holds settled low
    for SETTLE_CYCLES, and the next window starts 64 channel samples after the load.
    """
    print(f"load run with {tones} tones")
    junk_cycles = 2 * LANE_LAG
    window = 40
    flush = 30

    # Stretch 0 runs from reset with data from index 64 on. The load comes in place of the
    # second cycle of channel sample 119, which moves the channel-sample phase.
    load_sample = 119
    data = load_sample - LANE_LAG - 64
    lane_re = np.zeros((load_sample - LANE_LAG, tones), dtype=np.int64)
    lane_im = np.zeros_like(lane_re)
    headroom = np.zeros(load_sample - LANE_LAG, dtype=np.int64)
    lane_re[64:], lane_im[64:], headroom[64:] = load_stimulus(tones, rng, data, data - 24)
    loads = [2 * load_sample + 1]
    scales = [Scale(0, 0, 0, lane_re, lane_im, headroom, proto)]

    # Stretches 1 and 2 start from idle lanes with a window at m0 + 64. Stretch 1 ends in a
    # load on the first cycle of an odd channel sample, which keeps the phase and moves the parity.
    for first_count, final in ((16 * 500, False), (16 * 100, True)):
        m0 = first_count // 8
        start = m0 + 64
        end = start + window + LANE_LAG + 1
        if final:
            end += flush
        elif end % 2 == 0:
            end += 1
        base = m0 - 16
        count = end - LANE_LAG - base
        lane_re = np.zeros((count, tones), dtype=np.int64)
        lane_im = np.zeros_like(lane_re)
        headroom = np.zeros(count, dtype=np.int64)
        rows = slice(start - base, start - base + window)
        lane_re[rows], lane_im[rows], headroom[rows] = load_stimulus(tones, rng, window, window - 20)
        scales.append(Scale(loads[-1], first_count, base, lane_re, lane_im, headroom, proto))
        if final:
            last_cycle = loads[-1] + 2 * (end - m0)
        else:
            loads.append(loads[-1] + 2 * (end - m0))

    # Walk every cycle as the time base and the lanes present it
    junk_re = np.full(tones, 31 << 7, dtype=np.int64)
    junk_im = np.full(tones, -31 << 7, dtype=np.int64)
    tick_rows, headroom_rows, lane_rows, dac_rows, flag_rows = [], [], [], [], []
    csum_flag = synth_flag = 0
    csum_decision = synth_decision = None
    csum_total = synth_total = 0
    for cycle in range(last_cycle):
        stretch = sum(1 for load in loads if cycle >= load)
        scale = scales[stretch]
        count = scale.count(cycle)
        first = count % 8 == 0
        sample = count // 8
        loading = cycle in loads
        settled = cycle >= SETTLE_CYCLES and not any(load <= cycle < load + SETTLE_CYCLES for load in loads)
        tick_rows.append((count << 4) | (int(first) << 3) | ((sample % 2) << 2) | (int(loading) << 1)
                         | int(settled))

        # Drive clipping samples of the old phase around each load, else the stretch's indices
        half = 0 if first else 1
        if any(load - 1 <= cycle < load + junk_cycles for load in loads):
            sign = 1 if (cycle // 4) % 2 == 0 else -1
            value_re, value_im = sign * junk_re, sign * junk_im
        else:
            row = scale.row(sample - LANE_LAG)
            if row is None:
                value_re = value_im = np.zeros(tones, dtype=np.int64)
            else:
                value_re, value_im = scale.lane_re[row], scale.lane_im[row]
        lane_rows.append(pack(value_im[half::2], value_re[half::2], 13))
        row = scale.row(sample - HEADROOM_LAG)
        headroom_rows.append(int(scale.headroom[row]) if row is not None else 0)

        # DAC: zero while unsettled, else y of the stretch in force
        words = []
        for lane in range(SAMPLES_PER_CYCLE):
            if settled:
                y_re, y_im = scale.sample(count + lane - PHASES * DAC_LAG)
            else:
                y_re = y_im = 0
            words.append(((y_im & 0xFFFF) << 16) | (y_re & 0xFFFF))
        dac_rows.append(words)

        # Clip events leave in the cycle after their counting cycle, and the flags hold until the next
        csum_event = int(csum_decision is not None and csum_decision)
        synth_event = int(synth_decision is not None and synth_decision)
        if csum_decision is not None:
            csum_flag = int(csum_decision)
        if synth_decision is not None:
            synth_flag = int(synth_decision)
        flag_rows.append((synth_flag << 3) | (synth_event << 2) | (csum_flag << 1) | csum_event)
        csum_total += csum_event
        synth_total += synth_event
        csum_decision = synth_decision = None
        if not first:
            csum_row = scale.row(sample - CSUM_COUNT_LAG)
            synth_row = scale.row(sample - SYNTH_COUNT_LAG)
            csum_clip = csum_row is not None and bool(scale.csum_clip[csum_row])
            synth_clip = synth_row is not None and bool(scale.synth_clip[synth_row])
            csum_decision = settled and csum_clip
            synth_decision = settled and synth_clip

    # Check that every load meets clipped indices on both sides of its last counting cycle,
    # and a DAC word that the port must hold back
    for stretch, load in enumerate(loads):
        scale = scales[stretch]
        sample = scale.count(load) // 8
        kinds = [("synth", SYNTH_COUNT_LAG, scale.synth_clip)]
        if tones >= 1024:
            kinds.append(("csum", CSUM_COUNT_LAG, scale.csum_clip))
        for name, lag, clips in kinds:
            last = sample - lag - 1
            cut = [g for g in range(last + 1, last + 4) if scale.row(g) is not None and clips[scale.row(g)]]
            print(f"  load at cycle {load}: last counted {name} index {last}, "
                  f"clipped indices {cut} after it not counted")
            assert clips[scale.row(last)] and cut, f"no {name} clip on both sides of the load"
        held = [scale.sample(scale.count(load) + lane - PHASES * DAC_LAG) for lane in range(SAMPLES_PER_CYCLE)]
        assert any(word != (0, 0) for word in held), "the bank output is zero in the load cycle"

    folder = out / f"t{tones}" / "load"
    folder.mkdir(parents=True, exist_ok=True)
    write_hex(folder / "tick.hex", tick_rows, 68)
    write_hex(folder / "headroom.hex", headroom_rows, 4)
    write_hex(folder / "lanes.hex", [value for row in lane_rows for value in row], 26)
    write_hex(folder / "dac.hex", [word for row in dac_rows for word in row], 32)
    write_hex(folder / "flags.hex", flag_rows, 4)
    (folder / "counts.txt").write_text(f"{last_cycle} {csum_total} {synth_total}\n")
    print(f"  {last_cycle} cycles, loads at cycles {loads}, {csum_total} csum and "
          f"{synth_total} synth clip events counted")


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
    for tones in TONE_COUNTS:
        write_load_run(out, tones, proto, rng)
    print(f"vectors written to {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
