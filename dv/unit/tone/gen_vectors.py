#!/usr/bin/env python3
# Tone unit vectors

"""Write stimulus and expected values for tb_tone from the datapath chapter."""

import argparse
import pathlib
import random
import sys

SEED = 20261220
LAT_TONE = 6
DELAY_RESET = 44
N_RESET = 65520
PHASE_MOD = 1 << 16
VALUE_BITS = 13
SQUARE_LEVEL = 24
SINE = 0
SQUARE = 1
LANE_VALUE_BITS = 2 * VALUE_BITS
# Sidebands of generator indices this close to a reset or delay write are left unchecked,
# because where the cut falls depends on the write latency of the delay line.
FILL_BEFORE = 8
FILL_AFTER = 1
# The testbench probes the CORDIC input angle of each lane, which holds the even tone of
# generator index g in cycle 2g + ANGLE_CYCLES and the odd tone one cycle later.
ANGLE_CYCLES = 6


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def cordic(theta):
    u = (theta + 8192) % PHASE_MOD
    quadrant = u // 16384
    z = (u % 16384) - 8192
    x, y = 76, 0
    for step, angle in enumerate((8192, 4836, 2555)):
        if z >= 0:
            x, y, z = x - (y >> step), y + (x >> step), z - angle
        else:
            x, y, z = x + (y >> step), y - (x >> step), z + angle
    xr, yr = rnd(x, 2), rnd(y, 2)
    return [(xr, yr), (-yr, xr), (-xr, -yr), (yr, -xr)][quadrant]


def split_word(word, n):
    reduced = word % n
    return (reduced * PHASE_MOD) // n, (reduced * PHASE_MOD) % n


class Scenario:
    """Per channel sample control, plus staging writes and delay writes by cycle."""

    def __init__(self, tones, rng):
        self.tones = tones
        self.rng = rng
        self.samples = []
        self.stage = {}
        self.delay_writes = {}
        self.delay = DELAY_RESET
        self.n_pending = N_RESET
        self.running = False
        self.excite = SINE

    def add(self, count, win_start_at=(), land_at=(), marker_rate=0.08, clip_rate=0.05,
            track_land_at=(), excite_at=None):
        for offset in range(count):
            start = offset in win_start_at
            if start:
                self.running = True
            if excite_at and offset in excite_at:
                self.excite = excite_at[offset]
            sample = {
                "run": self.running,
                "win_start": start,
                "land": offset in land_at or offset in track_land_at,
                "track_land": offset in track_land_at,
                "finish": self.rng.random() < marker_rate,
                "start": self.rng.random() < marker_rate,
                "abort": self.rng.random() < marker_rate,
                "clip_marker": self.rng.random() < 0.5,
                "csum": self.rng.random() < clip_rate,
                "synth": self.rng.random() < clip_rate,
                "n_pending": self.n_pending,
                "excite": self.excite,
            }
            self.samples.append(sample)

    def stop(self):
        self.running = False

    def here(self):
        return len(self.samples)

    def stage_tones(self, first_cycle, params):
        for tone, param in enumerate(params):
            self.stage[first_cycle + tone] = (tone,) + param

    def write_delay(self, cycle, delay):
        self.delay_writes[cycle] = delay


def random_params(rng, tones, n):
    params = []
    for _ in range(tones):
        word = rng.randrange(PHASE_MOD)
        wq, wr = split_word(word, n)
        params.append((wq, wr, rng.randrange(PHASE_MOD), rng.randrange(8), int(rng.random() < 0.8)))
    return params


