#!/usr/bin/env python3
# Pulse trigger unit vectors
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tbx_model.capture import (ACTIVE, IDLE, WARMUP, WORD_BASELINE, WORD_ENABLE, WORD_STATE,  # noqa: E402
                               WORD_THRESHOLD, CaptureSettings, CaptureTones)

BUILDS = {64: (170, 6421), 1024: (12, 1031)}
TRACK_LEAD = 24
PRE_ACCESS = (-14, -9, -5)
SOON_LEAD = 4
MEAS_MIN = -(1 << 19)
MEAS_MAX = (1 << 19) - 1
FLAG_SATURATED = 0x08

# Pulse-detection figure: stimulus and targets
TARGET_TONES = 64
TARGET_SEED = 4099
TARGET_WINDOWS = 1100
TARGET_QUIET_END = 80
TARGET_SIGMA = 40.0
TARGET_K = 5
TARGET_PEAK = (8.0, 50.0)
TARGET_DECAY = (0.4, 3.0)
TARGET_SPACING = (25, 50)
TARGET_PULSES = 1000
TARGET_HIT = 0.99
TARGET_FALSE = 0.001
TARGET_FREE_LEVEL = 0.5
TARGET_SETTINGS = CaptureSettings(negative=True, gain=4, end_shift=1, holdoff=4, max_length=64, warmup=16)
TARGET_SEQ = 65_000


def hex32(value):
    return f"{value & 0xFFFFFFFF:08x}"


def settings_fields(settings):
    return (f"{int(settings.negative)} {settings.gain} {settings.end_shift} {settings.holdoff} {settings.max_length} "
            f"{settings.warmup} {int(settings.veto)} {settings.coincidence}")


def event_fields(event):
    return (f"{event.tone} {event.trigger_seq} {event.length} {event.peak_pos} {int(event.truncated)} "
            f"{int(event.flagged)} {int(event.retuned)} {event.peak} {event.area} {event.baseline}")


