#!/usr/bin/env python3
"""Write stimulus and expected frames for the tbx_demod unit test.

The expected values come from a model of the Demodulation, Window sequencing,
Window descriptors, Window flags and Frames sections of doc/datapath.rst, and of
the drain and discard hand-over of its Resonance tracking section.
"""

import argparse
import collections
import pathlib
import random

import numpy as np

CHANNELS = 16
ACC_MAX = (1 << 31) - 1
ACC_MIN = -(1 << 31)
FLAG_REACH_BEFORE = 40
FLAG_REACH_AFTER = 36
TRACK_LEAD = 24
CAPTURE_SEED = 0xCA97

# Counter load: sideband held off for D + 32 indices at the shortest reference delay, first
# window start 64 indices after the load
LOAD_HOLD = 28 + 32
LOAD_RESTART = 64

# Sideband bit positions
FINISH = 1
START = 2
ABORT = 4
CLIP = 8

# Take policies of the testbench
TAKE = 0
SKIP = 1
COINCIDE = 2


class Timeline:
    """Demodulator indices with their markers, data and descriptor pushes."""

    def __init__(self, tones, rng, capture_rng):
        self.tones = tones
        self.rng = rng
        self.capture_rng = capture_rng
        self.sideband = []
        self.ovr = []
        self.data = []
        self.pushes = {}
        self.loads = []
        self.short = set()
        self.held = set()
        self.epoch = 0
        self.length = 0

    def extend(self, count, kind="random"):
        for _ in range(count):
            self.sideband.append(0)
            self.ovr.append(0)
            self.data.append(kind)
        self.length += count

    def ensure(self, index):
        """Extend with random data up to and including index."""
        if index >= self.length:
            self.extend(index + 1 - self.length)

    def mark(self, index, bits):
        self.ensure(index)
        self.sideband[index] |= bits

    def set_ovr(self, index):
        self.ensure(index)
        self.ovr[index] = 1

    def load(self, index, short=False):
        """Load the counter so that index is the first on the new scale.

        A short load leaves the index before it one cycle long, as a load that changes C mod 8 does.
        """
        self.ensure(index + LOAD_HOLD)
        self.loads.append(index)
        self.held.update(range(index, index + LOAD_HOLD))
        if short:
            self.short.add(index - 1)

    def seen(self, index):
        """Sideband as the demodulators act on it."""
        return 0 if index in self.held else self.sideband[index]

    def control(self, index):
        """Load in the last cycle of this index (bit 0), sideband held (bit 1), one cycle long (bit 2)."""
        return (int(index + 1 in self.loads) | (int(index in self.held) << 1)
                | (int(index in self.short) << 2))

    def push(self, index, first, n, phase=None):
        if first:
            self.epoch += 1
        desc = {
            "epoch": self.epoch,
            "n": n,
            "timestamp": self.rng.getrandbits(40) << 3,
            "sweep": self.rng.getrandbits(16) if self.rng.random() < 0.5 else 0,
            "first": int(first),
            "tag": random_tag(self.rng),
            "capture": self.capture_rng.getrandbits(3),
            "phase": self.rng.getrandbits(1) if phase is None else phase,
        }
        assert index not in self.pushes
        self.pushes[index] = desc


def random_tag(rng):
    """Tracking tag of a descriptor, packed as track_tag_t: track, count, land, clear."""
    track = rng.getrandbits(1)
    count = rng.getrandbits(4)
    land = int(rng.random() < 0.4)
    clear = rng.getrandbits(1)
    return (track << 6) | (count << 2) | (land << 1) | clear


def tag_track(tag):
    return (tag >> 6) & 1


def tag_land(tag):
    return (tag >> 1) & 1


def random_payload(rng, tones):
    chan = [(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)) for _ in range(CHANNELS)]
    signs = rng.getrandbits(2 * tones)
    return chan, signs


def large_payload(rng, tones):
    # re = 32767 and im = -32768 give terms of +-65535 and +-1; the last channels stay small
    chan = [(32767, -32768)] * (CHANNELS - 4)
    chan += [(rng.randrange(-3000, 3000), rng.randrange(-3000, 3000)) for _ in range(4)]
    signs = rng.getrandbits(2 * tones)
    return chan, signs


