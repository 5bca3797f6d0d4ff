#!/usr/bin/env python3
"""Write record stimulus and expected frames for the output path testbench.

For each build (64 and 1,024 tones) this writes stim_T.txt with one header
line and T record lines per frame, and expect_T.txt with every beat of every
frame as 32 hex digits, byte 0 in the low bits. Frames are packed with
struct and protected with zlib.crc32, independently of the RTL.
"""

import argparse
import pathlib
import random
import struct
import sys
import zlib

SEED = 20261220
AXIS_BYTES = 16
BUILDS = {64: 32, 1024: 24}
WINDOW_FLAG_MASK = 0x07
SATURATED_MASK = 0x08


def frame_beats(tones):
    return 2 + (9 * tones) // AXIS_BYTES + 1


def random_word(rng, bits):
    # Mix extremes in with uniform values
    choice = rng.random()
    if choice < 0.05:
        return 0
    if choice < 0.10:
        return (1 << bits) - 1
    if choice < 0.15:
        return 1 << (bits - 1)
    if choice < 0.20:
        return (1 << (bits - 1)) - 1
    return rng.getrandbits(bits)


def make_frame(rng, tones, seq):
    header = {
        "seq": seq,
        "epoch": random_word(rng, 32),
        "timestamp": random_word(rng, 64),
        "n": random_word(rng, 16),
        "win_flags": rng.getrandbits(8),
        "sweep": random_word(rng, 16),
        "first": rng.getrandbits(1),
    }
    records = [(random_word(rng, 32), random_word(rng, 32), rng.getrandbits(8)) for _ in range(tones)]
    return header, records


def pack_frame(tones, header, records):
    window_flags = header["win_flags"] & WINDOW_FLAG_MASK
    data = struct.pack("<IIQHHBBH8x", header["seq"], header["epoch"], header["timestamp"],
                       header["n"], tones, window_flags, 0, header["sweep"])
    for i, q, flags in records:
        merged = (flags & SATURATED_MASK) | window_flags
        data += struct.pack("<IIB", i, q, merged)
    data += bytes(12)
    data += struct.pack("<I", zlib.crc32(data))
    assert len(data) == AXIS_BYTES * frame_beats(tones)
    return [int.from_bytes(data[k:k + AXIS_BYTES], "little") for k in range(0, len(data), AXIS_BYTES)]


def write_build(out, tones, frames, rng):
    seq = rng.getrandbits(32)
    stim_lines = []
    expect_lines = []
    for _ in range(frames):
        header, records = make_frame(rng, tones, seq)
        seq = (seq + 1) & 0xFFFFFFFF
        stim_lines.append("{seq:08x} {epoch:08x} {timestamp:016x} {n:04x} {win_flags:02x} {sweep:04x} {first:x}"
                          .format(**header))
        stim_lines.extend(f"{i:08x} {q:08x} {flags:02x}" for i, q, flags in records)
        expect_lines.extend(f"{beat:032x}" for beat in pack_frame(tones, header, records))
    (out / f"stim_{tones}.txt").write_text("\n".join(stim_lines) + "\n")
    (out / f"expect_{tones}.txt").write_text("\n".join(expect_lines) + "\n")
    print(f"gen_vectors: {frames} frames of {tones} tones, {frame_beats(tones)} beats each")


def self_check():
    # Check the CRC convention on the standard check string
    assert zlib.crc32(b"123456789") == 0xCBF43926


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    self_check()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    for tones, frames in BUILDS.items():
        write_build(args.out, tones, frames, rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())