class Vectors:
    """Commands for the testbench, and the model that gives every expected value."""

    def __init__(self, tones, rng):
        self.tones = tones
        self.pairs = tones // 2
        self.ready_rel = self.pairs + TRACK_LEAD
        self.rng = rng
        self.capture = CaptureTones(tones)
        self.thresholds = [0] * tones
        self.enables = [0] * tones
        self.lines = []
        self.events = []
        self.truncated_tones = set()
        self.stats = dict.fromkeys(("windows", "capture_off", "warmed", "rewarmed", "triggers", "events", "ended",
                                    "truncated", "cut_short", "holdoffs", "no_holdoff", "flagged", "retuned",
                                    "peak_clipped", "continued", "aborted", "clearings", "negative", "positive",
                                    "gain_0", "gain_12", "reads", "writes", "pre_accesses", "waited", "resets",
                                    "pulse_records", "aborted_most"), 0)

    def emit(self, text):
        self.lines.append(text)

    # Region
    def region_value(self, tone, word):
        if word == WORD_THRESHOLD:
            return self.thresholds[tone]
        if word == WORD_ENABLE:
            return self.enables[tone]
        return self.capture.region_word(tone, word)

    def region_write(self, tone, word, value):
        if word == WORD_THRESHOLD:
            self.thresholds[tone] = value & 0xFFFF
        else:
            self.enables[tone] = value & 1
        self.stats["writes"] += 1

    def read(self, tone, word):
        self.emit(f"read {tone} {word} {hex32(self.region_value(tone, word))}")
        self.stats["reads"] += 1

    def write(self, tone, word, value):
        self.emit(f"write {tone} {word} {hex32(value)}")
        self.region_write(tone, word, value)

    def reset(self):
        self.capture.reset()
        self.thresholds = [0] * self.tones
        self.enables = [0] * self.tones
        self.stats["resets"] += 1

    # One drained window through the model
    def window(self, settings, junk, seq, first, on, flags, sat, meas, retune, lead=0, accesses=(), reset_at=-1,
               reset_length=0, pre=()):
        tones = self.tones
        ordered = []
        for rel, write, tone, word, value in pre:
            if write:
                self.region_write(tone, word, value)
            else:
                value = self.region_value(tone, word)
                self.stats["reads"] += 1
            ordered.append((rel, write, tone, word, value))
        before = [(state.phase, state.count) for state in self.capture.tone]
        if first:
            before = [(WARMUP, 0)] * tones
        merged = [flags | (FLAG_SATURATED if sat[tone] else 0) for tone in range(tones)]
        result = self.capture.window(settings, seq, first, on, list(self.thresholds), list(self.enables),
                                     [int(value) for value in meas], merged, [bool(value) for value in retune])
        trigger = [bool(on and result.pulse[tone] and before[tone][0] == IDLE) for tone in range(tones)]
        if sum(trigger) != result.triggers:
            raise SystemExit(f"gen_vectors: {sum(trigger)} triggers found, the model counts {result.triggers}")

        # Accesses that wait for the busy span see the window's outcome
        during = []
        for rel, write, tone, word, value in accesses:
            if write:
                self.region_write(tone, word, value)
                during.append((rel, 1, tone, word, value))
            else:
                during.append((rel, 0, tone, word, self.region_value(tone, word)))
                self.stats["reads"] += 1
            self.stats["waited"] += 1
        self.stats["pre_accesses"] += len(ordered)

        self.emit(f"window {int(on)} {int(first)} {seq} {flags} {lead} {reset_at} {reset_length}")
        self.emit(f"settings {settings_fields(settings)} {settings_fields(junk)}")
        self.emit(f"expect {result.triggers} {result.truncated} {result.aborted} {len(result.events)} "
                  f"{len(pre) + len(during)}")
        for tone in range(tones):
            self.emit(f"{int(sat[tone])} {int(meas[tone])} {int(retune[tone])} {int(result.pulse[tone])} "
                      f"{int(trigger[tone])}")
        for event in result.events:
            self.emit(event_fields(event))
        for entry in ordered + during:
            rel, write, tone, word, value = entry
            self.emit(f"{rel} {write} {tone} {word} {hex32(value)}")

        if reset_at < 0:
            self.count(result, settings, on, first, before)
            self.events.append((seq, result.events))
        return result

    def count(self, result, settings, on, first, before):
        stats = self.stats
        stats["windows"] += 1
        stats["capture_off"] += int(not on)
        stats["clearings"] += int(first)
        stats["aborted"] += result.aborted
        stats["aborted_most"] = max(stats["aborted_most"], result.aborted)
        stats["triggers"] += result.triggers
        stats["truncated"] += result.truncated
        stats["events"] += len(result.events)
        stats["pulse_records"] += sum(result.pulse)
        for event in result.events:
            stats["ended"] += int(not event.truncated)
            stats["flagged"] += int(event.flagged)
            stats["retuned"] += int(event.retuned)
            stats["peak_clipped"] += int(event.peak == 0xFFFF)
            stats["continued"] += int(event.length > 2 and not event.truncated)
            stats["holdoffs"] += int(not event.truncated and settings.holdoff > 0)
            stats["no_holdoff"] += int(not event.truncated and settings.holdoff == 0)
            stats["cut_short"] += int(event.truncated and event.length > settings.max_length)
            if event.truncated:
                self.truncated_tones.add(event.tone)
        for tone, state in enumerate(self.capture.tone):
            if before[tone][0] == WARMUP and state.phase == IDLE:
                stats["warmed"] += 1
                if tone in self.truncated_tones:
                    stats["rewarmed"] += 1
                    self.truncated_tones.discard(tone)
        if on and result.triggers:
            stats["negative" if settings.negative else "positive"] += 1
            if settings.gain == 0:
                stats["gain_0"] += 1
            if settings.gain == 12:
                stats["gain_12"] += 1


