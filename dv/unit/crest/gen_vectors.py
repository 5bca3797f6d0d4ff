#!/usr/bin/env python3
# Crest meter unit vectors

"""Write stimulus and expected reports for tb_crest from the crest meter section of the datapath
chapter, with the per-window arithmetic of the reference model."""

import argparse
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tbx_model.crest import measure_window  # noqa: E402

SEED = 20261221
SAMPLES_PER_CYCLE = 4
SAMPLES_PER_INDEX = 8
PRESAT_BITS = 20
SETTLE_SAMPLES = 64
RESET_CYCLES = 5
N_MAX = 65534

# Port timing
# The tap carries yr[C + i - TAP_LAG] in lane i of the cycle with counter C, one cycle ahead of the
# DAC word, and the csum clip of index g is held through both cycles of channel sample g + CSUM_LAG.
TAP_LAG = SAMPLES_PER_INDEX * 17 - SAMPLES_PER_CYCLE
CSUM_LAG = 10
# A window whose finish sits at index f = s + N reports in its report cycle, the second cycle of
# channel sample f + REPORT_LEAD, at whose end the registers take it.
REPORT_LEAD = 23
# A start from idle as soon as a stop's finish has passed the demodulators at D = 28
START_SPACING = 35

# Generator control bits
CTL_FINISH = 1 << 0
CTL_START = 1 << 1
CTL_ABORT = 1 << 2
CTL_CLIP = 1 << 3
CTL_LAND = 1 << 4
CTL_WIN_START = 1 << 5
CTL_RUN = 1 << 6
CTL_TRACK_LAND = 1 << 7

PRESAT_MIN = -(1 << (PRESAT_BITS - 1))
PRESAT_MAX = (1 << (PRESAT_BITS - 1)) - 1


class Segment:
    """Stretch of the run on one counter scale, from a reset or a load to the next."""

    def __init__(self, rng, count0, samples, reset=False):
        self.rng = rng
        self.count0 = count0
        self.index0 = count0 // SAMPLES_PER_INDEX
        self.samples = samples
        self.reset = reset
        size = samples * SAMPLES_PER_INDEX
        # Fill with junk that no reported window may take
        self.yr_re = rng.integers(PRESAT_MIN, PRESAT_MAX + 1, size)
        self.yr_im = rng.integers(PRESAT_MIN, PRESAT_MAX + 1, size)
        self.clip = rng.random(samples) < 0.5
        # Scatter the control bits that the meter must not take
        self.ctl = np.zeros(samples, dtype=np.int64)
        for bit in (CTL_CLIP, CTL_LAND, CTL_TRACK_LAND):
            self.ctl[rng.random(samples) < 0.1] |= bit
        self.windows = []
        self.open = None
        self.load_cycle = None

    def fill(self, first, count, kind):
        """Give indices first to first + count - 1 samples and clip flags of a kind."""
        lo, hi = first * SAMPLES_PER_INDEX, (first + count) * SAMPLES_PER_INDEX
        size = hi - lo
        rng = self.rng
        if kind == "moderate":
            re = rng.integers(-(1 << 13), 1 << 13, size)
            im = rng.integers(-(1 << 13), 1 << 13, size)
            clip = rng.random(count) < 0.05
        elif kind == "wide":
            re = rng.integers(PRESAT_MIN, PRESAT_MAX + 1, size)
            im = rng.integers(PRESAT_MIN, PRESAT_MAX + 1, size)
            clip = rng.random(count) < 0.5
        elif kind == "edges":
            # Full-scale composite around the DAC rails, with both rails and one step beyond
            choices = np.array([32767, 32768, -32768, -32769, 32766, -32767, 0, 1, -1])
            re = rng.choice(choices, size)
            im = rng.choice(choices, size)
            clip = rng.random(count) < 0.3
        elif kind == "fullscale":
            # Every part beyond the 16-bit range, so every sample saturates at the DAC
            magnitude = rng.integers(1 << 15, 1 << (PRESAT_BITS - 1), size)
            re = np.where(rng.random(size) < 0.5, -magnitude - 1, magnitude)
            magnitude = rng.integers(1 << 15, 1 << (PRESAT_BITS - 1), size)
            im = np.where(rng.random(size) < 0.5, -magnitude - 1, magnitude)
            clip = rng.random(count) < 0.9
        elif kind == "rail":
            # The largest power a window can hold, with the most negative presat value
            re = np.full(size, PRESAT_MIN)
            im = np.full(size, PRESAT_MIN)
            clip = np.ones(count, dtype=bool)
        elif kind == "quiet":
            re = np.zeros(size, dtype=np.int64)
            im = np.zeros(size, dtype=np.int64)
            clip = np.zeros(count, dtype=bool)
        else:
            raise ValueError(kind)
        self.yr_re[lo:hi] = re
        self.yr_im[lo:hi] = im
        self.clip[first:first + count] = clip

    def mark(self, index, bits):
        self.ctl[index] |= bits

    def start(self, index, length, kind, abort=False, finish=False):
        """Open a window at index, running for length indices unless cut short."""
        bits = CTL_START | CTL_WIN_START
        if abort:
            bits |= CTL_ABORT
        if finish:
            bits |= CTL_FINISH
        self.mark(index, bits)
        self.ctl[index:index + length] |= CTL_RUN
        self.fill(index, length, kind)
        self.open = (index, length)
        return index + length

    def close(self, index):
        """Finish the open window at index, which is its boundary."""
        first, length = self.open
        assert index == first + length
        self.windows.append((first, length))
        self.open = None

    def boundary(self, length, kind):
        """Close the open window at its boundary and start the next one there."""
        first, previous = self.open
        index = first + previous
        self.close(index)
        return self.start(index, length, kind, finish=True)

    def restart(self, at, length, kind):
        """Abort the open window at index at and start a new one there."""
        first, previous = self.open
        assert first < at < first + previous
        self.ctl[at:first + previous] &= ~CTL_RUN
        self.open = None
        return self.start(at, length, kind, abort=True)

    def stop(self):
        """Close the open window at its boundary with finish alone."""
        first, length = self.open
        index = first + length
        self.close(index)
        self.mark(index, CTL_FINISH)
        return index

    def truncate(self, index):
        """End the segment's stimulus at index with any window left open."""
        self.ctl[index:] &= CTL_CLIP | CTL_LAND | CTL_TRACK_LAND
        self.open = None


