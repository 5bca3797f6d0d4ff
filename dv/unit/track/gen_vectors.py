#!/usr/bin/env python3
# Tracking loop unit vectors
import argparse
import copy
import inspect
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from tbx_model import track  # noqa: E402
from tbx_model.track import MODE_HOLD, MODE_OFF, MODE_RUN, Settings, Tag, TrackingLoop  # noqa: E402

BUILDS = {64: (140, 6401), 1024: (64, 1025)}
DIRECTED_WINDOWS = 36
PULSE_WINDOWS = 24
PULSE_SEED = 0x5EED
RAIL_TONES = {1: 32767, 2: -32768}
TRACK_LEAD = 24
PRE_CYCLES = 16
PRE_ACCESS = (-14, -9)
SOON_LEAD = 4
NO_CANCEL = -1000
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
UNIT_ETA = 16384
ETA_KINDS = ("unit_q", "unit_i", "negative_q", "half_q", "random")


# Name of the loop model's per-record pulse flag, if it takes one
PULSE_ARGUMENT = next((name for name in ("pulse", "pulses")
                       if name in inspect.signature(TrackingLoop.drain).parameters), None)


def hex32(value):
    return f"{value & 0xFFFFFFFF:08x}"


def eta_word(re, im):
    return (re & 0xFFFF) | ((im & 0xFFFF) << 16)


def settings_fields(mode, settings):
    return (f"{mode} {settings.scale} {settings.gain} {settings.bound} {settings.outlier_limit} "
            f"{settings.outlier_runs} {settings.step} {settings.hysteresis}")


def tag_fields(tag, after_land, flags):
    return f"{int(tag.track)} {tag.count} {int(tag.land)} {int(tag.clear)} {int(after_land)} {flags}"


class Window:
    """One start in start order, drained or discarded."""

    def __init__(self, tag, discarded=False):
        self.tag = tag
        self.discarded = discarded
        self.flags = 0


