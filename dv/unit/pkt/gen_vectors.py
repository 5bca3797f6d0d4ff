#!/usr/bin/env python3
"""Write record stimulus and expected frames for the output path testbench.

For each build (64 and 1,024 tones) this writes stim_T.txt with one header
line and T record lines per frame, and expect_T.txt with every beat of every
frame as 32 hex digits, byte 0 in the low bits. A header line ends with the
record format and a record line with the record's offset. Frames of both
formats are packed with struct and protected with zlib.crc32, independently
of the RTL.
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
RETUNE_MASK = 0x80
FORMATS_FIRST = (0, 1, 1, 0)


def frame_beats(tones, record_format=0):
    record_bytes = 12 if record_format else 9
    return 2 + (record_bytes * tones) // AXIS_BYTES + 1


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


def make_frame(rng, tones, seq, record_format):
    header = {
        "seq": seq,
        "epoch": random_word(rng, 32),
        "timestamp": random_word(rng, 64),
        "n": random_word(rng, 16),
        "win_flags": rng.getrandbits(8),
        "sweep": random_word(rng, 16),
        "first": rng.getrandbits(1),
        "format": record_format,
    }
    records = [(random_word(rng, 32), random_word(rng, 32), rng.getrandbits(8), random_word(rng, 16))
               for _ in range(tones)]
    return header, records


def pack_frame(tones, header, records):
    window_flags = header["win_flags"] & WINDOW_FLAG_MASK
    record_format = header["format"]
    data = struct.pack("<IIQHHBBH8x", header["seq"], header["epoch"], header["timestamp"],
                       header["n"], tones, window_flags, record_format, header["sweep"])

    # The monitor is off, so bits 4 to 6 leave clear, and bit 7 is sent in format 1 only
    for i, q, flags, offset in records:
        if record_format:
            merged = (flags & (SATURATED_MASK | RETUNE_MASK)) | window_flags
            data += struct.pack("<IIBBH", i, q, merged, 0, offset)
        else:
            merged = (flags & SATURATED_MASK) | window_flags
            data += struct.pack("<IIB", i, q, merged)
    data += bytes(12)
    data += struct.pack("<I", zlib.crc32(data))
    assert len(data) == AXIS_BYTES * frame_beats(tones, record_format)
    return [int.from_bytes(data[k:k + AXIS_BYTES], "little") for k in range(0, len(data), AXIS_BYTES)]


def write_build(out, tones, frames, rng):
    seq = rng.getrandbits(32)
    stim_lines = []
    expect_lines = []
    formats = []
    for number in range(frames):
        record_format = FORMATS_FIRST[number] if number < len(FORMATS_FIRST) else rng.getrandbits(1)
        formats.append(record_format)
        header, records = make_frame(rng, tones, seq, record_format)
        seq = (seq + 1) & 0xFFFFFFFF
        stim_lines.append("{seq:08x} {epoch:08x} {timestamp:016x} {n:04x} {win_flags:02x} {sweep:04x} {first:x} "
                          "{format:x}".format(**header))
        stim_lines.extend(f"{i:08x} {q:08x} {flags:02x} {offset:04x}" for i, q, flags, offset in records)
        expect_lines.extend(f"{beat:032x}" for beat in pack_frame(tones, header, records))
    (out / f"stim_{tones}.txt").write_text("\n".join(stim_lines) + "\n")
    (out / f"expect_{tones}.txt").write_text("\n".join(expect_lines) + "\n")
    print(f"gen_vectors: {frames} frames of {tones} tones, {formats.count(0)} of record format 0 "
          f"({frame_beats(tones, 0)} beats) and {formats.count(1)} of format 1 ({frame_beats(tones, 1)} beats)")


def self_check():
    # Check the CRC convention on the standard check string and the frame lengths
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert (frame_beats(1024, 0), frame_beats(64, 0), frame_beats(1024, 1), frame_beats(64, 1)) == (579, 39, 771, 51)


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