def cycles_of(segment, cycles):
    """Stimulus of the segment's first cycles as tuples (ctl, csum, tap words)."""
    out = []
    size = segment.samples * SAMPLES_PER_INDEX
    for cycle in range(cycles):
        count = segment.count0 + SAMPLES_PER_CYCLE * cycle
        index = count // SAMPLES_PER_INDEX - segment.index0
        ctl = int(segment.ctl[index]) if index < segment.samples else 0
        clip_index = index - CSUM_LAG
        csum = int(segment.clip[clip_index]) if 0 <= clip_index < segment.samples else 0
        tap = 0
        for lane in range(SAMPLES_PER_CYCLE):
            n = count + lane - TAP_LAG - segment.count0
            if 0 <= n < size:
                re, im = int(segment.yr_re[n]), int(segment.yr_im[n])
            else:
                re = im = 0
            word = ((im & 0xFFFFF) << PRESAT_BITS) | (re & 0xFFFFF)
            tap |= word << (2 * PRESAT_BITS * lane)
        out.append((ctl, csum, tap))
    return out


def reports_of(segment, cycles, first_cycle):
    """Reports of the windows closed in the segment that are due by the cycle after its last, where a load
    or reset ends it. A report in the load cycle itself stands."""
    reports = []
    for first, length in segment.windows:
        finish = first + length
        due = 2 * (finish + REPORT_LEAD) + 1
        if due > cycles:
            print(f"gen_vectors: window at index {segment.index0 + first} is cut before its report")
            continue
        report = measure_window(segment.yr_re, segment.yr_im, segment.clip, first, length)
        time_lo = (segment.count0 + SAMPLES_PER_INDEX * first) & 0xFFFFFFFF
        reports.append((first_cycle + due, time_lo, report))
    return reports