def build_scenario(tones, rng, capture_rng, saturation_len, short_len):
    """Lay out windows, markers, flags and descriptor pushes.

    Each flag edge is placed where no other bit sets the same flag, so that
    an error of one index in any reach changes a frame.
    """
    line = Timeline(tones, rng, capture_rng)
    n = 1024
    before = FLAG_REACH_BEFORE
    after = FLAG_REACH_AFTER

    def start_window(index, first, length=n):
        line.mark(index, START)
        line.push(index - 2, first, length)

    def boundary(index, first=False, length=n):
        line.mark(index, FINISH)
        start_window(index, first, length)

    def stop(index, idle):
        line.mark(index, FINISH)
        line.extend(idle, "zero")

    # Start from idle; a clip one index beyond the reach before it
    line.extend(120, "zero")
    a = 120
    line.mark(a - before - 1, CLIP)
    start_window(a, True)

    # Boundaries; over-range on the last index of one window and the first of the next
    for k in range(1, 4):
        boundary(a + k * n)
    line.set_ovr(a + 2 * n - 1)
    line.set_ovr(a + 3 * n)

    # Stop; a clip one index beyond the reach after it
    e = a + 4 * n
    line.ensure(e - 1)
    stop(e, 300)
    line.mark(e + after, CLIP)

    # Start from idle; a clip at the edge of the reach before it
    a = e + 300
    line.mark(a - before, CLIP)
    start_window(a, True)
    line.set_ovr(a)

    # Two boundaries, then a restart one index beyond the reconfiguration reach;
    # a clip one index beyond the reach after the boundary
    boundary(a + n)
    e = a + 2 * n
    boundary(e)
    line.mark(e + after, CLIP)
    restart = e + after + 1
    line.mark(restart, ABORT)
    start_window(restart, True)

    # Two boundaries, then a restart at the edge of the reconfiguration reach;
    # a clip at the edge of the reach after the boundary
    boundary(restart + n)
    e = restart + 2 * n
    boundary(e)
    line.mark(e + after - 1, CLIP)
    restart = e + after
    line.mark(restart, ABORT)
    start_window(restart, True)

    # Restarts back to back, a full window, a boundary and a restart on the next boundary
    for k in (1, 2):
        line.mark(restart + k, ABORT)
        start_window(restart + k, True)
    e = restart + 2 + n
    boundary(e)
    e = e + n
    line.set_ovr(e - 1)
    boundary(e, True)

    # Stop, and a start from idle at the next index with a clip there
    e = e + n
    line.mark(e, FINISH)
    start_window(e + 1, True)
    line.mark(e + 1, CLIP)

    # Boundary, then a long window of large inputs that saturates the odd tones alone
    # The even tones' signs flip at every index, so every pair holds one saturated tone and the
    # window's saturation must come from either half of a pair.
    e = e + 1 + n
    boundary(e)
    e = e + n
    boundary(e, False, saturation_len)
    line.ensure(e + 600)
    line.extend(saturation_len - 800, "large")
    e = e + saturation_len

    # A second one that ends while the tones cross full scale, so that some
    # overflow first at the last index of the window
    crossing_len = 600 + (1 << 31) // 65535
    boundary(e, False, crossing_len)
    line.ensure(e + 600)
    line.extend(crossing_len - 600, "crossing")
    e = e + crossing_len
    boundary(e)

    # Last window, stopped, with a clip at its finish
    e = e + n
    line.ensure(e - 1)
    stop(e, 200)
    line.mark(e, CLIP)
    if short_len > 0:
        short_windows(line, e + 200, short_len, start_window, boundary, stop)
    counter_loads(line, line.length, n, start_window, boundary, stop)
    discard_timing(line, line.length, n, start_window, boundary, stop)
    return line


def short_windows(line, a, short_len, start_window, boundary, stop):
    """Short windows: boundaries, a restart on a boundary, a restart inside, a stop."""
    start_window(a, True, short_len)
    for k in range(1, 4):
        boundary(a + k * short_len, k == 2, short_len)
    restart = a + 3 * short_len + short_len // 2
    line.mark(restart, ABORT)
    start_window(restart, True, short_len)
    for k in range(1, 3):
        boundary(restart + k * short_len, False, short_len)
    e = restart + 3 * short_len
    line.ensure(e - 1)
    stop(e, 200)


