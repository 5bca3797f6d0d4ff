#!/usr/bin/env python3
# Noise floor against the float64 chain
import argparse
import os
import struct
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tbx_model import BlockModel  # noqa: E402
from tbx_model.case import load_case  # noqa: E402
from tbx_model.floatmodel import FloatChain  # noqa: E402
from tbx_model.noise import ready_pattern  # noqa: E402
from tbx_model.pairs import square_collisions  # noqa: E402

DEFAULT_CASE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases", "noise_floor.json")
LIMIT_DB = 1.5
SEGMENT = 16
MODES = {"sine": 0, "square": 1}


def read_frames(path, tones):
    """Tone values by sequence number from a file in expected.txt format."""
    frames = {}
    length = 48 + 9 * tones
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if len(fields) != 2:
                    raise ValueError(f"{len(fields)} fields")
                sequence = int(fields[0])
                data = bytes.fromhex(fields[1])
            except ValueError as error:
                raise SystemExit(f"{path} line {number}: cannot parse ({error})")

            # Leave event frames out, and refuse a window frame of another layout
            if len(data) > 21 and data[21] == 2:
                continue
            if len(data) != length or data[21] != 0:
                raise SystemExit(f"{path} line {number}: frame of {len(data)} bytes, record format "
                                 f"{data[21] if len(data) > 21 else '?'}, {length} bytes of format 0 expected")
            if sequence in frames:
                raise SystemExit(f"{path} line {number}: window frame {sequence} appears twice")

            records = np.frombuffer(data[32:32 + 9 * tones], dtype=np.uint8).reshape(tones, 9)
            values_i = records[:, 0:4].copy().view("<i4").reshape(-1).astype(np.float64)
            values_q = records[:, 4:8].copy().view("<i4").reshape(-1).astype(np.float64)
            frames[sequence] = {"values": values_i + 1j * values_q, "flags": data[20],
                                "sequence": struct.unpack_from("<I", data, 0)[0]}
    return frames


def welch_noise(series, segment=SEGMENT):
    """Mean Welch power density of each row, leaving out the bins next to DC."""
    length = series.shape[1]
    segment = min(segment, length)
    step = segment // 2
    taper = np.hanning(segment + 2)[1:-1]
    spectra = []
    for begin in range(0, length - segment + 1, step):
        part = series[:, begin:begin + segment]
        part = part - part.mean(axis=1, keepdims=True)
        spectra.append(np.abs(np.fft.fft(part * taper, axis=1)) ** 2 / np.sum(taper ** 2))
    density = np.mean(spectra, axis=0)
    return density[:, 2:-1].mean(axis=1)


def compare_noise(measured, reference, enabled, limit=LIMIT_DB):
    """Noise of each tone against the float64 chain in dB, and the enabled tones beyond the limit either way."""
    measured = np.asarray(measured)
    reference = np.asarray(reference)
    enabled = np.asarray(enabled, dtype=bool)
    if measured.ndim != 2 or measured.shape != reference.shape or enabled.shape != measured.shape[:1]:
        raise ValueError(f"measured {measured.shape}, reference {reference.shape} and {enabled.shape[0]} "
                         f"tone enables do not match")
    if not enabled.any():
        raise ValueError("no tone is enabled")

    # Refuse a noise estimate that cannot be compared
    noise_measured = welch_noise(measured)
    noise_reference = welch_noise(reference)
    unusable = enabled & ~(np.isfinite(noise_reference) & (noise_reference > 0))
    unusable |= enabled & ~(np.isfinite(noise_measured) & (noise_measured >= 0))
    if unusable.any():
        tone = int(np.argmax(unusable))
        raise ValueError(f"{int(unusable.sum())} tones without a usable noise estimate, first tone {tone} "
                         f"(measured {noise_measured[tone]}, float64 {noise_reference[tone]})")

    # Score both sides
    # A tone with no measured noise at all is kept at -inf dB, so it is printed as a miss below.
    difference = np.full(len(enabled), np.nan)
    with np.errstate(divide="ignore"):
        difference[enabled] = 10 * np.log10(noise_measured[enabled] / noise_reference[enabled])
    misses = np.nonzero(enabled & (np.abs(np.where(enabled, difference, 0.0)) > limit))[0]
    return difference, misses