def build(tones, rng):
    scenario = Scenario(tones, rng)

    # Idle after reset, then stage the first set
    scenario.add(80)
    scenario.stage_tones(20, random_params(rng, tones, 1040))
    scenario.n_pending = 1040

    # Two windows at N = 1,040, the second after a tracking landing that keeps N although a
    # commit has already set the pending N
    first = scenario.here()
    scenario.add(1040, win_start_at={0}, land_at={0})
    scenario.stage_tones(2 * (first + 200) + 1, random_params(rng, tones, 1040))
    scenario.n_pending = 1024
    second = scenario.here()
    scenario.add(1040, win_start_at={0}, track_land_at={0})
    scenario.stage_tones(2 * (second + 300) + 1, random_params(rng, tones, 1024))

    # Land N = 1,024, restart 333 samples into the next window, then stop
    scenario.add(1024, win_start_at={0}, land_at={0})
    scenario.add(333, win_start_at={0})
    scenario.add(200, win_start_at={0})
    scenario.stop()
    scenario.add(100)

    # Shortest delay, written while idle
    scenario.write_delay(2 * scenario.here() + 1, 28)
    scenario.add(100)
    scenario.add(400, win_start_at={0})
    scenario.stop()
    scenario.add(100)

    # Longest delay
    scenario.write_delay(2 * scenario.here(), 255)
    scenario.add(100)
    scenario.add(700, win_start_at={0})
    scenario.stop()
    scenario.add(100)

    # A whole window at N = 65,520 for a few enabled tones
    params = random_params(rng, tones, N_RESET)
    few = set(rng.sample(range(tones), 4))
    params = [p[:4] + (int(t in few),) for t, p in enumerate(params)]
    scenario.stage_tones(2 * scenario.here() - 100, params)
    scenario.n_pending = N_RESET
    scenario.add(N_RESET, win_start_at={0}, land_at={0}, marker_rate=0.001, clip_rate=0.001)
    scenario.add(300, win_start_at={0})
    scenario.stop()
    scenario.add(50)

    # Square mode set while idle, then back to SINE at a start and to SQUARE at another
    scenario.add(20, excite_at={10: SQUARE})
    scenario.stage_tones(2 * scenario.here() + 1, random_params(rng, tones, 1024))
    scenario.n_pending = 1024
    scenario.add(100)
    first = scenario.here()
    scenario.add(1024, win_start_at={0}, land_at={0})
    scenario.add(1024, win_start_at={0}, excite_at={0: SINE})
    scenario.stage_tones(2 * (first + 2048 + 400) + 1, random_params(rng, tones, 1040))
    scenario.n_pending = 1040

    # Switches inside a window, and one together with a landing of new N
    scenario.add(1024, win_start_at={0}, excite_at={0: SQUARE, 517: SINE, 518: SQUARE, 801: SINE})
    scenario.add(1040, win_start_at={0}, land_at={0}, excite_at={0: SQUARE})

    # A restart that switches, a stop, and a switch while idle
    scenario.add(400, win_start_at={0}, excite_at={0: SINE})
    scenario.add(300, win_start_at={0}, excite_at={0: SQUARE})
    scenario.stop()
    scenario.add(100, excite_at={40: SINE, 41: SQUARE})
    scenario.add(500, win_start_at={0})
    scenario.stop()
    scenario.add(50, excite_at={20: SINE})
    return scenario


def square(theta):
    sc = ((theta >> 15) ^ (theta >> 14)) & 1
    ss = (theta >> 15) & 1
    return (-SQUARE_LEVEL if sc else SQUARE_LEVEL), (-SQUARE_LEVEL if ss else SQUARE_LEVEL)


def simulate(scenario):
    """Run the lanes once per channel sample and return lane values, signs and sidebands."""
    tones = scenario.tones
    zero_param = (0, 0, 0, 0, 0)
    staged = [zero_param] * tones
    active = [zero_param] * tones
    phase = [None] * tones
    remainder = [None] * tones
    n_active = N_RESET
    stage_cycles = sorted(scenario.stage)
    stage_next = 0
    values, signs, angles = [], [], []

    for index, sample in enumerate(scenario.samples):
        # Staging writes presented before this channel sample
        while stage_next < len(stage_cycles) and stage_cycles[stage_next] < 2 * index:
            tone, *param = scenario.stage[stage_cycles[stage_next]]
            staged[tone] = tuple(param)
            stage_next += 1
        if sample["land"]:
            for cycle in stage_cycles:
                if abs(cycle - 2 * index) < 10:
                    sys.exit(f"staging write at cycle {cycle} too close to a landing")
            active = list(staged)
            if not sample["track_land"]:
                n_active = sample["n_pending"]
        if sample["win_start"]:
            phase = [0] * tones
            remainder = [0] * tones

        sample_values, sample_signs, sample_angles = [], [], []
        for tone in range(tones):
            wq, wr, offset, amp, enable = active[tone]
            if phase[tone] is None:
                sample_values.append((0, 0))
                sample_signs.append(None)
                sample_angles.append(None)
                continue
            theta = (phase[tone] + offset) % PHASE_MOD
            sample_angles.append(theta)
            i, q = square(theta) if sample["excite"] == SQUARE else cordic(theta)
            sample_signs.append((int(i < 0), int(q < 0)))
            if sample["run"] and enable:
                sample_values.append((i << (7 - amp), q << (7 - amp)))
            else:
                sample_values.append((0, 0))
            total = remainder[tone] + wr
            carry = total >= n_active
            remainder[tone] = total - n_active if carry else total
            phase[tone] = (phase[tone] + wq + carry) % PHASE_MOD
        if not sample["run"]:
            sample_values = [(0, 0)] * tones
        values.append(sample_values)
        signs.append(sample_signs)
        angles.append(sample_angles)
    return values, signs, angles


def check_phase():
    """Check the recurrence against the closed form of the Phase accumulator section."""
    rng = random.Random(SEED + 1)
    for n in (1024, 1040, 65520):
        for _ in range(20):
            word = rng.randrange(PHASE_MOD)
            wq, wr = split_word(word, n)
            q = r = 0
            for k in range(n):
                if q != (PHASE_MOD * ((k * (word % n)) % n)) // n:
                    sys.exit(f"recurrence disagrees with the closed form at N={n} k={k}")
                total = r + wr
                carry = total >= n
                r = total - n if carry else total
                q = (q + wq + carry) % PHASE_MOD
            if q != 0 or r != 0:
                sys.exit(f"accumulator does not return to zero after N={n}")
    print("gen_vectors: phase recurrence agrees with the closed form")


