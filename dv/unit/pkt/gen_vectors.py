#!/usr/bin/env python3
"""Write window stimulus and expected frames for the output path testbench.

For each build (64 and 1,024 tones) this writes stim_T.txt and expect_T.txt.
A window takes one header line (sequence number, epoch, timestamp, N, window
flags, sweep index, first-of-epoch, record format and output select) and T
record lines (I, Q, flag byte, offset). While capture is on for the window
(output select BOTH or EVENTS) an event line follows with the event count and
the lost, vetoed and trigger counts, then one line per event with its 16-byte
beat as two 64-bit halves, high half first. expect_T.txt holds every beat of
every frame as 32 hex digits, byte 0 in the low bits, window by window: the
window frame unless it is suppressed, then the event frame.

Window frames of both formats are packed with struct and protected with
zlib.crc32, independently of the RTL. Event frames come from the capture
model's event_frame_bytes, whose layout is checked here against the frame
layout first.
"""

import argparse
import os
import pathlib
import random
import struct
import sys
import zlib

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tbx_model.capture import Event, event_frame_bytes  # noqa: E402

SEED = 20261220
AXIS_BYTES = 16
WINDOW_FLAG_MASK = 0x07
SATURATED_MASK = 0x08
RETUNE_MASK = 0x80
FORMATS_FIRST = (0, 1, 1, 0)
EVENT_MAX = {64: 16, 1024: 256}

# Output select of a window
WINDOWS, BOTH, EVENTS = 0, 1, 2

# Phases of the testbench in order, with the windows each takes at 64 and 1,024 tones
# The first five send window frames only, as before capture existed.
PHASES = (
    ("always ready", 4, 4, "windows"),
    ("random 50% ready", 12, 5, "windows"),
    ("long stall", 6, 6, "windows"),
    ("reset in mid-frame", 3, 3, "windows"),
    ("after reset", 3, 3, "windows"),
    ("both kinds, always ready", 6, 6, "both"),
    ("mixed output, random ready", 24, 10, "mixed"),
    ("full event frames, random ready", 6, 4, "full"),
    ("long stall with both kinds", 6, 6, "stall"),
    ("suppressed only", 4, 4, "suppressed"),
    ("rapid windows", 48, 16, "rapid"),
    ("choice at a drop", 48, 48, "choice"),
    ("whole frame in the store", 2, 2, "held"),
    ("suppressed behind records", 12, 12, "behind"),
)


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


def make_window(rng, tones, seq, record_format, output_select):
    header = {
        "seq": seq,
        "epoch": random_word(rng, 32),
        "timestamp": random_word(rng, 64),
        "n": random_word(rng, 16),
        "win_flags": rng.getrandbits(8),
        "sweep": random_word(rng, 16),
        "first": rng.getrandbits(1),
        "format": record_format,
        "select": output_select,
    }
    records = [(random_word(rng, 32), random_word(rng, 32), rng.getrandbits(8), random_word(rng, 16))
               for _ in range(tones)]
    return header, records


def make_events(rng, tones, count):
    events = []
    for tone in sorted(rng.sample(range(tones), count)):
        events.append(Event(tone=tone, trigger_seq=random_word(rng, 16), length=random_word(rng, 8),
                            peak_pos=random_word(rng, 8), truncated=bool(rng.getrandbits(1)),
                            flagged=bool(rng.getrandbits(1)), retuned=bool(rng.getrandbits(1)),
                            coincident=bool(rng.getrandbits(1)), peak=random_word(rng, 16),
                            area=random_word(rng, 32), baseline=random_word(rng, 32) - (1 << 31)))
    counts = {"lost": random_word(rng, 16), "vetoed": random_word(rng, 16), "triggers": random_word(rng, 16)}
    return events, counts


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
    return data


def pack_event_frame(tones, header, events, counts):
    model_header = {"sequence": header["seq"], "epoch": header["epoch"], "timestamp": header["timestamp"],
                    "length": header["n"], "flags": header["win_flags"], "sweep": header["sweep"]}
    data = event_frame_bytes(model_header, events, counts["lost"], counts["vetoed"], counts["triggers"], tones)
    assert len(data) == AXIS_BYTES * (3 + len(events))
    return data


def beats_of(data):
    return [int.from_bytes(data[k:k + AXIS_BYTES], "little") for k in range(0, len(data), AXIS_BYTES)]


def pick_select(kind, rng, index, count):
    if kind in ("windows", "held"):
        return WINDOWS
    if kind in ("both", "full", "rapid"):
        return BOTH
    if kind == "suppressed":
        return EVENTS
    if kind == "stall":
        return BOTH if index < count // 2 else EVENTS
    if kind == "choice":
        return EVENTS if index % 3 == 0 else BOTH
    if kind == "behind":
        return EVENTS if index % 3 == 2 else BOTH
    return None


