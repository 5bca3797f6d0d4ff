#!/usr/bin/env python3
# Glitch monitor target
import argparse
import os
import sys

import numpy as np

from gen_vectors import TARGET_FALSE, TARGET_HIT, TARGET_PEAK, TONES

GLITCH = 0x10
WARMING_UP = 0x40


def score(glitches, glitched, flags, source, model_flags=None):
    """Print the hit and false-flag figures of one set of flag bytes and every missed glitch. Warm-up is taken
    from the model's flags, so that a monitor that sets its warm-up bit too often cannot hide false flags."""
    model_flags = flags if model_flags is None else model_flags
    flagged = (flags & GLITCH) != 0
    strong = [glitch for glitch in glitches if glitch["peak"] > TARGET_PEAK]
    missed = [glitch for glitch in strong if not flagged[glitch["frame"], glitch["tone"]]]
    for glitch in missed:
        print(f"  {source}: missed glitch on tone {glitch['tone']} at record {glitch['frame']}, "
              f"peak {glitch['peak']:.2f} sigma")
    clean = ~glitched & ((model_flags & WARMING_UP) == 0)
    false_count = int((flagged & clean).sum())
    hit = 1 - len(missed) / max(len(strong), 1)
    false_rate = false_count / max(int(clean.sum()), 1)
    weak = [glitch for glitch in glitches if glitch["peak"] <= TARGET_PEAK]
    weak_hits = sum(bool(flagged[glitch["frame"], glitch["tone"]]) for glitch in weak)
    print(f"{source}: {len(strong) - len(missed)} of {len(strong)} glitches above {TARGET_PEAK:g} sigma flagged "
          f"({100 * hit:.2f}%, target {100 * TARGET_HIT:g}%)")
    print(f"{source}: {false_count} of {int(clean.sum())} clean records flagged ({100 * false_rate:.4f}%, "
          f"target {100 * TARGET_FALSE:g}%)")
    print(f"{source}: {weak_hits} of {len(weak)} glitches at or below {TARGET_PEAK:g} sigma flagged")
    return hit >= TARGET_HIT and false_rate <= TARGET_FALSE and len(strong) > 0


def load_glitches(path):
    glitches = []
    with open(path) as handle:
        for line in handle:
            tone, frame, length, peak = line.split()
            glitches.append({"tone": int(tone), "frame": int(frame), "length": int(length), "peak": float(peak)})
    return glitches


def main():
    parser = argparse.ArgumentParser(description="Score the monitor's flags from the simulator against the target.")
    parser.add_argument("vectors", help="folder written by gen_vectors.py --glitch-target and the simulator")
    arguments = parser.parse_args()
    glitches = load_glitches(os.path.join(arguments.vectors, "glitches.txt"))
    glitched = np.load(os.path.join(arguments.vectors, "glitched.npy"))
    path = os.path.join(arguments.vectors, "received.txt")
    if not os.path.exists(path):
        print(f"score_glitches: {path} is missing, the simulator did not run")
        return 1
    flags = []
    with open(path) as handle:
        for line in handle:
            flags.append(int(line.split()[6], 16))
    model_flags = []
    with open(os.path.join(arguments.vectors, "expected.txt")) as handle:
        for line in handle:
            model_flags.append(int(line.split()[12], 16))
    if len(flags) != glitched.size or len(model_flags) != glitched.size:
        print(f"score_glitches: {len(flags)} records received, {len(model_flags)} expected, {glitched.size} sent")
        return 1
    shape = (-1, TONES)
    ok = score(glitches, glitched, np.array(flags, dtype=np.int64).reshape(shape), "simulator",
               np.array(model_flags, dtype=np.int64).reshape(shape))
    print("PASS glitch-target" if ok else "FAIL glitch-target: a figure misses the target")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