def build(rng):
    """Return segments with their cycle counts and how each one ends."""
    plan = []

    # Windows of every kind of sample after reset, a restart, a stop and an abort at once
    seg = Segment(rng, 0, 16000, reset=True)
    at = seg.start(100, 1024, "moderate")
    at = seg.boundary(1024, "wide")
    at = seg.boundary(1040, "edges")
    at = seg.boundary(1200, "moderate")
    at = seg.restart(at - 1200 + 333, 1024, "wide")
    at = seg.stop()
    at = seg.start(at + 200, 2048, "fullscale")
    at = seg.boundary(1024, "moderate")
    # Restart one index after a boundary start, which the marker rule allows because it counts
    # from the last commanded start
    at = seg.restart(at - 1024 + 1, 1100, "edges")
    at = seg.boundary(1024, "quiet")
    at = seg.boundary(1024, "rail")
    at = seg.stop()

    # A window whose report is due after the load, and one that runs into it
    at = seg.start(at + 300, 1024, "wide")
    at = seg.boundary(3000, "moderate")
    # End on a first cycle, so that the load shortens that channel sample to one cycle
    finish = at - 3000
    cycles = 2 * (finish + 10) + 1
    seg.truncate(finish + 5)
    plan.append((seg, cycles))

    # Load to just below the wrap of the timestamp, shortening the last channel sample
    count0 = (1 << 32) - SAMPLES_PER_INDEX * 2048
    seg = Segment(rng, count0, 75000)
    at = seg.start(SETTLE_SAMPLES, 1024, "moderate")
    at = seg.boundary(1024, "wide")
    at = seg.boundary(1024, "edges")
    at = seg.stop()

    # The longest legal window, full scale, power above 2^48
    at = seg.start(at + 64, N_MAX, "fullscale")
    at = seg.boundary(1024, "moderate")
    at = seg.boundary(1024, "rail")
    cycles = 2 * (at - 1024 + 500)
    seg.truncate(at - 1024 + 500)
    plan.append((seg, cycles))

    # Load on a first cycle, counter far above 2^32, then reset inside a window
    count0 = 0x0000_0123_4567_8900
    seg = Segment(rng, count0, 5000)
    at = seg.start(SETTLE_SAMPLES, 1024, "wide")
    at = seg.boundary(1024, "moderate")
    at = seg.stop()
    at = seg.start(at + START_SPACING, 1024, "edges")
    cycles = 2 * (at - 1024 + 700)
    seg.truncate(at - 1024 + 700)
    plan.append((seg, cycles))

    # After reset: the first legal start, then back to back windows and a stop
    seg = Segment(rng, 0, 4000, reset=True)
    at = seg.start(SETTLE_SAMPLES, 1024, "moderate")
    at = seg.boundary(1024, "fullscale")
    at = seg.boundary(1026, "edges")
    at = seg.stop()
    cycles = 2 * (at + REPORT_LEAD + 40)
    plan.append((seg, cycles))

    # Load in the cycle after a report, which stands
    seg = Segment(rng, 0x2000, 3000)
    at = seg.start(SETTLE_SAMPLES, 1024, "wide")
    at = seg.boundary(1024, "moderate")
    due = 2 * (at - 1024 + REPORT_LEAD) + 1
    seg.truncate(at - 1024 + REPORT_LEAD + 1)
    plan.append((seg, due + 1))

    # Load in the cycle of a report, which stands
    seg = Segment(rng, 0x3000, 3000)
    at = seg.start(SETTLE_SAMPLES, 1024, "edges")
    at = seg.stop()
    due = 2 * (at + REPORT_LEAD) + 1
    plan.append((seg, due))

    # Load in the cycle before a report, which is lost
    seg = Segment(rng, 0x4000, 3000)
    at = seg.start(SETTLE_SAMPLES, 1024, "fullscale")
    at = seg.stop()
    due = 2 * (at + REPORT_LEAD) + 1
    plan.append((seg, due - 1))

    # One more window to show that the meter runs on after both
    seg = Segment(rng, 0x6000, 3000)
    at = seg.start(SETTLE_SAMPLES, 1024, "edges")
    at = seg.stop()
    plan.append((seg, 2 * (at + REPORT_LEAD + 40)))
    return plan


def write_vectors(plan, folder):
    stimulus = folder / "stimulus.txt"
    expected = folder / "reports.txt"
    reports = []
    cycle = 0
    with open(stimulus, "w") as out:
        for number, (segment, cycles) in enumerate(plan):
            if segment.reset:
                if number > 0:
                    out.write(f"R {RESET_CYCLES}\n")
                    cycle += RESET_CYCLES
                cycle_base = cycle
            else:
                # The load cycle is the segment's first cycle
                out.write(f"L {segment.count0:016x}\n")
                cycle_base = cycle
            stim = cycles_of(segment, cycles)
            reports += reports_of(segment, cycles, cycle_base)
            run = 1
            for position, item in enumerate(stim):
                last = position + 1 == len(stim)
                if not last and stim[position + 1] == item:
                    run += 1
                    continue
                ctl, csum, tap = item
                out.write(f"S {run} {ctl:02x} {csum:x} {tap:040x}\n")
                run = 1
            cycle += cycles
            print(f"gen_vectors: segment {number} from counter {segment.count0:#x}, {cycles} cycles, "
                  f"{len(segment.windows)} windows closed")
    with open(expected, "w") as out:
        for due, time_lo, report in reports:
            out.write(f"{due} {time_lo:08x} {report.peak:05x} {report.power:013x} "
                      f"{report.dac_sats:05x} {report.csum_sats:05x}\n")
    return cycle, reports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    print("gen_vectors: building the run")
    plan = build(rng)
    cycles, reports = write_vectors(plan, args.out)
    high = max(report.power for _, _, report in reports)
    if high < 1 << 48:
        sys.exit("gen_vectors: no window has power above 2^48")
    longest = max(report.length for _, _, report in reports)
    if longest != N_MAX:
        sys.exit("gen_vectors: the longest legal window is not reported")
    print(f"gen_vectors: {cycles} cycles, {len(reports)} reports, largest power {high:#x}, "
          f"longest window {longest}")


if __name__ == "__main__":
    main()