def pick_events(kind, rng, tones, index):
    limit = EVENT_MAX[tones]
    if kind == "both":
        # Start with an empty frame and a full one
        if index < 2:
            return (0, limit)[index]
        return rng.randint(0, limit)
    if kind == "full":
        return rng.randint(3 * limit // 4, limit)
    if kind == "rapid":
        return rng.randint(0, 3)
    if kind in ("choice", "behind"):
        # Keep the first event frame of a trial longer than the output stage
        return rng.randint(3, 5) if index % 3 == 0 else rng.randint(0, 3)
    if rng.random() < 0.2:
        return 0
    return rng.randint(1, max(1, limit // 4))


def write_build(out, tones, rng):
    stim_lines = []
    expect_lines = []
    window_count = 0
    event_frames = 0
    suppressed = 0
    formats = [0, 0]

    # Let the sequence number wrap halfway through the rapid windows, where the two kinds of frame
    # wait on each other most
    column = 1 if tones == 64 else 2
    names = [phase[0] for phase in PHASES]
    rapid = names.index("rapid windows")
    before = sum(phase[column] for phase in PHASES[:rapid])
    seq = (1 << 32) - before - PHASES[rapid][column] // 2

    for name, small_count, product_count, kind in PHASES:
        count = small_count if tones == 64 else product_count
        epoch_left = 0
        select = WINDOWS
        for index in range(count):
            # Change the output select only at an epoch boundary, as the capture setting does
            chosen = pick_select(kind, rng, index, count)
            if chosen is None:
                if epoch_left == 0:
                    select = rng.choice([other for other in (WINDOWS, BOTH, EVENTS) if other != select])
                    epoch_left = rng.randint(1, 4)
                epoch_left -= 1
            else:
                select = chosen
            if window_count < len(FORMATS_FIRST):
                record_format = FORMATS_FIRST[window_count]
            elif kind == "held":
                # Use the longest frame, which fills every row of the store
                record_format = 1
            else:
                record_format = rng.getrandbits(1)
            header, records = make_window(rng, tones, seq, record_format, select)
            seq = (seq + 1) & 0xFFFFFFFF
            window_count += 1

            stim_lines.append("{seq:08x} {epoch:08x} {timestamp:016x} {n:04x} {win_flags:02x} {sweep:04x} "
                              "{first:x} {format:x} {select:x}".format(**header))
            stim_lines.extend(f"{i:08x} {q:08x} {flags:02x} {offset:04x}" for i, q, flags, offset in records)
            if select != EVENTS:
                formats[record_format] += 1
                expect_lines.extend(f"{beat:032x}" for beat in beats_of(pack_frame(tones, header, records)))
            else:
                suppressed += 1
            if select != WINDOWS:
                events, counts = make_events(rng, tones, pick_events(kind, rng, tones, index))
                stim_lines.append(f"{len(events):04x} {counts['lost']:04x} {counts['vetoed']:04x} "
                                  f"{counts['triggers']:04x}")
                for event in events:
                    beat = int.from_bytes(event.to_bytes(), "little")
                    stim_lines.append(f"{beat >> 64:016x} {beat & ((1 << 64) - 1):016x}")
                data = pack_event_frame(tones, header, events, counts)
                expect_lines.extend(f"{beat:032x}" for beat in beats_of(data))
                event_frames += 1

    (out / f"stim_{tones}.txt").write_text("\n".join(stim_lines) + "\n")
    (out / f"expect_{tones}.txt").write_text("\n".join(expect_lines) + "\n")
    print(f"gen_vectors: {window_count} windows of {tones} tones, window frames of record format 0 "
          f"({frame_beats(tones, 0)} beats): {formats[0]}, of format 1 ({frame_beats(tones, 1)} beats): "
          f"{formats[1]}, suppressed: {suppressed}, event frames: {event_frames}")


def self_check():
    # Check the CRC convention on the standard check string and the frame lengths
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert (frame_beats(1024, 0), frame_beats(64, 0), frame_beats(1024, 1), frame_beats(64, 1)) == (579, 39, 771, 51)

    # Check the model's event frame against the layout of Event frames
    rng = random.Random(1)
    header, _ = make_window(rng, 64, 0x12345678, 1, BOTH)
    events, counts = make_events(rng, 64, 3)
    data = pack_event_frame(64, header, events, counts)
    fields = struct.unpack_from("<IIQHHBBHHHHH", data)
    assert fields == (header["seq"], header["epoch"], header["timestamp"], header["n"], 64,
                      header["win_flags"] & WINDOW_FLAG_MASK, 2, header["sweep"], 3, counts["lost"],
                      counts["vetoed"], counts["triggers"])
    word, trigger, length, peak_pos, peak, area, baseline = struct.unpack_from("<HHBBHIi", data, 32)
    first = events[0]
    assert word == first.tone | first.truncated << 12 | first.flagged << 13 | first.retuned << 14 \
        | first.coincident << 15
    assert (trigger, length, peak_pos, peak, area, baseline) == (first.trigger_seq, first.length, first.peak_pos,
                                                                  first.peak, first.area, first.baseline)
    assert data[80:92] == bytes(12)
    assert struct.unpack_from("<I", data, 92)[0] == zlib.crc32(data[:92])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    self_check()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    for tones in (64, 1024):
        write_build(args.out, tones, rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())