# Unit stimulus
class Signals:
    """Resonance position of every tone: a level, Gaussian noise, decaying pulses and lasting steps."""

    def __init__(self, tones, rng):
        self.tones = tones
        self.rng = rng
        self.level = rng.uniform(-200_000, 200_000, tones)
        self.sigma = np.exp(rng.uniform(np.log(8), np.log(400), tones))
        self.pulse = np.zeros(tones)
        self.decay = np.full(tones, 0.5)
        self.level[0] = MEAS_MAX - 50
        self.sigma[0] = 4
        self.level[1] = MEAS_MIN + 50
        self.sigma[1] = 4

    def thresholds(self):
        values = np.round(self.sigma * TARGET_K).astype(int)
        values[self.rng.random(self.tones) < 0.05] = 0
        values[2] = 0xFFFF
        return [int(value) for value in np.clip(values, 0, 0xFFFF)]

    def start_pulses(self, phases, thresholds, sign, rate, step_rate):
        rng = self.rng
        for tone in range(self.tones):
            if phases[tone] != IDLE:
                continue
            draw = rng.random()
            size = max(thresholds[tone], 1) * rng.uniform(1.3, 8.0)
            if tone in (0, 1):
                size = (1 << 20) - 200
            elif rng.random() < 0.08:
                size = rng.uniform(70_000, 400_000)
            if draw < rate:
                self.pulse[tone] += sign * size
                self.decay[tone] = rng.uniform(0.3, 0.85)
            elif draw < rate + step_rate:
                self.level[tone] += sign * max(thresholds[tone], 1) * rng.uniform(2.0, 5.0)

    def values(self):
        rng = self.rng
        self.level += rng.normal(0, 1, self.tones) * self.sigma * 0.05
        noise = rng.normal(0, 1, self.tones) * self.sigma
        meas = np.clip(np.round(self.level + self.pulse + noise), MEAS_MIN, MEAS_MAX).astype(np.int64)
        self.pulse *= self.decay
        self.pulse[np.abs(self.pulse) < 1] = 0
        self.level = np.clip(self.level, -400_000, 400_000)
        return meas


