#!/usr/bin/env python3
# Quality monitor unit vectors
import argparse
import inspect
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tbx_model.monitor import QualityMonitor, Settings  # noqa: E402

TONES = 64
PULSE_SEED = 0x9015E
PULSE_RATE = 0.03
PULSE_LENGTH = (1, 5)
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1

# Glitch target figures and stimulus
TARGET_RECORDS = 200_000
TARGET_SIGMA = 4096
TARGET_K = 5
TARGET_PEAK = 8.0
TARGET_HIT = 0.99
TARGET_FALSE = 0.001
TARGET_DECAY = 0.5
TARGET_AMPLITUDE = (3.0, 40.0)
TARGET_SPACING = (100, 200)
TARGET_SEED = 2027
TARGET_SETTINGS = Settings(enable=True, substitute=True, k=TARGET_K, mean_shift=4, var_shift=4, warmup=64, restart=8)

# Whether the monitor model takes the pulse records of capture itself
MODEL_PULSE = "pulse" in inspect.signature(QualityMonitor.frame).parameters


class Stream:
    """Stimulus lines, one a cycle, and the frames they carry."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.frames = []
        self.segment = 0
        self.sequence = 0
        self.timestamp = 1000

    def line(self, rst_n, settings, record=None):
        enable, substitute, k, mean_shift, var_shift, warmup, restart = (
            int(settings.enable), int(settings.substitute), settings.k, settings.mean_shift, settings.var_shift,
            settings.warmup, settings.restart)
        if record is None:
            # Idle cycles carry random payload with valid low
            garbage = self.rng.integers(0, 1 << 32, 4)
            record = (0, 0, 0, int(garbage[0]), int(garbage[1]), int(garbage[2]), 1024, 0, 0, 0,
                      int(garbage[3]), int(garbage[0] ^ garbage[3]), 0, int(garbage[1]) & 1, int(garbage[2]) & 0xFFFF,
                      int(garbage[3]) & 1, int(garbage[1] >> 8) & 7)
        fields = (rst_n, enable, substitute, k, mean_shift, var_shift, warmup, restart) + tuple(record)
        self.lines.append(fields)

    def idle(self, count, settings):
        for _ in range(count):
            self.line(1, settings)

    def reset(self, count, settings):
        for _ in range(count):
            self.line(0, settings)
        self.segment += 1

    def frame(self, epoch, values_i, values_q, win_flags, saturated, settings, first_of_epoch=False,
              later_settings=None, cut_at=None, retune=None, record_format=0, offsets=None, pulse=None, capture=0):
        """Send one frame. The settings of the first record's cycle apply, later_settings are driven on
        the other records, and cut_at ends the frame early for a reset."""
        start = len(self.lines)
        count = TONES if cut_at is None else cut_at
        retune = np.zeros(TONES, dtype=np.int64) if retune is None else np.asarray(retune, dtype=np.int64)
        offsets = np.zeros(TONES, dtype=np.int64) if offsets is None else np.asarray(offsets, dtype=np.int64)
        pulse = np.zeros(TONES, dtype=np.int64) if pulse is None else np.asarray(pulse, dtype=np.int64)
        for tone in range(count):
            in_flags = (int(saturated[tone]) << 3) | (win_flags & 7 if self.rng.random() < 0.5 else 0)
            in_flags |= int(retune[tone]) << 7
            record = (1, int(tone == 0), int(tone == TONES - 1), self.sequence, self.timestamp, epoch, 1024 + 2 * epoch,
                      win_flags, self.sequence & 0xFFFF, int(first_of_epoch),
                      int(values_i[tone]) & 0xFFFFFFFF, int(values_q[tone]) & 0xFFFFFFFF, in_flags, record_format,
                      int(offsets[tone]) & 0xFFFF, int(pulse[tone]), capture)
            self.line(1, settings if tone == 0 or later_settings is None else later_settings, record)
        self.frames.append({"segment": self.segment, "line": start, "count": count, "settings": settings,
                            "epoch": epoch, "i": np.asarray(values_i, dtype=np.int64),
                            "q": np.asarray(values_q, dtype=np.int64), "win_flags": win_flags,
                            "saturated": np.asarray(saturated, dtype=np.int64), "first": first_of_epoch,
                            "retune": retune, "format": record_format, "offsets": offsets, "pulse": pulse,
                            "capture": capture,
                            "sequence": self.sequence, "timestamp": self.timestamp})
        self.sequence += 1
        self.timestamp += 8 * 1024


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


# Run the model over every segment
def expected_records(stream):
    rows = []
    monitors = {}
    stream.reseeds = 0
    for frame in stream.frames:
        monitor = monitors.setdefault(frame["segment"], QualityMonitor(TONES))
        merged = (frame["win_flags"] & 7) | (frame["saturated"] << 3) | (frame["retune"] << 7)
        before = monitor.reseeds
        if MODEL_PULSE:
            out_i, out_q, out_flags, _ = monitor.frame(frame["epoch"], frame["i"], frame["q"], merged,
                                                       frame["settings"], pulse=frame["pulse"])
        else:
            # Take a pulse record through the model as a retuned one and keep the record's own bit 7
            out_i, out_q, out_flags, _ = monitor.frame(frame["epoch"], frame["i"], frame["q"],
                                                       merged | (frame["pulse"] << 7), frame["settings"])
            out_flags = [(int(value) & 0x7F) | (int(bit) << 7) for value, bit in zip(out_flags, frame["retune"])]
        stream.reseeds += monitor.reseeds - before
        for tone in range(frame["count"]):
            glitch = 1 if out_flags[tone] & 0x10 else 0
            rows.append((frame["segment"], int(tone == 0), int(tone == TONES - 1), frame["sequence"],
                         frame["timestamp"], frame["epoch"], 1024 + 2 * frame["epoch"], frame["win_flags"],
                         frame["sequence"] & 0xFFFF, int(frame["first"]), out_i[tone] & 0xFFFFFFFF,
                         out_q[tone] & 0xFFFFFFFF, out_flags[tone], glitch, frame["format"],
                         int(frame["offsets"][tone]) & 0xFFFF, int(frame["pulse"][tone]), frame["capture"]))
    return rows


def write_files(stream, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "stimulus.txt"), "w") as handle:
        for fields in stream.lines:
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
    rows = expected_records(stream)
    with open(os.path.join(out, "expected.txt"), "w") as handle:
        for fields in rows:
            handle.write(" ".join(f"{value:x}" for value in fields) + "\n")
    return rows


# Build the directed and random traffic
class Tones:
    """Per-tone signal: mean, sigma, spikes and level shifts."""

    def __init__(self, rng):
        self.rng = rng
        self.mean_i = rng.integers(-(1 << 26), 1 << 26, TONES)
        self.mean_q = rng.integers(-(1 << 26), 1 << 26, TONES)
        self.sigma = np.exp(rng.uniform(np.log(2.0), np.log(1 << 22), TONES))
        self.sigma[0] = 0
        self.sigma[1] = 1 << 29
        self.mean_i[2] = INT32_MAX - 10
        self.mean_q[2] = INT32_MIN + 10
        self.sigma[2] = 1 << 27

    def values(self, spike_rate):
        noise_i = self.rng.normal(0, 1, TONES) * self.sigma
        noise_q = self.rng.normal(0, 1, TONES) * self.sigma
        spikes = self.rng.random(TONES) < spike_rate
        size = self.rng.uniform(3, 30, TONES) * np.maximum(self.sigma, 1) * self.rng.choice([-1, 1], TONES)
        values_i = np.round(self.mean_i + noise_i + spikes * size)
        values_q = np.round(self.mean_q + noise_q)
        return (np.clip(values_i, INT32_MIN, INT32_MAX).astype(np.int64),
                np.clip(values_q, INT32_MIN, INT32_MAX).astype(np.int64))


def unit_stream(seed):
    rng = np.random.default_rng(seed)
    stream = Stream(rng)
    tones = Tones(rng)
    # Pulses draw from their own generator, so the rest of the stimulus stays as it was
    pulse_rng = np.random.default_rng(seed + PULSE_SEED)
    pulse_left = np.zeros(TONES, dtype=np.int64)
    base = Settings(enable=True, substitute=True, k=5, mean_shift=3, var_shift=3, warmup=4, restart=3)
    plan = {0: base, 30: Settings(enable=True, substitute=False, k=3, mean_shift=0, var_shift=15, warmup=1, restart=0),
            45: Settings(enable=False), 48: base,
            70: Settings(enable=True, substitute=True, k=15, mean_shift=15, var_shift=0, warmup=255, restart=255),
            80: Settings(enable=True, substitute=True, k=1, mean_shift=8, var_shift=1, warmup=2, restart=1),
            95: base}
    settings = Settings()
    epoch = 7
    retuning = np.zeros(TONES, dtype=np.int64)
    offsets = rng.integers(-1023, 1024, TONES)
    stream.idle(3, settings)

    for number in range(170):
        settings = plan.get(number, settings)
        first_of_epoch = number in (0, 40, 41, 100, 101, 150)
        if first_of_epoch:
            epoch += 1
        win_flags = int(rng.choice([0, 1, 2, 4, 5])) if rng.random() < 0.08 or first_of_epoch else 0
        if first_of_epoch:
            win_flags |= 4
        saturated = rng.random(TONES) < 0.02
        spike_rate = 0.3 if number % 23 == 5 else 0.03
        if number == 60:
            tones.mean_i[10:20] += 1 << 28

        # Retune some tones while the loop is on: bit 7 on two frames in a row, with the offset and the
        # level moved between them
        record_format = int(not 20 <= number < 40 and not 140 <= number < 150)
        retune = retuning.copy()
        starting = (rng.random(TONES) < 0.04) & (retuning == 0)
        retune |= starting.astype(np.int64)
        retune |= (rng.random(TONES) < 0.01).astype(np.int64)
        retune *= record_format
        moved = (starting & bool(record_format)).nonzero()[0]
        tones.mean_i[moved] += rng.integers(-(1 << 26), 1 << 26, len(moved))
        tones.mean_q[moved] += rng.integers(-(1 << 26), 1 << 26, len(moved))
        offsets[moved] = np.clip(offsets[moved] + rng.integers(-3, 4, len(moved)), -1023, 1023)
        retuning = starting.astype(np.int64) * record_format
        values_i, values_q = tones.values(spike_rate)

        # Put pulses of a few frames on some tones, each shifting the record far from the tone's mean
        starting = (pulse_rng.random(TONES) < PULSE_RATE) & (pulse_left == 0)
        pulse_left[starting] = pulse_rng.integers(*PULSE_LENGTH, int(starting.sum()), endpoint=True)
        pulse = (pulse_left > 0).astype(np.int64)
        pulse_left = np.maximum(pulse_left - 1, 0)
        shift = pulse_rng.uniform(20, 200, TONES) * np.maximum(tones.sigma, 1 << 10)
        values_i = np.clip(values_i + np.round(pulse * shift), INT32_MIN, INT32_MAX).astype(np.int64)
        capture = int(pulse_rng.integers(0, 8))

        # Present other settings after the first record of some frames
        later = Settings(enable=not settings.enable, substitute=not settings.substitute, k=9, mean_shift=1,
                         var_shift=1, warmup=9, restart=1) if number % 5 == 2 else None
        if number == 120:
            stream.frame(epoch, values_i, values_q, win_flags, saturated, settings, first_of_epoch, later, cut_at=30,
                         retune=retune, record_format=record_format, offsets=offsets * record_format, pulse=pulse,
                         capture=capture)
            stream.reset(3, settings)
            continue
        stream.frame(epoch, values_i, values_q, win_flags, saturated, settings, first_of_epoch, later, retune=retune,
                     record_format=record_format, offsets=offsets * record_format, pulse=pulse, capture=capture)
        gap = int(rng.choice([0, 1, 2, 3, 5, 7, 8, 9, 10, 16]))
        stream.idle(gap, settings)
    stream.idle(20, settings)
    return stream


# Glitch target traffic
def target_stream(seed=TARGET_SEED, records=TARGET_RECORDS):
    rng = np.random.default_rng(seed)
    stream = Stream(rng)
    frames = records // TONES
    settings = TARGET_SETTINGS
    means_i = rng.integers(-(1 << 24), 1 << 24, TONES)
    means_q = rng.integers(-(1 << 24), 1 << 24, TONES)
    excess_i = np.zeros((frames, TONES), dtype=np.int64)
    excess_q = np.zeros((frames, TONES), dtype=np.int64)
    glitches = []

    # Place glitches on every tone, clear of warm-up and of each other
    for tone in range(TONES):
        frame = settings.warmup + 20 + int(rng.integers(0, TARGET_SPACING[1]))
        while frame < frames:
            amplitude = np.exp(rng.uniform(*np.log(TARGET_AMPLITUDE))) * TARGET_SIGMA
            phase = rng.uniform(0, 2 * np.pi)
            glitch = {"tone": tone, "frame": frame, "records": []}
            for step in range(frames - frame):
                size = amplitude * TARGET_DECAY ** step
                part_i = int(np.round(size * np.cos(phase)))
                part_q = int(np.round(size * np.sin(phase)))
                if part_i == 0 and part_q == 0:
                    break
                excess_i[frame + step, tone] = part_i
                excess_q[frame + step, tone] = part_q
                glitch["records"].append(frame + step)
            glitch["peak"] = max(abs(excess_i[frame, tone]), abs(excess_q[frame, tone])) / TARGET_SIGMA
            glitches.append(glitch)
            frame += int(rng.integers(*TARGET_SPACING))

    noise_i = np.round(rng.normal(0, TARGET_SIGMA, (frames, TONES))).astype(np.int64)
    noise_q = np.round(rng.normal(0, TARGET_SIGMA, (frames, TONES))).astype(np.int64)
    stream.idle(3, settings)
    for frame in range(frames):
        values_i = means_i + noise_i[frame] + excess_i[frame]
        values_q = means_q + noise_q[frame] + excess_q[frame]
        stream.frame(1, values_i, values_q, 0, np.zeros(TONES, dtype=bool), settings, first_of_epoch=frame == 0)
        stream.idle(int(rng.choice([0, 0, 1, 3, 8, 9])), settings)
    stream.idle(20, settings)
    glitched = (excess_i != 0) | (excess_q != 0)
    return stream, glitches, glitched


def write_truth(out, glitches, glitched):
    with open(os.path.join(out, "glitches.txt"), "w") as handle:
        for glitch in glitches:
            handle.write(f"{glitch['tone']} {glitch['frame']} {len(glitch['records'])} {glitch['peak']:.3f}\n")
    np.save(os.path.join(out, "glitched.npy"), glitched)


def main():
    parser = argparse.ArgumentParser(description="Write stimulus and expected records for tb_qmon.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--glitch-target", action="store_true", help="write the glitch target traffic")
    arguments = parser.parse_args()

    if arguments.glitch_target:
        stream, glitches, glitched = target_stream()
        print(f"gen_vectors: glitch target, {len(stream.frames) * TONES} records, {len(glitches)} glitches, "
              f"sigma {TARGET_SIGMA}, seed {TARGET_SEED}", flush=True)
        rows = write_files(stream, arguments.out)
        write_truth(arguments.out, glitches, glitched)
        flags = np.array([row[12] for row in rows], dtype=np.int64).reshape(-1, TONES)
        sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
        from score_glitches import score  # noqa: E402
        score(glitches, glitched, flags, "model")
    else:
        stream = unit_stream(arguments.seed)
        rows = write_files(stream, arguments.out)
        flagged = sum(row[13] for row in rows)
        retuned = sum(int(frame["retune"][:frame["count"]].sum()) for frame in stream.frames)
        pulsed = sum(int(frame["pulse"][:frame["count"]].sum()) for frame in stream.frames if frame["settings"].enable)
        print(f"gen_vectors: {len(stream.lines)} cycles, {len(stream.frames)} frames, {len(rows)} expected records, "
              f"{flagged} glitch events, {retuned} retune records, {pulsed} pulse records with the monitor on, "
              f"{stream.reseeds} re-seeds, {stream.segment} resets, pulse flag "
              f"{'in the model' if MODEL_PULSE else 'taken as bit 7 in the model'}", flush=True)
        if not retuned or not pulsed or not stream.reseeds:
            raise SystemExit("gen_vectors: the stimulus has no retune record, no pulse record or no re-seed")


if __name__ == "__main__":
    main()
