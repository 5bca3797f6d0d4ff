#!/usr/bin/env python3
# Event store unit vectors
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tbx_model.capture import (EVENT_BYTES, HEADER_BYTES, CaptureSettings, Event, EventHistory,  # noqa: E402
                               event_frame_bytes, event_max, store_events)

OUTPUT_BOTH = 1
OUTPUT_EVENTS = 2

# Windows per build, and the seed of each
BUILDS = {64: (380, 3301), 1024: (44, 10241)}

# A frame is offered from t_r + 1 = c_d + T/2 + READY_LEAD
TRACK_LEAD = 24
READY_LEAD = TRACK_LEAD + 1

# Successive drains are at least 2N - 1 cycles apart at N = 1,024, when a counter load shortens a
# channel sample between them
DRAIN_SPACING = 2 * 1024 - 1
STAGE_MAX = 14
FIRST_RESET = (1, 6)

# A read ends within E_max + READ_GUARD cycles of its take, so a reader slot that starts a read is
# placed at least that far from the next slot and from the next drain start
READ_GUARD = 30

# Trigger counts of windows S and S + 1 around a shower
SHOWERS = ("showers_here", "showers_next", "showers_spread")
SHOWER_PLANS = {"showers_here": ("heavy", None), "showers_next": (None, "heavy"), "showers_spread": ("half", "half")}

POLICIES = ("prompt", "late", "stall", "tie", "boundary", "during", "catch_up")
POLICY_WEIGHTS = (0.42, 0.12, 0.14, 0.08, 0.06, 0.08, 0.10)


class Frame:
    """Event frame of one drained window that yields one."""

    def __init__(self, seq, ready, head, beats, sent, vetoed, stored):
        self.seq = seq
        self.ready = ready
        self.head = head
        self.beats = beats
        self.sent = sent
        self.vetoed = vetoed
        self.stored = stored
        self.state = "wait"
        self.taken_at = None


