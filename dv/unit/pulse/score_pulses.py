#!/usr/bin/env python3
# Pulse-detection figure
import argparse
import os
import sys

import numpy as np

from gen_vectors import TARGET_FALSE, TARGET_HIT, TARGET_PULSES, TARGET_TONES

SEQ_MASK = 0xFFFF


def score(triggers, pulses, free, first_seq, source):
    """Print the detection and false-trigger figures of one set of triggers, given as (tone, trigger_seq), and
    every miss. Returns whether both targets are met."""
    windows = free.shape[0]
    triggered = {}
    for tone, trigger_seq in triggers:
        window = (trigger_seq - first_seq) & SEQ_MASK
        if window >= windows:
            print(f"  {source}: trigger on tone {tone} with sequence number {trigger_seq}, outside the run")
            return False
        triggered.setdefault(tone, set()).add(window)

    # A pulse is found when its tone triggers in its arrival window or the next one
    missed = [pulse for pulse in pulses
              if not triggered.get(pulse["tone"], set()) & {pulse["window"], pulse["window"] + 1}]
    for pulse in missed:
        print(f"  {source}: missed pulse on tone {pulse['tone']} arriving at {pulse['arrival']:.2f} of window "
              f"{pulse['window']}, peak {pulse['peak']:.2f} sigma, decay {pulse['decay']:.2f} windows")

    # A trigger on a record that no pulse reaches is false
    false = sorted((window, tone) for tone, windows_hit in triggered.items() for window in windows_hit
                   if free[window, tone])
    for window, tone in false:
        print(f"  {source}: false trigger on tone {tone} in window {window}")
    late = sum(1 for tone, windows_hit in triggered.items() for window in windows_hit if not free[window, tone])
    late -= len(pulses) - len(missed)
    free_count = int(free.sum())
    hit = 1 - len(missed) / max(len(pulses), 1)
    false_rate = len(false) / max(free_count, 1)
    print(f"{source}: {len(pulses) - len(missed)} of {len(pulses)} pulses triggered in their arrival window or the "
          f"next ({100 * hit:.2f}%, target {100 * TARGET_HIT:g}%)")
    print(f"{source}: {len(false)} of {free_count} pulse-free records triggered ({100 * false_rate:.4f}%, target "
          f"{100 * TARGET_FALSE:g}%)")
    print(f"{source}: {max(late, 0)} other triggers on records that a pulse reaches (tails and warm-up, not "
          f"scored)")
    return hit >= TARGET_HIT and false_rate <= TARGET_FALSE and len(pulses) >= TARGET_PULSES


def load_pulses(path):
    pulses = []
    with open(path) as handle:
        for line in handle:
            tone, window, arrival, decay, peak = line.split()
            pulses.append({"tone": int(tone), "window": int(window), "arrival": float(arrival),
                           "decay": float(decay), "peak": float(peak)})
    return pulses


def load_received(path):
    """Events that the simulator saw, one a line, and the count on its closing line."""
    triggers = []
    closed = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "end":
                closed = int(fields[1])
                continue
            if len(fields) != 11:
                raise ValueError(f"{path}: bad line: {line.strip()}")
            triggers.append((int(fields[1]), int(fields[2])))
    if closed is None or closed != len(triggers):
        raise ValueError(f"{path}: the simulator did not finish the file ({len(triggers)} events, closing count "
                         f"{closed})")
    return triggers


def main():
    parser = argparse.ArgumentParser(description="Score the events from the simulator against the pulse target.")
    parser.add_argument("vectors", help="folder written by gen_vectors.py --pulse-target and the simulator")
    arguments = parser.parse_args()
    try:
        pulses = load_pulses(os.path.join(arguments.vectors, "pulses.txt"))
        free = np.load(os.path.join(arguments.vectors, "free.npy"))
        with open(os.path.join(arguments.vectors, "target.txt")) as handle:
            first_seq, windows, tones = (int(value) for value in handle.read().split()[:3])
        triggers = load_received(os.path.join(arguments.vectors, f"received_{TARGET_TONES}.txt"))
    except (OSError, ValueError) as error:
        print(f"score_pulses: cannot read the run: {error}")
        print("FAIL pulse-target: nothing to score")
        return 1
    if free.shape != (windows, tones) or tones != TARGET_TONES:
        print(f"score_pulses: record map of shape {free.shape}, expected ({windows}, {TARGET_TONES})")
        print("FAIL pulse-target: nothing to score")
        return 1
    ok = score(triggers, pulses, free, first_seq, "simulator")
    print("PASS pulse-target" if ok else "FAIL pulse-target: a figure misses the target")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
