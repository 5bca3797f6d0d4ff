#!/usr/bin/env python3
# Frames of both record formats for the frame checker
import argparse
import os
import random
import struct
import zlib

TONES = 64
PLAIN_BEATS = 3 + 9 * TONES // 16
TRACKED_BEATS = 3 + 3 * TONES // 4
SEED = 20270113


def header(sequence, epoch, length, flags, tracked, sweep=0):
    return struct.pack("<IIQHHBBH8x", sequence, epoch, 8 * (1000 + 1100 * sequence), length, TONES, flags,
                       int(tracked), sweep)


# Build one frame, every field given
def frame(sequence, flags, tracked, records, length=1024, epoch=3):
    body = bytearray(header(sequence, epoch, length, flags, tracked))
    for value_i, value_q, tone_flags, pad, offset in records:
        body += struct.pack("<iiB", value_i, value_q, tone_flags)
        if tracked:
            body += struct.pack("<Bh", pad, offset)
    body += bytes(16 * (TRACKED_BEATS if tracked else PLAIN_BEATS) - 4 - len(body))
    return body + struct.pack("<I", zlib.crc32(bytes(body)) & 0xFFFFFFFF)


def random_records(rng, flags, tracked):
    records = []
    for _ in range(TONES):
        tone_flags = flags | (rng.getrandbits(5) << 3 if tracked else rng.getrandbits(4) << 3)
        offset = rng.choice((0, 1, -1, 7, -12, 1023, -1023)) if tracked else 0
        records.append((rng.randint(-2 ** 31, 2 ** 31 - 1), rng.randint(-2 ** 31, 2 ** 31 - 1), tone_flags, 0, offset))
    return records


def with_record(records, tone, **change):
    fields = dict(zip(("i", "q", "flags", "pad", "offset"), records[tone]))
    fields.update(change)
    changed = list(records)
    changed[tone] = (fields["i"], fields["q"], fields["flags"], fields["pad"], fields["offset"])
    return changed


def main():
    parser = argparse.ArgumentParser(description="Write frames of both record formats and their known faults.")
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    os.makedirs(arguments.out, exist_ok=True)
    rng = random.Random(SEED)
    expected = []
    sent = []

    # Send clean frames of both formats in turn
    for sequence in range(6):
        tracked = sequence % 2 == 1
        flags = (0, 4, 0, 2, 1, 0)[sequence]
        good = frame(sequence, flags, tracked, random_records(rng, flags, tracked))
        expected.append((sequence, good))
        sent.append((sequence, good, 0, "clean, record format %d" % int(tracked)))

    # Send frames with one fault each
    faults = (
        ("offset differs from the model", True, lambda r: with_record(r, 5, offset=r[5][4] + 1), 1, False),
        ("CRC wrong", True, None, 2, False),
        ("pad byte set", True, lambda r: with_record(r, 60, pad=0x20), 2, False),
        ("offset beyond 1,023 bins", True, lambda r: with_record(r, 33, offset=1500), 2, False),
        ("retune bit in record format 0", False, lambda r: with_record(r, 9, flags=r[9][2] | 0x80), 2, False),
        ("window flag of a tone differs", True, lambda r: with_record(r, 17, flags=r[17][2] ^ 0x02), 2, False),
        ("record format 0 where the model has 1", True, None, 1, True),
    )
    for number, (name, tracked, change, count, other_format) in enumerate(faults):
        sequence = 6 + number
        records = random_records(rng, 0, tracked)
        good = frame(sequence, 0, tracked, records)
        expected.append((sequence, good))
        if other_format:
            bad = frame(sequence, 0, False, [(i, q, flags & 0x7F, 0, 0) for i, q, flags, _, _ in records])
        elif change is None:
            bad = bytearray(good)
            bad[-1] ^= 0x01
        else:
            bad = frame(sequence, 0, tracked, change(records))
        sent.append((sequence, bytes(bad), count, name))

    # Cut a record format 1 frame at the length of format 0, which only the sink can see
    cut = frame(6 + len(faults), 0, True, random_records(rng, 0, True))[:16 * PLAIN_BEATS]
    sent.append((6 + len(faults), cut, -1, "record format 1 with tlast at the length of format 0"))
    clean = frame(7 + len(faults), 0, False, random_records(rng, 0, False))
    sent.append((7 + len(faults), clean, 0, "clean after the cut frame"))
    expected.append((7 + len(faults), clean))

    with open(os.path.join(arguments.out, "expected.txt"), "w") as handle:
        for sequence, data in expected:
            handle.write(f"{sequence} {data.hex()}\n")
    with open(os.path.join(arguments.out, "stream.txt"), "w") as handle:
        for sequence, data, count, name in sent:
            handle.write(f"{sequence} {count} {data.hex()}\n")
    with open(os.path.join(arguments.out, "windows.txt"), "w") as handle:
        for sequence, data in expected:
            handle.write(f"{sequence} {1000 + 1100 * sequence} 1024 44 {2000 + 1100 * sequence} {data[20]:x} 0 0 0 3\n")
    with open(os.path.join(arguments.out, "ready.txt"), "w") as handle:
        handle.write("".join("1\n" if rng.random() < 0.6 else "0\n" for _ in range(3000)))
    print(f"frames: {len(sent)} frames to send, {sum(max(entry[2], 0) for entry in sent)} faults for the checker "
          f"and {sum(-min(entry[2], 0) for entry in sent)} for the sink")


if __name__ == "__main__":
    main()