class Bench:
    """Stimulus and expected values for one tone count."""

    def __init__(self, tones, windows, seed):
        self.tones = tones
        self.pairs = tones // 2
        self.emax = event_max(tones)
        self.windows = windows
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.stats = dict.fromkeys(("windows", "capture_off", "empty", "full", "lost_windows", "events", "sent",
                                    "vetoed", "lost", "coincident", "veto_windows", "coincident_sent",
                                    "previous_marks", "old_triggers", "drops", "takes", "idle_slots", "ties",
                                    "boundary", "resets", "reset_reads", "reset_drains", "showers_here",
                                    "showers_next", "showers_spread", "first_showers", "aliased_marks", "tie_drops", "windows_select", "frames"), 0)
        self.last_slot_end = -1
        self.restart()

    def restart(self):
        self.seq = 0
        self.history = EventHistory()
        self.frames = []
        self.counts = dict.fromkeys(("sent", "lost", "vetoed", "coincident", "drop"), 0)
        self.showers = []
        self.shower_next = False

    def emit(self, text):
        self.lines.append(text)

    def rand(self, low, high):
        """Uniform integer in [low, high]."""
        return int(self.rng.integers(low, high + 1))

    # Reader slots
    def slot(self, cycle):
        """The reader looks at the offered frame in this cycle and takes it when there is one."""
        waiting = [frame for frame in self.frames if frame.state == "wait" and frame.ready <= cycle]
        if cycle < self.last_slot_end:
            raise SystemExit(f"gen_vectors: {self.tones} tones: slot at {cycle} inside the read before it")
        if not waiting:
            self.emit(f"take {cycle} -1 0")
            self.stats["idle_slots"] += 1
            return None
        frame = min(waiting, key=lambda entry: entry.seq)
        frame.state = "taken"
        self.emit(f"take {cycle} {frame.seq} {1 + len(frame.beats)}")
        self.emit(f"head {frame.head:064x}")
        for beat in frame.beats:
            self.emit(f"beat {beat:032x}")
        self.counts["sent"] += frame.sent
        self.counts["vetoed"] += frame.vetoed
        self.stats["takes"] += 1
        self.last_slot_end = cycle + self.emax + READ_GUARD
        return frame

    def check(self, cycle):
        counts = self.counts
        self.emit(f"check {cycle} {counts['sent']} {counts['lost']} {counts['vetoed']} {counts['coincident']} "
                  f"{counts['drop']}")
        for name in counts:
            counts[name] = 0

    def held(self):
        return [frame for frame in self.frames if frame.state == "wait"]

    # Window contents
    def trigger_counts(self, shower, limit):
        """Triggers of each pair, 0 to 2, quiet or in a shower."""
        rng = self.rng
        if shower == "heavy":
            chance = min(0.95, (limit + self.rand(1, max(2, limit // 2))) / self.tones)
        elif shower == "half":
            chance = min(0.95, (limit * 0.6) / self.tones)
        else:
            chance = float(rng.choice([0.0, 0.002, 0.01]))
        counts = rng.binomial(2, chance, self.pairs)
        return [int(value) for value in counts]

    def trigger_age(self):
        rng = self.rng
        draw = rng.random()
        if self.showers and draw < 0.35:
            candidates = [seq for seq in self.showers if 1 <= self.seq - seq <= self.seq]
            if candidates:
                return self.seq - int(rng.choice(candidates))
        if draw < 0.55:
            age = 1
        elif draw < 0.75:
            age = self.rand(2, 6)
        elif draw < 0.93:
            age = self.rand(2, 60)
        elif draw < 0.96:
            age = self.rand(200, 255)
        else:
            age = self.old_age()
        return min(age, self.seq)

    def old_age(self):
        """Age of a trigger window that has no mark left, preferably 256 before a window now marked."""
        marked = [seq for seq, mark in self.history.marks.items() if mark and 256 <= seq + 256 <= self.seq
                  and 2 <= self.seq - seq <= 255]
        if marked:
            return self.seq - (int(self.rng.choice(marked)) - 256)
        return self.rand(256, 400)

    def event_count(self):
        draw = self.rng.random()
        if draw < 0.12:
            return 0
        if draw < 0.55:
            return self.rand(1, max(1, self.emax // 3))
        if draw < 0.7:
            return self.rand(self.emax // 3, self.emax - 1)
        if draw < 0.8:
            return self.emax
        if draw < 0.87:
            return self.emax + self.rand(1, 2)
        if draw < 0.95:
            return min(self.tones, self.emax + self.rand(3, self.emax))
        return self.rand(self.tones - 4, self.tones)

    def make_events(self, count):
        rng = self.rng
        if self.seq == 0:
            count = 0
        tones = sorted(int(tone) for tone in rng.choice(self.tones, count, replace=False))
        events = []
        for tone in tones:
            age = self.trigger_age()
            if age >= 256:
                self.stats["old_triggers"] += 1
                self.stats["aliased_marks"] += int(self.history.marks.get((self.seq - age) + 256, False))
            length = self.rand(2, 255)
            events.append(Event(tone=tone, trigger_seq=(self.seq - age) & 0xFFFF, length=length,
                                peak_pos=self.rand(0, length - 1), truncated=bool(rng.random() < 0.1),
                                flagged=bool(rng.random() < 0.1), retuned=bool(rng.random() < 0.1),
                                coincident=False, peak=self.rand(0, 0xFFFF), area=self.rand(0, 0xFFFFFFFF),
                                baseline=self.rand(-(1 << 31), (1 << 31) - 1)))
        return events

    def settings(self, shower):
        """Capture settings of one drain, with junk in the fields that the event store ignores."""
        rng = self.rng
        if self.tones == 64:
            limit = self.rand(4, 40)
        else:
            limit = self.rand(16, 300)
        if rng.random() < 0.05:
            limit = int(rng.choice([0, 4095]))
        return CaptureSettings(negative=bool(rng.random() < 0.5), veto=bool(rng.random() < 0.5),
                               gain=self.rand(0, 15), end_shift=self.rand(0, 15), holdoff=self.rand(0, 255),
                               max_length=self.rand(0, 255), warmup=self.rand(0, 255), coincidence=limit)

    def header(self):
        rng = self.rng
        return {"sequence": self.seq, "epoch": self.rand(0, 0xFFFFFFFF),
                "timestamp": int(rng.integers(0, 1 << 62)) * 4 + self.rand(0, 3), "length": self.rand(1024, 65535),
                "flags": self.rand(0, 255), "sweep": self.rand(0, 65535), "first": self.rand(0, 1),
                "format": self.rand(0, 1), "select": int(rng.choice([0, 1, 2], p=[0.16, 0.42, 0.42]))}

    # One drained window
    def drain(self, cycle, capture_on, shower, force_frame=False):
        settings = self.settings(shower)
        limit = settings.coincidence
        header = self.header()
        if force_frame:
            header["select"] = OUTPUT_BOTH
        stage = STAGE_MAX if self.rng.random() < 0.6 else self.rand(1, STAGE_MAX)
        counts = self.trigger_counts(shower, limit) if capture_on else [0] * self.pairs
        triggers = sum(counts)
        count = max(self.event_count(), 4) if force_frame else self.event_count()
        events = self.make_events(count) if capture_on else []
        if shower == "heavy":
            self.showers.append(self.seq)

        # Take a bank, dropping the oldest waiting frame when none is free
        # With the output select WINDOWS capture counts its triggers and lost events but yields no frame.
        yields = capture_on and header["select"] in (OUTPUT_BOTH, OUTPUT_EVENTS)
        if capture_on and not yields:
            self.stats["windows_select"] += 1
        if yields:
            waiting = self.held()
            reading = 1 if any(frame.state == "taken" and frame.taken_at == cycle for frame in self.frames) else 0
            if len(waiting) + reading >= 3:
                victim = min(waiting, key=lambda entry: entry.seq)
                victim.state = "dropped"
                self.counts["drop"] += 1
                self.stats["drops"] += 1
                self.stats["tie_drops"] += reading

        # Mark the window before, then keep the events
        marked = self.history.drained(self.seq, triggers, limit)
        if marked:
            self.counts["coincident"] += 1
            self.stats["coincident"] += 1
        self.stats["windows"] += 1
        if not capture_on:
            self.stats["capture_off"] += 1
        line = (f"window {cycle} {stage} {int(capture_on)} {header['sequence']} {header['epoch']} "
                f"{header['timestamp']:016x} {header['length']} {header['flags']} {header['sweep']} {header['first']} "
                f"{header['format']} {header['select']} {int(settings.negative)} {int(settings.veto)} "
                f"{settings.gain} {settings.end_shift} {settings.holdoff} {settings.max_length} {settings.warmup} "
                f"{settings.coincidence}")
        self.emit(line)

        # Pairs with events or triggers
        by_pair = {}
        for event in events:
            by_pair.setdefault(event.tone // 2, []).append(event)
        for pair in range(self.pairs):
            found = by_pair.get(pair, [])
            if not found and counts[pair] == 0:
                continue
            low = [event for event in found if event.tone % 2 == 0]
            high = [event for event in found if event.tone % 2 == 1]
            self.emit(f"pair {pair} {counts[pair]} {len(low)} {len(high)}")
            for event in low + high:
                self.emit(f"event {event.tone} {event.trigger_seq} {event.length} {event.peak_pos} "
                          f"{int(event.truncated)} {int(event.flagged)} {int(event.retuned)} {event.peak} "
                          f"{event.area} {event.baseline & 0xFFFFFFFF}")
        self.emit("end_window")

        if capture_on:
            sent, lost, vetoed = store_events(events, self.tones, self.history, settings.veto)
            self.counts["lost"] += lost
            self.stats["events"] += len(events)
            self.stats["lost"] += lost
            if lost:
                self.stats["lost_windows"] += 1
        if yields:
            data = event_frame_bytes(header, sent, lost, vetoed, triggers, self.tones)
            head = int.from_bytes(data[:HEADER_BYTES], "little")
            beats = [int.from_bytes(data[HEADER_BYTES + EVENT_BYTES * k:HEADER_BYTES + EVENT_BYTES * (k + 1)],
                                    "little") for k in range(len(sent))]
            stored = min(len(events), self.emax)
            frame = Frame(self.seq, cycle + self.pairs + READY_LEAD, head, beats, len(sent), vetoed, stored)
            self.frames.append(frame)
            self.stats["frames"] += 1
            self.stats["vetoed"] += vetoed
            self.stats["sent"] += len(sent)
            self.stats["coincident_sent"] += sum(event.coincident for event in sent)
            self.stats["veto_windows"] += int(settings.veto)
            self.stats["previous_marks"] += int(marked and any(
                event.trigger_seq == (self.seq - 1) & 0xFFFF for event in events[:self.emax]))
            if not events:
                self.stats["empty"] += 1
            if len(events) >= self.emax:
                self.stats["full"] += 1
        self.seq += 1
        return frame if yields else None

    # Reader slots in the gap after a drain
    def take_at(self, cycle):
        frame = self.slot(cycle)
        if frame is not None:
            frame.taken_at = cycle
        return frame

    def gap_slots(self, drain_at, next_at, policy):
        """Reader slots from the drain at drain_at up to the cycle before the next drain."""
        ready = drain_at + self.pairs + READY_LEAD
        latest = next_at - self.emax - READ_GUARD
        slots = []
        if policy == "prompt":
            slots.append(ready + self.rand(0, 40))
        elif policy == "late":
            slots.append(self.rand(ready, latest - 1))
        elif policy == "boundary":
            slots += [ready - 1, ready]
            self.stats["boundary"] += 1
        elif policy == "during":
            slots.append(drain_at + self.rand(1, self.pairs + TRACK_LEAD - 1))
            slots.append(ready + self.rand(self.emax + READ_GUARD, self.emax + READ_GUARD + 60))
        elif policy == "catch_up":
            start = ready + self.rand(0, 20)
            for k in range(4):
                slots.append(start + k * (self.emax + READ_GUARD + self.rand(0, 8)))
        return [slot for slot in slots if slot < latest]

    def run_gap(self, drain_at, next_at, policy):
        for cycle in self.gap_slots(drain_at, next_at, policy):
            if cycle >= self.last_slot_end:
                self.take_at(cycle)

    # Resets
    def reset(self, cycle, length, what=None):
        self.emit(f"reset {cycle} {length}")
        if what is not None:
            self.stats["resets"] += 1
            self.stats[what] += 1
        self.restart()
        self.last_slot_end = -1
        return cycle + length

    def run(self):
        rng = self.rng
        cycle = self.reset(*FIRST_RESET) + self.rand(0, 3)
        # Resets come early and late, so that the run between them passes 256 sequence numbers
        reset_plan = {self.windows // 20: "reset_reads", self.windows // 10: "reset_drains",
                      self.windows - 6: "reset_reads"}
        capture_on = True
        policy = "prompt"
        stall_left = 0
        shower_plan = []
        shower_number = 0
        stall_plan = {self.windows // 4, self.windows // 2 + 3}
        force_left = 0
        for number in range(self.windows):
            # Capture off for short runs between capture on ones
            if rng.random() < 0.08:
                capture_on = not capture_on
            elif not capture_on and rng.random() < 0.5:
                capture_on = True

            # Showers in S, in S + 1, or spread over both
            if not shower_plan and rng.random() < 0.18:
                kind = SHOWERS[shower_number % len(SHOWERS)]
                shower_number += 1
                shower_plan = list(SHOWER_PLANS[kind])
                self.stats[kind] += 1
            shower = shower_plan.pop(0) if shower_plan else None
            if self.seq == 0 and capture_on:
                shower = "heavy"
                self.stats["first_showers"] += 1

            # Stall the reader over three windows that all yield a frame, so the fourth drops one
            if number in stall_plan:
                force_left = 4
            force_frame = force_left > 0 or reset_plan.get(number) == "reset_reads"
            if force_frame:
                capture_on = True
            force_left = max(0, force_left - 1)

            self.check(cycle)
            if policy == "tie":
                self.take_at(cycle)
                self.stats["ties"] += 1
            self.drain(cycle, capture_on, shower, force_frame)
            next_at = cycle + DRAIN_SPACING + (0 if rng.random() < 0.2 else self.rand(1, 700))

            # Reset in the middle of a read or of a drain, and drain again in the first cycles after it
            what = reset_plan.get(number)
            if what == "reset_reads":
                slot_at = max(cycle + self.pairs + READY_LEAD, self.last_slot_end)
                while self.held() and min(self.held(), key=lambda entry: entry.seq).stored < 2:
                    self.take_at(slot_at)
                    slot_at = self.last_slot_end
                if not self.held():
                    what = "reset_drains"
                else:
                    self.check(slot_at)
                    frame = self.take_at(slot_at)
                    reset_at = slot_at + self.rand(2, frame.stored)
                    cycle = self.reset(reset_at, self.rand(1, 5), what) + self.rand(0, 3)
                    policy = "prompt"
                    continue
            if what == "reset_drains":
                reset_at = cycle + self.rand(STAGE_MAX + 2, self.pairs + TRACK_LEAD)
                cycle = self.reset(reset_at, self.rand(1, 5), "reset_drains") + self.rand(0, 3)
                policy = "prompt"
                continue

            # Reader behaviour in the gap to the next drain
            if force_left > 0:
                stall_left = max(stall_left, force_left)
            if stall_left > 0:
                stall_left -= 1
                policy = "stall" if stall_left > 0 or rng.random() < 0.5 else "tie"
            else:
                policy = str(rng.choice(POLICIES, p=POLICY_WEIGHTS))
                if policy == "stall":
                    stall_left = self.rand(0, 2)
            if policy != "tie":
                self.run_gap(cycle, next_at, policy)
            cycle = next_at

        # Take what is left, then count
        self.check(cycle)
        slot_at = max(cycle, self.last_slot_end)
        for _ in range(4):
            self.take_at(slot_at)
            slot_at += self.emax + READ_GUARD
        self.check(slot_at)
        self.emit(f"end {slot_at + 8}")
        self.check_stimulus()

    def check_stimulus(self):
        """Refuse stimulus that leaves a rule unexercised."""
        needed = ("capture_off", "windows_select", "first_showers", "empty", "full", "lost_windows", "vetoed",
                  "coincident", "coincident_sent",
                  "previous_marks", "drops", "tie_drops", "idle_slots", "ties", "boundary", "reset_reads", "reset_drains",
                  "showers_here", "showers_next", "showers_spread")
        if self.windows > 260:
            needed += ("old_triggers", "aliased_marks")
        missing = [name for name in needed if self.stats[name] == 0]
        if missing:
            raise SystemExit(f"gen_vectors: {self.tones} tones: no {', '.join(missing)} in the stimulus")


def main():
    parser = argparse.ArgumentParser(description="Write the stimulus and expected values for tb_event.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=0, help="added to the seed of each build")
    arguments = parser.parse_args()
    os.makedirs(arguments.out, exist_ok=True)
    for tones, (windows, seed) in BUILDS.items():
        bench = Bench(tones, windows, seed + arguments.seed)
        bench.run()
        path = os.path.join(arguments.out, f"event_{tones}.txt")
        with open(path, "w") as handle:
            handle.write(f"build {tones} {bench.emax} {bench.stats['windows']}\n")
            handle.write("\n".join(bench.lines) + "\n")
        summary = ", ".join(f"{value} {name}" for name, value in bench.stats.items())
        print(f"gen_vectors: {tones} tones, {len(bench.lines)} lines: {summary}", flush=True)


if __name__ == "__main__":
    main()