def report_noise(difference, misses, limit=LIMIT_DB, say=print):
    """Print the range of the differences and every miss."""
    lowest = int(np.nanargmin(difference))
    highest = int(np.nanargmax(difference))
    say(f"  noise against float64: lowest {difference[lowest]:.2f} dB (tone {lowest}), "
        f"median {np.nanmedian(difference):.2f} dB, highest {difference[highest]:.2f} dB (tone {highest})")
    for tone in misses:
        side = "above" if difference[tone] > 0 else "below"
        say(f"  miss: tone {tone} {difference[tone]:+.2f} dB, {side} the float64 chain by more than {limit} dB")


def check_excitation(usable, params, excitation, say):
    """Refuse windows of another mode, and a square-mode set that fails the pair rule."""
    modes = sorted({entry["window"].excite for entry in usable})
    if modes != [MODES[excitation]]:
        raise SystemExit(f"scored windows have excitation {modes}, {excitation} ({MODES[excitation]}) expected")
    say(f"excitation {excitation} in every scored window")
    if excitation == "square":
        collisions = square_collisions(params.word, params.modulus, params.enable.astype(bool))
        for collision in collisions[:8]:
            say(f"  collision: tone {collision.source} into tone {collision.victim} through "
                f"({collision.excitation}, {collision.reference}) at word {collision.word}")
        if collisions:
            raise SystemExit(f"the tone set has {len(collisions)} square-mode collisions")
        say(f"square-mode pair rule holds for {int(params.enable.sum())} tones at N = {params.modulus}")


def score(case_path=DEFAULT_CASE, frames_path=None, windows=64, excitation="sine", progress=print):
    say = progress
    began = time.time()
    case = load_case(case_path)
    ready = ready_pattern(case["cycles"], case["ready"], case["seed"])
    model = BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], ready=ready,
                       seed=case["seed"], progress=lambda text: say("  " + text)).run()
    say(f"bit-accurate model done in {time.time() - began:.1f} s")
    chain = FloatChain(model).run()
    say(f"float64 chain done in {time.time() - began:.1f} s")

    # Take the first clean windows
    usable = [entry for entry in model.completed if entry["flags"] == 0][:windows]
    if len(usable) < windows:
        raise SystemExit(f"only {len(usable)} clean windows, {windows} needed")
    params = model.control.params[usable[0]["window"].params]
    if any(entry["window"].params != usable[0]["window"].params for entry in usable):
        raise SystemExit("the scored windows do not share one tone set")
    check_excitation(usable, params, excitation, say)
    reference = np.array([chain.demodulate(entry["window"]) for entry in usable]).T
    if frames_path:
        frames = read_frames(frames_path, model.tones)
        missing = [entry["window"].sequence for entry in usable if entry["window"].sequence not in frames]
        if missing:
            raise SystemExit(f"{len(missing)} frames missing from {frames_path}, first {missing[0]}")
        measured = np.array([frames[entry["window"].sequence]["values"] for entry in usable]).T
        source = os.path.basename(frames_path)
    else:
        measured = np.array([entry["i"] + 1j * entry["q"] for entry in usable]).T.astype(np.complex128)
        source = "bit-accurate model"

    # Estimate per-tone noise
    enabled = params.enable.astype(bool)
    try:
        difference, misses = compare_noise(measured, reference, enabled)
    except ValueError as error:
        raise SystemExit(f"{source}: {error}")
    say(f"{source}: {int(enabled.sum())} tones over {windows} windows")
    report_noise(difference, misses, say=say)

    # Compare the tones' mean values, which the noise estimate leaves out
    mean_reference = reference.mean(axis=1)
    offset = np.abs(measured.mean(axis=1) - mean_reference) / np.maximum(np.abs(mean_reference), 1e-9)
    say(f"  mean value against float64: median difference {100 * np.median(offset[enabled]):.2f}%, "
        f"worst {100 * np.max(offset[enabled]):.2f}%")
    say(f"{len(misses)} tones beyond {LIMIT_DB} dB either way")
    return difference, misses


def main():
    parser = argparse.ArgumentParser(description="Compare per-tone noise with the float64 chain.")
    parser.add_argument("--case", default=DEFAULT_CASE, help="case file (JSON)")
    parser.add_argument("--frames", help="frames in expected.txt format, in place of the bit-accurate model")
    parser.add_argument("--windows", type=int, default=64)
    parser.add_argument("--excitation", choices=sorted(MODES), default="sine",
                        help="excitation mode that every scored window must have")
    arguments = parser.parse_args()
    _, misses = score(arguments.case, arguments.frames, arguments.windows, arguments.excitation)
    sys.exit(1 if len(misses) else 0)


if __name__ == "__main__":
    main()