def sideband_bits(sample, clip):
    return (clip << 3) | (sample["abort"] << 2) | (sample["start"] << 1) | sample["finish"]


def write_cycles(scenario, values, signs, angles, path):
    """Write one line per cycle: generator control, staging write, tone settings and clip inputs,
    then the expected lane values, reference word, reference mask and lane angles."""
    tones = scenario.tones
    lanes = tones // 2
    samples = scenario.samples
    count = len(samples)
    ref_bits = 2 * tones + 4
    lane_digits = (lanes * LANE_VALUE_BITS + 3) // 4
    ref_digits = (ref_bits + 3) // 4
    angle_digits = lanes * 4
    value_mask = (1 << VALUE_BITS) - 1

    # Delay register value and events, per cycle
    delay_at = []
    delay = DELAY_RESET
    events = [0]
    for cycle in range(2 * count):
        if cycle in scenario.delay_writes:
            delay = scenario.delay_writes[cycle]
            events.append(cycle // 2)
        delay_at.append(delay)

    with open(path, "w") as out:
        for cycle in range(2 * count):
            index, half = divmod(cycle, 2)
            sample = samples[index]

            # Stimulus
            ctl = (
                (sample["track_land"] << 7)
                | (sample["run"] << 6)
                | (sample["win_start"] << 5)
                | (sample["land"] << 4)
                | (sample["clip_marker"] << 3)
                | (sample["abort"] << 2)
                | (sample["start"] << 1)
                | sample["finish"]
            )
            stage = 0
            if cycle in scenario.stage:
                tone, wq, wr, offset, amp, enable = scenario.stage[cycle]
                stage = (1 << 62) | (tone << 52) | (wq << 36) | (wr << 20) | (offset << 4)
                stage |= (amp << 1) | enable
            delay_wr = int(cycle in scenario.delay_writes)
            config = (sample["n_pending"] << 10) | (delay_at[cycle] << 2) | (delay_wr << 1)
            config |= sample["excite"]
            clips = (sample["csum"] << 1) | sample["synth"]

            # Lane values of generator index index - LAT_TONE
            lane_word = 0
            source = index - LAT_TONE
            if source >= 0:
                for lane in range(lanes):
                    re, im = values[source][2 * lane + half]
                    packed = ((im & value_mask) << VALUE_BITS) | (re & value_mask)
                    lane_word |= packed << (LANE_VALUE_BITS * lane)

            # CORDIC input angles of generator index (cycle - ANGLE_CYCLES) / 2
            angle_word = 0
            angle_known = 0
            source, parity = divmod(cycle - ANGLE_CYCLES, 2)
            if source >= 0 and angles[source][parity] is not None:
                angle_known = 1
                for lane in range(lanes):
                    angle_word |= angles[source][2 * lane + parity] << (16 * lane)

            # Reference word of generator index index - D
            ref_word = ref_mask = 0
            event = max(e for e in events if e <= index)
            settled = event == 0 or index >= event + 2
            source = index - delay_at[cycle]
            if settled and source >= 0:
                for tone in range(tones):
                    sign = signs[source][tone]
                    if sign is not None:
                        ref_word |= (sign[0] | (sign[1] << 1)) << (4 + 2 * tone)
                        ref_mask |= 0b11 << (4 + 2 * tone)
            if settled:
                if source <= event - FILL_BEFORE:
                    ref_mask |= 0xF
                elif source > event + FILL_AFTER:
                    clip = samples[source + LAT_TONE]["csum"] | samples[source + LAT_TONE]["synth"]
                    ref_word |= sideband_bits(samples[source], clip)
                    ref_mask |= 0xF

            out.write(
                f"{ctl:02x} {stage:016x} {config:07x} {clips:x} "
                f"{lane_word:0{lane_digits}x} {ref_word:0{ref_digits}x} {ref_mask:0{ref_digits}x} "
                f"{angle_known:x} {angle_word:0{angle_digits}x}\n"
            )
    return 2 * count


def write_cordic(path):
    mask = (1 << VALUE_BITS) - 1
    with open(path, "w") as out:
        for theta in range(PHASE_MOD):
            i, q = cordic(theta)
            if not (-31 <= i <= 31 and -31 <= q <= 31):
                sys.exit(f"CORDIC output out of range at angle {theta}")
            out.write(f"{((q & mask) << VALUE_BITS) | (i & mask):07x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--tones", type=int, default=64)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)

    print("gen_vectors: CORDIC over every angle")
    write_cordic(args.out / "cordic.txt")
    print("gen_vectors: building the scenario")
    scenario = build(args.tones, rng)
    check_phase()
    print(f"gen_vectors: simulating {len(scenario.samples)} channel samples")
    values, signs, angles = simulate(scenario)
    square_samples = sum(sample["excite"] == SQUARE for sample in scenario.samples)
    print(f"gen_vectors: {square_samples} channel samples in SQUARE mode")
    cycles = write_cycles(scenario, values, signs, angles, args.out / "cycles.txt")
    print(f"gen_vectors: wrote {cycles} cycles to {args.out}")


if __name__ == "__main__":
    main()