class UnitBench(Vectors):
    def __init__(self, tones, windows, seed):
        super().__init__(tones, np.random.default_rng(seed))
        self.windows = windows
        self.signals = Signals(tones, self.rng)
        self.seq = 0xFFF0 - windows // 3 if tones <= 64 else int(self.rng.integers(0, 1 << 32))

    def random_settings(self, number):
        rng = self.rng
        windows = self.windows
        negative = not (windows // 3 <= number < windows // 2)
        gain = [4, 0, 12, 2, 7][(number * 5 // windows) % 5] if rng.random() < 0.9 else int(rng.integers(0, 13))
        end_shift = int(rng.choice([0, 1, 2, 3, 15])) if rng.random() < 0.3 else 1
        holdoff = int(rng.choice([0, 1, 3, 8])) if rng.random() < 0.4 else 2
        max_length = int(rng.choice([2, 3, 5, 255])) if rng.random() < 0.25 else 12
        warmup = int(rng.choice([0, 1, 2, 5])) if rng.random() < 0.3 else 3
        if self.tones > 64:
            holdoff = number % 2
            max_length = 3
            warmup = int(rng.choice([0, 1, 2]))
        return CaptureSettings(negative=negative, veto=bool(rng.random() < 0.5), gain=gain, end_shift=end_shift,
                               holdoff=holdoff, max_length=max_length, warmup=warmup,
                               coincidence=int(rng.integers(0, 4096)))

    def junk_settings(self):
        rng = self.rng
        return CaptureSettings(negative=bool(rng.random() < 0.5), veto=bool(rng.random() < 0.5),
                               gain=int(rng.integers(0, 16)), end_shift=int(rng.integers(0, 16)),
                               holdoff=int(rng.integers(0, 256)), max_length=int(rng.integers(2, 256)),
                               warmup=int(rng.integers(0, 256)), coincidence=int(rng.integers(0, 4096)))

    def load_parameters(self):
        thresholds = self.signals.thresholds()
        for tone in range(self.tones):
            self.write(tone, WORD_THRESHOLD, thresholds[tone] | (int(self.rng.integers(0, 1 << 16)) << 16))
            enable = int(self.rng.random() < 0.9 or tone < 3)
            self.write(tone, WORD_ENABLE, enable | (int(self.rng.integers(0, 1 << 31)) << 1))

    def random_access(self, during):
        rng = self.rng
        tone = int(rng.integers(0, self.tones))
        if rng.random() < 0.3:
            word = int(rng.integers(0, 2))
            if word == WORD_THRESHOLD:
                value = int(self.signals.sigma[tone] * TARGET_K * rng.uniform(0.7, 1.5)) | \
                    (int(rng.integers(0, 1 << 16)) << 16)
            else:
                value = int(rng.random() < 0.9) | (int(rng.integers(0, 1 << 31)) << 1)
            return (1, tone, word, value)
        word = int(rng.choice([WORD_BASELINE, WORD_STATE, WORD_BASELINE, WORD_STATE, WORD_THRESHOLD, WORD_ENABLE]))
        return (0, tone, word, 0)

    def drained(self, number, plain=False, reset_at=-1, reset_length=0):
        rng = self.rng
        tones = self.tones
        settings = self.random_settings(number)
        sign = -1 if settings.negative else 1
        phases = [state.phase for state in self.capture.tone]

        # Start a pulse on nearly every idle tone of the large build just before the forced clearing, so
        # that one clearing aborts more than half the tones and the aborted count needs its top bit
        shower = tones > 64 and number == self.windows // 2 - 1 and not plain
        self.signals.start_pulses(phases, self.thresholds, sign, rate=0.95 if shower else 0.15,
                                  step_rate=0.02 if tones <= 64 else 0.1)
        meas = self.signals.values()

        on = plain or (rng.random() > 0.08 or number < 3) and not (tones > 64 and number == 6)
        first = number == 0 or (not plain and rng.random() < 0.03)
        forced = number >= self.windows // 2 and not self.stats["aborted"] and not plain
        if tones > 64 and number == self.windows // 2 and not plain:
            forced = True
        if forced and sum(state.phase == ACTIVE for state in self.capture.tone):
            first = True
        flags = int(rng.integers(1, 8)) if rng.random() < 0.06 else 0
        sat = rng.random(tones) < 0.03
        retune = rng.random(tones) < 0.04
        if rng.random() < 0.1:
            retune |= rng.random(tones) < 0.3

        # Accesses before the busy span apply to this window, later ones wait for it
        pre = []
        accesses = []
        if not plain:
            for rel in sorted(rng.choice(PRE_ACCESS, int(rng.choice([0, 0, 1, 2])), replace=False)):
                pre.append((int(rel),) + self.random_access(False))
            times = []
            for _ in range(int(rng.choice([0, 0, 1, 2, 3]))):
                rel = int(rng.integers(-SOON_LEAD, self.ready_rel + 8))
                if rng.random() < 0.3:
                    rel = int(rng.choice([-SOON_LEAD, 1 - SOON_LEAD, 0, self.ready_rel - 1, self.ready_rel]))
                times.append(rel)
            for rel in sorted(times):
                accesses.append((rel,) + self.random_access(True))
        return self.window(settings, self.junk_settings(), self.seq, first, on, flags, sat, meas, retune,
                           lead=int(rng.integers(0, 4)), accesses=accesses, reset_at=reset_at,
                           reset_length=reset_length, pre=pre)

    def gap(self):
        rng = self.rng
        tones = self.tones
        chosen = range(tones) if tones <= 64 else sorted(set(int(tone) for tone in rng.integers(0, tones, 24)))
        for tone in chosen:
            if rng.random() < 0.5 or tones > 64:
                self.read(tone, WORD_BASELINE)
                self.read(tone, WORD_STATE)
        for _ in range(int(rng.integers(0, 3))):
            tone = int(rng.integers(0, tones))
            self.read(tone, int(rng.integers(0, 2)))
        if rng.random() < 0.15:
            for tone in rng.integers(0, tones, 3):
                write, tone, word, value = self.random_access(False)
                if write:
                    self.write(tone, word, value)
                self.read(tone, WORD_THRESHOLD)
                self.read(tone, WORD_ENABLE)
        self.emit(f"idle {int(rng.integers(1, 6))}")

    def run(self):
        self.emit(f"build {self.tones} {self.windows}")
        for tone in (0, self.tones - 1):
            for word in range(4):
                self.read(tone, word)
        self.load_parameters()
        reset_window = int(0.6 * self.windows) if self.tones <= 64 else self.windows - 4
        for number in range(self.windows):
            if number == reset_window:
                reset_at = int(self.rng.integers(2, self.pairs + 10))
                self.drained(number, plain=True, reset_at=reset_at, reset_length=int(self.rng.integers(2, 7)))
                self.reset()
                self.read(0, WORD_THRESHOLD)
                self.read(self.tones - 1, WORD_STATE)
                self.read(1, WORD_BASELINE)
                self.load_parameters()
            else:
                self.drained(number)
            self.seq = (self.seq + 1 + int(self.rng.random() < 0.05)) & 0xFFFFFFFF
            self.gap()
        self.emit("end")
        self.check_stimulus()

    def check_stimulus(self):
        """Refuse stimulus that leaves a rule unexercised."""
        needed = ["windows", "warmed", "rewarmed", "triggers", "events", "ended", "truncated", "holdoffs", "no_holdoff",
                  "aborted", "capture_off", "pre_accesses", "waited", "resets"]
        if self.tones <= 64:
            needed += ["flagged", "retuned", "continued", "negative", "positive", "gain_0", "gain_12",
                       "peak_clipped", "cut_short"]
        missing = [name for name in needed if self.stats[name] == 0]
        if missing:
            raise SystemExit(f"gen_vectors: {self.tones} tones: no {', '.join(missing)} in the stimulus")
        if self.tones > 64 and self.stats["aborted_most"] * 2 <= self.tones:
            raise SystemExit(f"gen_vectors: {self.tones} tones: the largest clearing aborts only "
                             f"{self.stats['aborted_most']} pulses, not more than half the tones")


# Pulse-detection figure
def target_pulse_shape(arrival, decay, windows):
    """Window averages of a unit exponential that starts at fraction arrival of its first window."""
    values = np.zeros(windows)
    values[0] = decay * (1 - np.exp(-(1 - arrival) / decay))
    steps = np.arange(1, windows)
    values[1:] = decay * np.exp(-(steps - arrival) / decay) * (1 - np.exp(-1 / decay))
    return values


def target_stream(seed=TARGET_SEED, windows=TARGET_WINDOWS):
    rng = np.random.default_rng(seed)
    tones = TARGET_TONES
    sigma = TARGET_SIGMA
    level = rng.uniform(-50_000, 50_000, tones)
    excess = np.zeros((windows, tones))
    pulses = []
    last = windows - TARGET_QUIET_END
    for tone in range(tones):
        window = TARGET_SETTINGS.warmup + 4 + int(rng.integers(0, TARGET_SPACING[1]))
        while window < last:
            arrival = rng.uniform(0, 1)
            decay = rng.uniform(*TARGET_DECAY)
            shape = target_pulse_shape(arrival, decay, windows - window)
            peak = np.exp(rng.uniform(*np.log(TARGET_PEAK))) * sigma
            size = peak / shape.max()
            excess[window:, tone] += size * shape
            pulses.append({"tone": tone, "window": window, "arrival": arrival, "decay": decay,
                           "peak": peak / sigma})
            window += int(rng.integers(*TARGET_SPACING))
    noise = rng.normal(0, sigma, (windows, tones))

    # The resonance moves down in a pulse, so the measurement falls
    meas = np.clip(np.round(level + noise - excess), MEAS_MIN, MEAS_MAX).astype(np.int64)
    free = excess < TARGET_FREE_LEVEL
    free[:TARGET_SETTINGS.warmup] = False
    return meas, pulses, free


def write_target(out):
    meas, pulses, free = target_stream()
    windows, tones = meas.shape
    vectors = Vectors(tones, np.random.default_rng(TARGET_SEED + 1))
    threshold = int(round(TARGET_K * TARGET_SIGMA))
    vectors.emit(f"build {tones} {windows}")
    for tone in range(tones):
        vectors.write(tone, WORD_THRESHOLD, threshold)
        vectors.write(tone, WORD_ENABLE, 1)
    clear = [False] * tones
    for number in range(windows):
        vectors.window(TARGET_SETTINGS, TARGET_SETTINGS, TARGET_SEQ + number, number == 0, True, 0, clear,
                       meas[number], clear)
        vectors.emit("idle 1")
    vectors.emit("end")
    with open(os.path.join(out, f"pulse_{tones}.txt"), "w") as handle:
        handle.write("\n".join(vectors.lines) + "\n")
    with open(os.path.join(out, "pulses.txt"), "w") as handle:
        for pulse in pulses:
            handle.write(f"{pulse['tone']} {pulse['window']} {pulse['arrival']:.4f} {pulse['decay']:.4f} "
                         f"{pulse['peak']:.3f}\n")
    np.save(os.path.join(out, "free.npy"), free)
    with open(os.path.join(out, "target.txt"), "w") as handle:
        handle.write(f"{TARGET_SEQ} {windows} {tones} {TARGET_SIGMA} {threshold}\n")
    model_events = [(number, event) for number, (_, events) in enumerate(vectors.events) for event in events]
    print(f"gen_vectors: pulse target, {windows} windows of {tones} tones, {len(pulses)} pulses with peaks of "
          f"{TARGET_PEAK[0]:g} to {TARGET_PEAK[1]:g} sigma, sigma {TARGET_SIGMA:g}/256 bin, T_t {threshold}, "
          f"seed {TARGET_SEED}", flush=True)
    if len(pulses) < TARGET_PULSES:
        raise SystemExit(f"gen_vectors: only {len(pulses)} pulses, the figure needs {TARGET_PULSES}")
    return model_events, pulses, free


def main():
    parser = argparse.ArgumentParser(description="Write the commands and expected values for tb_pulse.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=0, help="added to the seed of each build")
    parser.add_argument("--pulse-target", action="store_true", help="write the pulse-detection traffic")
    arguments = parser.parse_args()
    os.makedirs(arguments.out, exist_ok=True)

    if arguments.pulse_target:
        model_events, pulses, free = write_target(arguments.out)
        sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
        from score_pulses import score  # noqa: E402
        score([(event.tone, event.trigger_seq) for _, event in model_events], pulses, free, TARGET_SEQ, "model")
        return

    for tones, (windows, seed) in BUILDS.items():
        bench = UnitBench(tones, windows, seed + arguments.seed)
        bench.run()
        path = os.path.join(arguments.out, f"pulse_{tones}.txt")
        with open(path, "w") as handle:
            handle.write("\n".join(bench.lines) + "\n")
        summary = ", ".join(f"{value} {name}" for name, value in bench.stats.items())
        print(f"gen_vectors: {tones} tones, {len(bench.lines)} lines: {summary}", flush=True)


if __name__ == "__main__":
    main()