class Bench:
    """Stimulus and expected values for one tone count."""

    def __init__(self, tones, windows, seed):
        self.tones = tones
        self.pairs = tones // 2
        self.request_rel = self.pairs + TRACK_LEAD
        self.windows = windows
        self.rng = np.random.default_rng(seed)
        self.pulse_rng = np.random.default_rng(seed + PULSE_SEED)
        self.loop = TrackingLoop(tones)
        self.lines = []
        self.stats = dict.fromkeys(("windows", "discards", "requests", "landings", "clears", "cancels", "outliers",
                                    "reacquires", "bound_hits", "retunes", "reads", "writes", "pass_reads",
                                    "measured", "undecided", "held", "loop_off", "hold_mode", "resets",
                                    "deferred_discards", "status_checks", "pulses", "pulse_outliers",
                                    "pulse_reacquires", "pulse_moves"), 0)
        self.kinds = [str(kind) for kind in self.rng.choice(ETA_KINDS, tones, p=(0.35, 0.15, 0.15, 0.15, 0.2))]
        for tone in RAIL_TONES:
            self.kinds[tone] = "unit_q"
        self.directed_from = windows
        self.pulse_from = windows + DIRECTED_WINDOWS
        self.largest_offset = 0
        self.resonance = self.rng.normal(0, 400, tones)
        self.settings = Settings(scale=4, gain=1, bound=16, outlier_limit=1500, outlier_runs=3, step=2,
                                 hysteresis=32)
        self.restart_sequencer()

    def restart_sequencer(self):
        self.mode = MODE_RUN
        self.loop_on = True
        self.count = 0
        self.land_at = None
        self.host_at = None
        self.host_off = False
        self.on_at = None
        self.hold = False

    def emit(self, text):
        self.lines.append(text)

    # Parameters of every tone
    def eta_for(self, kind):
        rng = self.rng
        if kind == "unit_q":
            return UNIT_ETA, 0
        if kind == "unit_i":
            return 0, UNIT_ETA
        if kind == "negative_q":
            return -UNIT_ETA, 0
        if kind == "half_q":
            return 8192, 0
        return int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768))

    def write(self, tone, word, value):
        self.emit(f"write {tone} {word} {hex32(value)}")
        self.loop.region_write(tone, word, value)
        self.stats["writes"] += 1

    def read(self, tone, word):
        self.emit(f"read {tone} {word} {hex32(self.loop.region_read(tone, word))}")
        self.stats["reads"] += 1

    def load_parameters(self):
        for tone in range(self.tones):
            re, im = self.eta_for(self.kinds[tone])
            self.write(tone, track.WORD_ETA, eta_word(re, im))
            enable = int(self.rng.random() < 0.85)
            self.write(tone, track.WORD_ENABLE, enable | (int(self.rng.integers(0, 1 << 31)) << 1))

    # Settings of a drain
    def random_settings(self):
        rng = self.rng
        draw = rng.random()
        scale = int(rng.choice([0, 2, 4, 7, 10])) if draw < 0.85 else int(rng.integers(11, 32))
        gain = int(rng.choice([0, 1, 2, 3])) if rng.random() < 0.85 else int(rng.integers(4, 16))
        bound = int(rng.choice([2, 4, 8, 16, 64])) if rng.random() < 0.8 else int(rng.choice([0, 1, 1023]))
        limit = int(rng.integers(300, 4000)) if rng.random() < 0.85 else int(rng.choice([0, 1, 32767, 65535]))
        runs = int(rng.choice([1, 2, 3, 4])) if rng.random() < 0.8 else int(rng.choice([0, 255]))
        step = int(rng.choice([1, 2, 3])) if rng.random() < 0.85 else int(rng.integers(4, 256))
        hysteresis = int(rng.integers(0, 80)) if rng.random() < 0.85 else int(rng.choice([0, 255]))
        return Settings(scale, gain, bound, limit, runs, step, hysteresis)

    def junk_settings(self):
        mode = int(self.rng.integers(0, 3))
        return mode, self.random_settings()

    # Record values that give a chosen error through each eta kind
    def record_values(self, errors, scale):
        rng = self.rng
        tones = self.tones
        values_i = np.zeros(tones, dtype=np.int64)
        values_q = np.zeros(tones, dtype=np.int64)
        low = rng.integers(0, 1 << min(scale, 30), tones) if scale else np.zeros(tones, dtype=np.int64)
        for tone in range(tones):
            error = int(errors[tone])
            kind = self.kinds[tone]
            spare = int(rng.integers(INT32_MIN, INT32_MAX + 1)) >> int(rng.integers(0, 32))
            if kind == "unit_q":
                values_i[tone], values_q[tone] = spare, (error << scale) + low[tone]
            elif kind == "unit_i":
                values_i[tone], values_q[tone] = (error << scale) + low[tone], spare
            elif kind == "negative_q":
                values_i[tone], values_q[tone] = spare, (-error << scale) + low[tone]
            elif kind == "half_q":
                values_i[tone], values_q[tone] = spare, ((2 * error) << scale) + low[tone]
            else:
                size = 1 << int(rng.integers(0, 32))
                values_i[tone] = int(rng.integers(-size, size))
                values_q[tone] = int(rng.integers(-size, size))

        # Put some records at the ends of the range
        extreme = rng.random(tones) < 0.02
        values_i[extreme] = rng.choice([INT32_MIN, INT32_MAX], int(extreme.sum()))
        extreme = rng.random(tones) < 0.02
        values_q[extreme] = rng.choice([INT32_MIN, INT32_MAX], int(extreme.sum()))
        return np.clip(values_i, INT32_MIN, INT32_MAX), np.clip(values_q, INT32_MIN, INT32_MAX)

    def offsets_in_force(self, tag):
        loop = self.loop
        landing = loop.in_flight and tag.count == loop.target
        if not tag.track:
            return [0] * self.tones
        return [loop.state_of(tone)[1] if landing else loop.state_of(tone)[0] for tone in range(self.tones)]

    def errors_for(self, tag, settings):
        rng = self.rng
        self.resonance += rng.normal(0, 25, self.tones)
        jumps = rng.random(self.tones) < 0.03
        self.resonance[jumps] += rng.choice([-1, 1], int(jumps.sum())) * rng.uniform(300, 1500, int(jumps.sum()))
        self.resonance = np.clip(self.resonance, -256 * 40, 256 * 40)
        offsets = np.array(self.offsets_in_force(tag))
        errors = np.round(self.resonance - 256 * offsets + rng.normal(0, 15, self.tones)).astype(np.int64)

        # Add outliers near and past the limit
        spikes = rng.random(self.tones) < 0.06
        size = settings.outlier_limit + rng.integers(-3, 3000, self.tones)
        errors[spikes] = (rng.choice([-1, 1], self.tones) * size)[spikes]
        edge = rng.random(self.tones) < 0.02
        at_limit = rng.choice([-1, 1], self.tones) * (settings.outlier_limit + rng.integers(0, 2, self.tones))
        errors[edge] = at_limit[edge]
        return np.clip(errors, -32768, 32767)

    # Tags of the next start from the sequencer's point of view
    def next_tag(self, number):
        rng = self.rng
        land = self.land_at == number and self.loop.in_flight and not self.loop.cancelled
        if self.land_at == number:
            self.land_at = None
        if land:
            self.count = (self.count + 1) % 16
        clear = self.host_at == number
        if clear:
            self.host_at = None
            self.hold = False
            if self.host_off:
                self.loop_on = False
                self.host_off = False
        if self.on_at == number:
            self.loop_on = True
            self.on_at = None
        tag = Tag(track=self.loop_on, count=self.count, land=land, clear=clear)

        # Disturb the tags now and then, beyond what a sequencer gives
        if rng.random() < 0.06 and number < self.directed_from:
            tag = Tag(track=bool(rng.random() < 0.8), count=int(rng.integers(0, 16)), land=bool(rng.random() < 0.3),
                      clear=bool(rng.random() < 0.15))
        return Window(tag, discarded=bool(rng.random() < 0.1) and 1 < number < self.directed_from)

    # Drained window
    def drained(self, number, window, following, plain=False):
        rng = self.rng
        loop = self.loop
        tones = self.tones
        after_land = following.tag.land and rng.random() < 0.95
        if rng.random() < 0.03:
            after_land = not after_land
        tag = window.tag
        flags = window.flags
        if rng.random() < 0.1:
            flags |= int(rng.integers(1, 8))
        saturated = rng.random(tones) < 0.02
        settings = self.random_settings() if rng.random() < 0.3 else self.settings
        directed = self.directed_from <= number < self.pulse_from and not plain
        pulsed = number >= self.pulse_from and not plain
        if number >= self.windows // 5 and not self.stats["reacquires"]:
            settings = Settings(settings.scale, settings.gain, settings.bound, settings.outlier_limit, 1,
                                settings.step, settings.hysteresis)
        self.settings = settings
        junk_mode, junk = self.junk_settings()
        lead = int(rng.integers(0, 4))
        # Drive two tones to the rails of the offset and the estimate near the end
        if directed:
            settings = Settings(scale=settings.scale % 8, gain=0, bound=1023, outlier_limit=65535, outlier_runs=0,
                                step=255, hysteresis=0)
            after_land = following.tag.land
            flags = window.flags
            for tone in RAIL_TONES:
                saturated[tone] = False
        if pulsed:
            settings = Settings(settings.scale, settings.gain, settings.bound, settings.outlier_limit,
                                int(rng.choice([1, 2])), settings.step, settings.hysteresis)
        errors = self.errors_for(tag, settings)
        values_i, values_q = self.record_values(errors, settings.scale)
        if directed:
            for tone, error in RAIL_TONES.items():
                values_i[tone], values_q[tone] = 0, min(max(error << settings.scale, INT32_MIN), INT32_MAX)

        # Place a commit around the drain
        # A cancel before t_r holds the request, and one after it cancels the pass.
        cancel_rel = None
        forced = number >= self.windows // 3 and not self.stats["held"]
        if not plain and not directed and self.host_at is None and number + 2 < self.windows and \
                (rng.random() < 0.1 or forced):
            cancel_rel = int(rng.choice([-PRE_CYCLES + 2, -2, 0, 5, self.request_rel - 1, self.request_rel]))
            if forced:
                cancel_rel = -2
            self.host_at = number + 2 + int(rng.integers(0, 2))
            self.host_off = self.loop_on and rng.random() < 0.4
        cancelled_before = cancel_rel is not None and cancel_rel < self.request_rel
        hold_drain = self.hold or (cancelled_before and cancel_rel < 0)
        hold_request = self.hold or cancelled_before
        hold_mid = hold_request
        if rng.random() < 0.08 and not directed:
            hold_drain = bool(rng.random() < 0.5)
        if rng.random() < 0.08 and not directed:
            hold_mid = bool(rng.random() < 0.5)
            hold_request = bool(rng.random() < 0.5) or cancel_rel == self.request_rel - 1
        if not plain and not directed and number >= self.windows // 2 and not self.stats["hold_mode"]:
            self.mode = MODE_HOLD
        mode = self.mode

        # Access the region before the drain
        accesses = []
        pre = None
        if not plain and rng.random() < 0.25:
            tone = int(rng.integers(0, tones))
            if rng.random() < 0.5:
                re, im = self.eta_for(self.kinds[tone])
                pre = (int(rng.choice(PRE_ACCESS)), 1, tone, track.WORD_ETA, eta_word(re, im))
                loop.region_write(tone, track.WORD_ETA, eta_word(re, im))
                self.stats["writes"] += 1
            else:
                word = int(rng.integers(0, 4))
                pre = (int(rng.choice(PRE_ACCESS)), 0, tone, word, loop.region_read(tone, word))
                self.stats["reads"] += 1
            accesses.append(pre)

        # Cancel before the request
        if cancelled_before:
            loop.cancel()

        # Mark pulse records, which the loop neither uses nor counts
        arguments = (flags, tag, after_land, mode, settings, hold_drain, hold_request)
        pulse = self.pulse_records(values_i, values_q, saturated, arguments, pulsed)
        result = self.drain_model(values_i, values_q, saturated, pulse, arguments)

        # Measure every record as capture sees it, 256 p + e with p the offset in force
        measures = self.measures(values_i, values_q, result.offsets, settings.scale)

        # A cancel at t_r acts after the request, and one during the pass abandons it
        if cancel_rel == self.request_rel and result.request and rng.random() < 0.5:
            cancel_rel = self.request_rel + int(rng.integers(3, tones // 2))
        if cancel_rel is not None and cancel_rel >= self.request_rel:
            loop.cancel()
        if cancel_rel is not None:
            self.stats["cancels"] += 1

        # Land or drop the tracking change
        if result.request:
            self.land_at = number + 2 + int(rng.random() < 0.2 and not directed)
            self.stats["requests"] += 1
        if cancel_rel is not None and self.land_at is not None and self.land_at > number + 1:
            self.land_at = None

        # Hand over a discard in the cycle after t_r
        deferred = None
        busy_rel = self.request_rel + (tones if result.request else 0)
        post_count = 0 if plain else int(rng.choice([0, 0, 1, 2, 3]))
        if not plain and not directed and rng.random() < 0.12:
            deferred = self.discard_tag(harmless=post_count > 0 or result.request)
            self.loop.discard(deferred)
            self.stats["deferred_discards"] += 1

        # Add accesses that wait for the busy span, in the order the testbench makes them
        times = []
        for _ in range(post_count):
            rel = int(rng.integers(-SOON_LEAD, busy_rel + 8))
            if rng.random() < 0.3:
                rel = int(rng.choice([-SOON_LEAD, 1 - SOON_LEAD, self.request_rel, busy_rel - 1, busy_rel]))
            times.append(rel)
        for rel in sorted(times):
            tone = int(rng.integers(0, tones))
            if rng.random() < 0.2:
                word = int(rng.integers(0, 2))
                value = eta_word(*self.eta_for(self.kinds[tone])) if word == 0 else int(rng.random() < 0.85)
                loop.region_write(tone, word, value)
                accesses.append((rel, 1, tone, word, value))
                self.stats["writes"] += 1
            else:
                word = int(rng.choice([2, 2, 3, 3, 0, 1]))
                accesses.append((rel, 0, tone, word, loop.region_read(tone, word)))
                self.stats["reads"] += 1

        self.count_result(result, mode)
        self.largest_offset = max([self.largest_offset] + [abs(loop.state_of(tone)[0]) for tone in range(tones)])
        self.hold = self.host_at is not None
        return {"tag": tag, "after_land": after_land, "flags": flags, "lead": lead, "mode": mode,
                "settings": settings, "junk": (junk_mode, junk),
                "holds": (hold_drain, hold_mid, hold_request, self.hold),
                "cancel": NO_CANCEL if cancel_rel is None else cancel_rel, "deferred": deferred, "result": result,
                "values": (values_i, values_q), "saturated": saturated, "pulse": pulse, "measures": measures,
                "accesses": accesses,
                "decided": [loop.pass_offset(tone) for tone in range(tones)]}

    def measures(self, values_i, values_q, offsets, scale):
        return [track.measurement(int(values_i[tone]), int(values_q[tone]), self.loop.parameters[tone], scale,
                                  offsets[tone]) for tone in range(self.tones)]

    def drain_model(self, values_i, values_q, saturated, pulse, arguments, loop=None):
        """Drain one window through the model. Without a pulse flag of its own the model takes a pulse
        record as a saturated one, which is neither usable nor an outlier either."""
        loop = self.loop if loop is None else loop
        if PULSE_ARGUMENT is not None:
            return loop.drain(values_i, values_q, saturated, *arguments, **{PULSE_ARGUMENT: list(pulse)})
        return loop.drain(values_i, values_q, saturated | pulse, *arguments)

    def pulse_records(self, values_i, values_q, saturated, arguments, pulsed):
        """Pulse bits of a window. The pulse windows put them on records that would otherwise be
        outliers, re-acquisitions or moves. Other windows carry a few only when the model takes them."""
        rng = self.pulse_rng
        tones = self.tones
        if not pulsed:
            if PULSE_ARGUMENT is None:
                return np.zeros(tones, dtype=bool)
            return rng.random(tones) < 0.03

        # Find the records that matter from a run without pulses
        probe = copy.deepcopy(self.loop)
        outcome = self.drain_model(values_i, values_q, saturated, np.zeros(tones, dtype=bool), arguments, probe)
        moves = [probe.pass_offset(tone) != probe.state_of(tone)[0] for tone in range(tones)]
        pulse = rng.random(tones) < 0.03
        for tone in range(tones):
            if (outcome.outliers[tone] or outcome.reacquires[tone] or moves[tone]) and rng.random() < 0.6:
                pulse[tone] = True
        stats = self.stats
        stats["pulse_outliers"] += int(sum(bool(pulse[tone] and outcome.outliers[tone]) for tone in range(tones)))
        stats["pulse_reacquires"] += int(sum(bool(pulse[tone] and outcome.reacquires[tone]) for tone in range(tones)))
        stats["pulse_moves"] += int(sum(bool(pulse[tone] and moves[tone]) for tone in range(tones)))
        return pulse

    def discard_tag(self, harmless):
        rng = self.rng
        loop = self.loop
        tag = Tag(track=bool(rng.random() < 0.8), count=int(rng.integers(0, 16)), land=bool(rng.random() < 0.3),
                  clear=bool(rng.random() < 0.2) and not harmless)
        if not harmless and loop.in_flight and rng.random() < 0.5:
            tag = Tag(track=True, count=loop.target, land=True, clear=False)
        if harmless and loop.in_flight and tag.count == loop.target:
            tag = Tag(track=tag.track, count=(tag.count + 1) % 16, land=tag.land, clear=False)
        return tag

    def count_result(self, result, mode):
        stats = self.stats
        stats["outliers"] += sum(result.outliers)
        stats["reacquires"] += sum(result.reacquires)
        stats["bound_hits"] += sum(result.bound_hits)
        stats["retunes"] += sum(result.retune)
        stats["landings"] += int(result.landed)
        stats["clears"] += int(result.cleared)
        stats["measured"] += int(result.measured)
        stats["undecided"] += int(result.measured and not result.decided)
        stats["hold_mode"] += int(mode == MODE_HOLD)

    def emit_window(self, entry, reset_at=-1, reset_length=0):
        tones = self.tones
        result = entry["result"]
        junk_mode, junk = entry["junk"]
        holds = entry["holds"]
        deferred = entry["deferred"]
        self.emit(f"window {tag_fields(entry['tag'], entry['after_land'], entry['flags'])} {entry['lead']} "
                  f"{reset_at} {reset_length}")
        self.emit(f"settings {settings_fields(entry['mode'], entry['settings'])} {settings_fields(junk_mode, junk)}")
        if deferred is None:
            discard = "0 0 0 0 0 0 0"
        else:
            discard = f"1 {tag_fields(deferred, False, int(self.rng.integers(0, 8)))}"
        self.emit(f"timeline {' '.join(str(int(value)) for value in holds)} {entry['cancel']} {discard}")
        self.emit(f"expect {int(result.request)} {sum(result.outliers)} {sum(result.reacquires)} "
                  f"{sum(result.bound_hits)} {len(entry['accesses'])}")
        values_i, values_q = entry["values"]
        for tone in range(tones):
            self.emit(f"{values_i[tone]} {values_q[tone]} {int(entry['saturated'][tone])} {result.offsets[tone]} "
                      f"{int(result.retune[tone])} {entry['decided'][tone]} {int(entry['pulse'][tone])} "
                      f"{entry['measures'][tone]}")
        self.stats["pulses"] += int(np.sum(entry["pulse"]))
        for rel, write, tone, word, value in entry["accesses"]:
            self.emit(f"{rel} {write} {tone} {word} {hex32(value)}")
        if result.request:
            self.stats["pass_reads"] += tones

    # Gap after a window: reads of the loop state and the odd host event
    def gap(self, number):
        rng = self.rng
        loop = self.loop
        tones = self.tones
        if tones <= 64:
            chosen = range(tones)
        else:
            chosen = sorted(set(int(tone) for tone in rng.integers(0, tones, 24)))
        for tone in chosen:
            self.read(tone, track.WORD_OFFSET)
            self.read(tone, track.WORD_ESTIMATE)
        for _ in range(int(rng.integers(0, 3))):
            tone = int(rng.integers(0, tones))
            self.read(tone, int(rng.integers(0, 2)))
        if not loop.cancelled:
            self.emit(f"status {int(loop.in_flight)}")
            self.stats["status_checks"] += 1

        # Rewrite a few parameters
        if rng.random() < 0.15 and number + 1 < self.directed_from:
            for tone in rng.integers(0, tones, 3):
                tone = int(tone)
                if rng.random() < 0.5:
                    self.write(tone, track.WORD_ETA, eta_word(*self.eta_for(self.kinds[tone])))
                else:
                    self.write(tone, track.WORD_ENABLE, int(rng.random() < 0.7))
                self.read(tone, track.WORD_ETA)
                self.read(tone, track.WORD_ENABLE)

        # Cancel between windows, then read the decided offsets again
        forced = number >= self.windows // 2 - 4 and not self.stats["loop_off"] and self.loop_on
        directed = number + 1 >= self.directed_from
        if self.host_at is None and number + 2 < self.windows and not directed and (rng.random() < 0.05 or forced):
            self.emit("cancel")
            loop.cancel()
            self.stats["cancels"] += 1
            self.host_at = number + 2
            self.host_off = self.loop_on and (rng.random() < 0.4 or forced)
            self.hold = True
            if self.land_at is not None and self.land_at > number + 1:
                self.land_at = None
            for tone in rng.integers(0, tones, 4):
                self.read(int(tone), track.WORD_OFFSET)
            self.emit("hold 1")

        # Choose the mode of later drains
        if directed:
            self.mode = MODE_RUN
            if not self.loop_on and self.on_at is None and self.host_at is None:
                self.on_at = number + 2
        elif self.loop_on and not self.host_off:
            if self.mode == MODE_HOLD and rng.random() < 0.4:
                self.mode = MODE_RUN
            elif self.mode == MODE_RUN and (rng.random() < 0.06 or (number >= self.windows // 4
                                                                    and not self.stats["hold_mode"])):
                self.mode = MODE_HOLD
        if self.host_off:
            self.mode = MODE_OFF
        elif self.mode == MODE_OFF and self.loop_on:
            self.mode = MODE_RUN
        if not self.loop_on and self.on_at is None and self.host_at is None and rng.random() < 0.3:
            self.mode = MODE_RUN
            self.on_at = number + 2
        self.emit(f"idle {int(rng.integers(1, 6))}")

    def discard_now(self, window):
        tag = window.tag
        flags = int(self.rng.integers(0, 8))
        self.emit(f"discard {tag_fields(tag, False, flags)}")
        result = self.loop.discard(tag)
        self.stats["discards"] += 1
        self.stats["landings"] += int(result[1])
        self.stats["clears"] += int(result[0])
        for tone in self.rng.integers(0, self.tones, 2):
            self.read(int(tone), track.WORD_OFFSET)

    def run(self):
        rng = self.rng
        self.emit(f"build {self.tones} {self.windows + DIRECTED_WINDOWS + PULSE_WINDOWS}")
        for tone in (0, self.tones - 1):
            for word in range(4):
                self.read(tone, word)
        self.emit("status 0")
        self.load_parameters()
        self.emit("hold 0")
        reset_window = int(0.6 * self.windows)

        upcoming = self.next_tag(0)
        previous_track = upcoming.tag.track
        number = 0
        while number < self.windows + DIRECTED_WINDOWS + PULSE_WINDOWS:
            if number == self.directed_from:
                self.start_rails()
                upcoming = self.next_tag(number)
            if number == self.pulse_from:
                self.start_pulses()
                upcoming = self.next_tag(number)
            window = upcoming
            upcoming = self.next_tag(number + 1)

            # Flag the last window of an epoch and the first of the next
            if upcoming.tag.clear or upcoming.tag.track != window.tag.track:
                window.flags |= 4
            if window.tag.track != previous_track:
                window.flags |= 4
            previous_track = window.tag.track
            if number >= reset_window and not self.stats["resets"]:
                window.discarded = False
            if window.discarded:
                self.discard_now(window)
                number += 1
                continue

            if number >= reset_window and not self.stats["resets"]:
                self.reset_in(window, upcoming, number)
                upcoming = self.next_tag(number + 1)
                number += 1
                continue

            entry = self.drained(number, window, upcoming)
            self.emit_window(entry)
            self.stats["windows"] += 1
            self.stats["held"] += int(entry["holds"][0])
            self.stats["loop_off"] += int(not entry["tag"].track)
            self.gap(number)
            number += 1
        self.emit("end")
        self.check_stimulus()

    def restart_loop(self):
        """Clear the loop with a discarded host landing and let the next windows run undisturbed."""
        self.mode = MODE_RUN
        self.loop_on = True
        self.land_at = None
        self.host_at = None
        self.host_off = False
        self.on_at = None
        self.hold = False
        self.emit("hold 0")
        self.discard_now(Window(Tag(track=True, count=self.count, clear=True)))

    def start_rails(self):
        """Run two tones alone until they reach the rails."""
        self.restart_loop()
        for tone in range(self.tones):
            self.write(tone, track.WORD_ENABLE, int(tone in RAIL_TONES))

    def start_pulses(self):
        """Enable most tones again for the pulse windows."""
        self.restart_loop()
        for tone in range(self.tones):
            self.write(tone, track.WORD_ENABLE, int(self.rng.random() < 0.9))

    def reset_in(self, window, upcoming, number):
        """Drain a window, reset in the middle of it, and access the region in the first cycle after."""
        entry = self.drained(number, window, upcoming, plain=True)
        reset_at = int(self.rng.integers(2, self.pairs - 1))
        self.emit_window(entry, reset_at=reset_at, reset_length=int(self.rng.integers(2, 7)))
        self.stats["resets"] += 1
        self.loop.reset()
        self.restart_sequencer()
        self.read(0, track.WORD_ETA)
        self.read(self.tones - 1, track.WORD_OFFSET)
        self.read(1, track.WORD_ESTIMATE)
        self.emit("status 0")
        self.emit("hold 0")
        self.load_parameters()

    def check_stimulus(self):
        """Refuse stimulus that leaves a rule unexercised."""
        needed = ("requests", "landings", "clears", "cancels", "outliers", "reacquires", "bound_hits", "retunes",
                  "discards", "deferred_discards", "undecided", "held", "loop_off", "hold_mode", "resets", "pulses",
                  "pulse_outliers", "pulse_reacquires", "pulse_moves")
        missing = [name for name in needed if self.stats[name] == 0]
        if self.largest_offset < 1023:
            missing.append(f"offset at the rail (largest {self.largest_offset})")
        if missing:
            raise SystemExit(f"gen_vectors: {self.tones} tones: no {', '.join(missing)} in the stimulus")


def main():
    parser = argparse.ArgumentParser(description="Write the commands and expected values for tb_track.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=0, help="added to the seed of each build")
    arguments = parser.parse_args()
    os.makedirs(arguments.out, exist_ok=True)
    for tones, (windows, seed) in BUILDS.items():
        bench = Bench(tones, windows, seed + arguments.seed)
        bench.run()
        path = os.path.join(arguments.out, f"track_{tones}.txt")
        with open(path, "w") as handle:
            handle.write("\n".join(bench.lines) + "\n")
        summary = ", ".join(f"{value} {name}" for name, value in bench.stats.items())
        print(f"gen_vectors: {tones} tones, {len(bench.lines)} lines: {summary}", flush=True)


if __name__ == "__main__":
    main()