def counter_loads(line, a, n, start_window, boundary, stop):
    """Counter loads at the first and last index of a closing window's reach, and one beyond.

    Each load discards the window open at it. A clip and a finish that arrive while the
    sideband is held must change nothing. The short loads leave index e + 34, e + 35 or e + 36 one
    cycle long, which moves the flags of the closing window, but not its drain, a cycle earlier.
    """
    start_window(a, True)
    boundary(a + n)
    reach = FLAG_REACH_AFTER
    for offset, short in ((1, False), (reach - 1, True), (reach, False), (reach, True), (reach + 1, True),
                          (reach + 1, False)):
        e = a + 2 * n
        boundary(e)
        load = e + offset
        line.load(load, short)
        line.mark(load + 2, CLIP)
        line.mark(load + 10, FINISH)
        a = load + LOAD_RESTART

        # After the load with nothing closing, start a window that is neither first nor last
        # of its epoch, which must stay unflagged. The unit takes any descriptor.
        start_window(a, offset <= FLAG_REACH_AFTER)
        boundary(a + n)

    e = a + 2 * n
    line.ensure(e - 1)
    stop(e, 200)


def drain_span(tones):
    """Indices from a finish to the last cycle of its drain, which is the first cycle of this index."""
    return FLAG_REACH_AFTER + (tones // 2 + TRACK_LEAD) // 2


def discard_timing(line, a, n, start_window, boundary, stop):
    """Discards with no drain pending, and discards held behind a drain.

    A restart far from any finish and a load that finds two descriptors are handed over at once.
    A restart during a drain waits for it, and a load whose first discard falls in the drain's
    last cycle pushes and pops the queue in that cycle.
    """
    span = drain_span(line.tones)
    start_window(a, True)
    e = a + n
    boundary(e)
    restart = e + span + 200
    line.mark(restart, ABORT)
    start_window(restart, True)

    e = restart + n
    boundary(e)
    restart = e + span // 2
    line.mark(restart, ABORT)
    start_window(restart, True)
    load = e + span
    line.mark(load + 1, START)
    line.push(load - 1, True, n)
    line.load(load)

    a = load + LOAD_RESTART
    start_window(a, True)
    e = a + n
    boundary(e)
    line.mark(e + n, START)
    line.push(e + n - 2, False, n)
    line.load(e + n - 1)
    line.extend(200, "zero")


def even_tone_signs(tones):
    """Both sign bits of every even tone."""
    return sum(3 << (4 * k) for k in range(tones // 2))


def payloads(line, rng):
    """Draw the data of every index; equal neighbours are merged later."""
    large = {}
    zero = ([(0, 0)] * CHANNELS, 0)
    out = []
    for kind in line.data:
        if kind == "zero":
            out.append(zero)
        elif kind in ("large", "crossing"):
            if kind not in large:
                large[kind] = large_payload(rng, line.tones)
            if kind == "large" and len(out) % 2:
                if "flipped" not in large:
                    chan, signs = large[kind]
                    large["flipped"] = (chan, signs ^ even_tone_signs(line.tones))
                out.append(large["flipped"])
            else:
                out.append(large[kind])
        else:
            out.append(random_payload(rng, line.tones))
    return out


def sat32(values):
    return np.clip(values, ACC_MIN, ACC_MAX)


def demodulate(line, data):
    """Accumulate windows as the Demodulation section describes."""
    tones = line.tones
    slots = tones // CHANNELS
    channel = np.arange(tones) // slots
    fifo = collections.deque()
    acc_i = np.zeros(tones, dtype=np.int64)
    acc_q = np.zeros(tones, dtype=np.int64)
    sat = np.zeros(tones, dtype=bool)
    open_window = False
    window_start = 0
    seq = 0
    completed = []
    aborts = 0
    factors = {}

    discards = []
    loads = set(line.loads)
    for index in range(line.length):
        if index in loads:
            for position, desc in enumerate(fifo):
                discards.append({"tag": desc["tag"], "index": index, "position": position,
                                 "prior": len(completed)})
            aborts += len(fifo)
            fifo.clear()
            open_window = False
            for window in completed:
                if window["e"] < index <= window["e"] + FLAG_REACH_AFTER:
                    window["load"] = True
        if index in line.pushes:
            fifo.append(line.pushes[index])
        bits = line.seen(index)
        if bits & (FINISH | ABORT):
            assert open_window, f"end marker outside a window at {index}"
            desc = fifo.popleft()
            if bits & FINISH:
                completed.append({
                    "desc": desc,
                    "seq": seq,
                    "i": acc_i.copy(),
                    "q": acc_q.copy(),
                    "sat": sat.copy(),
                    "a": window_start,
                    "e": index,
                    "start_at_end": bool(bits & START),
                    "next_first": bool(bits & START) and fifo[0]["first"] == 1,
                    "after_land": int(bool(bits & START) and tag_land(fifo[0]["tag"]) == 1),
                    "load": False,
                })
                seq += 1
            else:
                discards.append({"tag": desc["tag"], "index": index, "position": 0,
                                 "prior": len(completed)})
                aborts += 1
            open_window = False
        if bits & START:
            assert not open_window
            open_window = True
            window_start = index
            acc_i[:] = 0
            acc_q[:] = 0
            sat[:] = False
        if not open_window:
            continue

        chan, signs = data[index]
        if signs not in factors:
            if len(factors) > 4:
                factors.clear()
            packed = np.frombuffer(signs.to_bytes(tones // 4, "little"), dtype=np.uint8)
            bits = np.unpackbits(packed, bitorder="little").astype(np.int64)
            factors[signs] = (1 - 2 * bits[0::2], 1 - 2 * bits[1::2])
        f_c, f_s = factors[signs]
        re = np.array([c[0] for c in chan], dtype=np.int64)[channel]
        im = np.array([c[1] for c in chan], dtype=np.int64)[channel]
        sum_i = acc_i + f_c * re + f_s * im
        sum_q = acc_q + f_c * im - f_s * re
        sat |= (sum_i != sat32(sum_i)) | (sum_q != sat32(sum_q))
        acc_i = sat32(sum_i)
        acc_q = sat32(sum_q)
    return completed, discards, aborts


def window_flags(line, window):
    """Flags of one completed window, from the Window flags section."""
    a, e = window["a"], window["e"]
    ovr = any(line.ovr[a:e])
    low = max(0, a - FLAG_REACH_BEFORE)
    high = min(line.length, e + FLAG_REACH_AFTER)
    clip = any(line.seen(k) & CLIP for k in range(low, high))
    late_abort = any(line.seen(k) & ABORT for k in range(e + 1, min(line.length, e + FLAG_REACH_AFTER + 1)))
    reconfig = (window["desc"]["first"] == 1 or not window["start_at_end"] or window["next_first"]
                or late_abort or window["load"])
    return int(ovr) | (int(clip) << 1) | (int(reconfig) << 2)


def take_policies(windows, rng):
    """One policy per offered window; the last one is always taken.

    A short window leaves little time before the next one completes, so its
    take comes soon after the offer.
    """
    policies = []
    count = len(windows)
    for k in range(count):
        last = k == count - 1
        short = windows[k]["e"] - windows[k]["a"] < 1024
        roll = rng.random()
        if not last and k in (1, 12):
            policies.append((SKIP, 0))
        elif not last and k in (4, 9, 11):
            policies.append((COINCIDE, 0))
        elif roll < 0.3:
            policies.append((TAKE, 0))
        else:
            policies.append((TAKE, rng.randrange(1, 40 if short else 700)))
    return policies


def write_stimulus(path, line, data):
    runs = 0
    with path.open("w") as out:
        index = 0
        while index < line.length:
            count = 1
            if (index not in line.pushes and line.sideband[index] == 0 and line.ovr[index] == 0
                    and line.control(index) == 0):
                while (index + count < line.length and index + count not in line.pushes
                       and line.sideband[index + count] == 0 and line.ovr[index + count] == 0
                       and line.control(index + count) == 0 and data[index + count] is data[index]):
                    count += 1
            chan, signs = data[index]
            word = 0
            for c, (re, im) in enumerate(chan):
                word |= (((im & 0xFFFF) << 16) | (re & 0xFFFF)) << (32 * c)
            desc = line.pushes.get(index)
            assert desc is None or index not in line.short, f"descriptor pushed in the short index {index}"
            if desc is None:
                push = "0 0 0 0 0 0 0 0 0"
            else:
                push = (f"1 {desc['phase']:x} {desc['epoch']:x} {desc['n']:x} {desc['timestamp']:x} "
                        f"{desc['sweep']:x} {desc['first']:x} {desc['tag']:x} {desc['capture']:x}")
            out.write(f"{count} {line.sideband[index]:x} {line.ovr[index]:x} {line.control(index):x} {push} "
                      f"{word:x} {signs:x}\n")
            runs += 1
            index += count
    return runs


def write_windows(path, windows, policies, tones):
    """Every completed window: its header, whether it is taken, its drain fields, then its tones."""
    with path.open("w") as out:
        for window, (kind, _) in zip(windows, policies):
            desc = window["desc"]
            out.write(f"{window['seq']:x} {desc['epoch']:x} {desc['timestamp']:x} {desc['n']:x} "
                      f"{window['flags']:x} {desc['sweep']:x} {desc['first']:x} "
                      f"{tag_track(desc['tag']):x} {int(kind != SKIP):x} {window['e']:x} "
                      f"{desc['tag']:x} {window['after_land']:x} {desc['capture']:x}\n")
            for t in range(tones):
                i = int(window["i"][t]) & 0xFFFFFFFF
                q = int(window["q"][t]) & 0xFFFFFFFF
                flags = 8 if window["sat"][t] else 0
                out.write(f"{i:08x} {q:08x} {flags:02x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--tones", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--saturation-len", type=int, default=34000)
    parser.add_argument("--short-len", type=int, default=None,
                        help="length of the short windows, 0 for none (default: 200 below 1,024 tones)")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)

    print(f"gen_vectors: {args.tones} tones, seed {args.seed}")
    short_len = args.short_len
    if short_len is None:
        short_len = 200 if args.tones < 1024 else 0
    # Capture tags draw from their own generator, so the rest of the stimulus stays as it was
    capture_rng = random.Random(args.seed ^ CAPTURE_SEED)
    line = build_scenario(args.tones, rng, capture_rng, args.saturation_len, short_len)
    data = payloads(line, rng)
    print(f"gen_vectors: {line.length} demodulator indices, {len(line.pushes)} descriptors, "
          f"counter loads at {line.loads}")

    completed, discards, aborts = demodulate(line, data)
    assert len(discards) == aborts
    for window in completed:
        window["flags"] = window_flags(line, window)
    policies = take_policies(completed, rng)
    frames = [w for w, (kind, _) in zip(completed, policies) if kind != SKIP]
    drops = sum(1 for kind, _ in policies if kind == SKIP)
    saturated = sum(1 for w in completed if w["sat"].any())
    print(f"gen_vectors: {len(completed)} windows completed, {aborts} aborted, "
          f"{drops} dropped, {saturated} saturated")
    for window in completed:
        print(f"  seq {window['seq']:3d}  indices {window['a']:6d} to {window['e'] - 1:6d}  "
              f"flags {window['flags']:03b}  after-land {window['after_land']}  "
              f"saturated tones {int(window['sat'].sum())}")

    runs = write_stimulus(args.out / "stim.txt", line, data)
    with (args.out / "takes.txt").open("w") as out:
        for kind, delay in policies:
            out.write(f"{kind} {delay}\n")
    write_windows(args.out / "windows.txt", completed, policies, args.tones)
    with (args.out / "discards.txt").open("w") as out:
        for discard in discards:
            out.write(f"{discard['tag']:x} {discard['index']:x} {discard['position']:x} {discard['prior']:x}\n")
    with (args.out / "counts.txt").open("w") as out:
        out.write(f"{runs} {len(policies)} {len(frames)} {drops} {aborts} {saturated} {len(completed)} "
                  f"{len(discards)}\n")
    print(f"gen_vectors: wrote {runs} stimulus lines, {len(completed)} windows ({len(frames)} taken) and "
          f"{len(discards)} discards to {args.out}")


if __name__ == "__main__":
    main()
