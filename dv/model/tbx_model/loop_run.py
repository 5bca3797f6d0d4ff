# Tracking loop over the windows of a run
import numpy as np

from . import capture, track
from .control import TRACK_OFF

# Cycles from the first cycle of a drain to the cycle that asks for a pass, beyond T / 2
TRACK_LEAD = 24
# The per-tone region is busy from this many cycles before a drain
REGION_LEAD = 4
# A region access completes within this many cycles of its access phase or of the busy span
REGION_SETTLE = 4
# A drained window is taken by the loop in the first cycle of its drain
TAKE_LAG = 0
COUNTED = ("TRACK_OUTLIERS", "TRACK_REACQUIRES", "TRACK_BOUND_HITS")
CAPTURE_COUNTED = ("CAPTURE_TRIGGERS", "CAPTURE_LOST", "CAPTURE_ABORTED", "CAPTURE_TRUNCATED", "CAPTURE_COINCIDENT")


class LoopRun:
    """Takes every window in start order at the cycles of the datapath chapter: a completed window at its
    drain, an aborted or discarded one when it is handed over. Host writes, cancels and reads of the loop
    are placed on the same cycle axis. Capture takes each drained window between the loop's records and its
    measurement, because its pulse records gate the loop."""

    def __init__(self, model, assumed):
        self.model = model
        self.control = model.control
        self.tones = model.tones
        self.assumed = {request["cycle"] for request in assumed}
        self.loop = track.TrackingLoop(self.tones)
        self.requests = []
        self.events = {name: [] for name in COUNTED + CAPTURE_COUNTED}
        self.changes = []
        self.flight = []
        self.reads = {}
        self.capture = capture.CaptureTones(self.tones)
        self.history = capture.EventHistory()
        self.thresholds = [0] * self.tones
        self.enables = [False] * self.tones
        self.capture_changes = []
        self.completion = {}

    def run(self):
        self._busy_spans()
        self._region_timing(self.control.region_accesses, self.busy)
        self._region_timing(self.control.capture_accesses, self.capture_busy)
        self._check_table_waits()
        for cycle, _, kind, item in self._timeline():
            if kind == "cancel" and self.loop.in_flight:
                self.loop.cancel()
                self.changes.append((cycle, cycle))
                self._flight_ends(cycle)
            elif kind == "write":
                tone, word = item.region
                self.loop.region_write(tone, word, item.data & 0xFFFFFFFF)
            elif kind == "capture_write":
                self._capture_write(item)
            elif kind == "drain":
                self._drain(item)
            elif kind == "discard":
                self._discard(cycle, item)
            elif kind == "read":
                self._read(item)
            elif kind == "capture_read":
                tone, word = item.capture_region
                self.reads[id(item)] = self._capture_word(tone, word)
        self._settle_reads()
        return self

    # Spans in which the per-tone regions are busy
    def _busy_spans(self):
        tones = self.tones
        self.busy = []
        self.capture_busy = []
        for entry in self.model.completed:
            last = entry["request"] + (tones if entry["request"] in self.assumed else 0)
            self.busy.append((entry["drain"] - REGION_LEAD, last))
            self.capture_busy.append((entry["drain"] - REGION_LEAD, entry["request"]))

    def _region_timing(self, accesses, busy):
        """Completion bracket of every region access, and a check that the next transfer waits for it."""
        ordered = self.control.accesses
        following = {id(access): ordered[number + 1] if number + 1 < len(ordered) else None
                     for number, access in enumerate(ordered)}
        for access in accesses:
            first = access.cycle + 1
            low, high = first, first + REGION_SETTLE
            for begin, end in busy:
                if begin <= first <= end:
                    low, high = end + 1, end + 1 + REGION_SETTLE
                    break
            self.completion[id(access)] = (low, high)
            after = following[id(access)]
            if after is not None and after.cycle <= high:
                raise ValueError(f"transfer at cycle {after.cycle} starts while the per-tone access of cycle "
                                 f"{access.cycle} may still wait (up to cycle {high})")

    def _check_table_waits(self):
        """The model does not delay an access to the active bank that meets a tracking pass, so no case may place
        one there."""
        control = self.control
        for change in control.track_changes:
            first, last = change["request"] + 1, change["request"] + self.tones
            for access in control.accesses:
                if not getattr(access, "active_bank", False):
                    continue
                if first <= access.cycle + 1 <= last:
                    raise ValueError(f"table access at cycle {access.cycle} meets the tracking pass of cycle "
                                     f"{change['request']}, which holds the active bank until cycle {last}")

    # Put every event on the cycle axis
    def _timeline(self):
        control = self.control
        model = self.model
        events = [(done + 1, 0, "cancel", None) for done in control.cancels]
        for access in control.region_accesses:
            low, high = self.completion[id(access)]
            if access.write and not access.error:
                events.append((high, 1, "write", access))
            elif not access.write:
                events.append((low, 3, "read", access))
        for access in control.capture_accesses:
            low, high = self.completion[id(access)]
            if access.write and not access.error:
                events.append((high, 1, "capture_write", access))
            elif not access.write:
                events.append((low, 3, "capture_read", access))

        # Hand the windows over in start order
        entries = {id(entry["window"]): entry for entry in model.completed}
        previous = -1
        for window in control.windows:
            if window.kind == "finish" and id(window) in entries:
                entry = entries[id(window)]
                if entry["drain"] <= previous:
                    raise ValueError(f"window at index {window.start} drains before the window ahead of it")
                events.append((entry["drain"], 2, "drain", entry))
                previous = entry["request"]
            elif window.kind in ("abort", "discard"):
                if window.kind == "abort":
                    handed = control.pps.cycle_of(window.end + window.delay)
                else:
                    handed = window.discarded_at
                handed = max(handed, previous + 1)
                events.append((handed, 2, "discard", window))
                previous = handed
            else:
                break
        return sorted(events, key=lambda event: (event[0], event[1]))

    # Take a completed window at its drain
    def _drain(self, entry):
        control = self.control
        window = entry["window"]
        drain, request = entry["drain"], entry["request"]
        tag = window.tag()
        mode = value_at(control.mode_changes, drain, TRACK_OFF)
        settings = value_at(control.loop_settings_changes, drain, track.Settings())
        result = self.loop.take(tag, entry["after_land"])
        pulse = self._capture(entry, result, settings)
        gated = pulse if "loop" in self.model.pulse_gates else None
        result = self.loop.measure(result, entry["i"], entry["q"], entry["saturated"], entry["flags"], tag, mode,
                                   settings, self._held(drain), self._held(request), gated)
        if tag.land and not result.landed:
            raise ValueError(f"window at index {window.start} carries a tracking landing that the loop does not "
                             f"expect")
        entry["offsets"] = np.array(result.offsets, dtype=np.int64)
        entry["retune"] = np.array(result.retune, dtype=bool)
        entry["measured"], entry["decided"] = result.measured, result.decided
        entry["outliers"] = np.array(result.outliers, dtype=bool)
        entry["reacquires"] = np.array(result.reacquires, dtype=bool)
        entry["loop_state"] = [self.loop.state_of(tone) for tone in range(self.tones)]
        for name, marks in zip(COUNTED, (result.outliers, result.reacquires, result.bound_hits)):
            for tone in np.nonzero(marks)[0].tolist():
                self.events[name].append((drain + tone // 2, request))
        if result.request:
            offsets = np.array([self.loop.pass_offset(tone) for tone in range(self.tones)], dtype=np.int64)
            self.requests.append({"cycle": request, "offsets": offsets, "count": self.loop.target,
                                  "window": window.start})
        if result.request or result.landed or result.cleared or result.measured:
            self.changes.append((drain, request))
        if result.landed or result.cleared:
            self._flight_ends(drain + TAKE_LAG + 1)
        if result.request:
            self.flight.append([request + 1, None])

    # Take a drained window through capture, between the records' offsets and the loop's measurement
    def _capture(self, entry, result, loop_settings):
        window = entry["window"]
        drain, request = entry["drain"], entry["request"]
        settings = value_at(self.control.capture_settings_changes, drain, capture.CaptureSettings())
        on = bool(window.capture & 1)
        flags = (entry["flags"] & 7) | (entry["saturated"].astype(np.int64) << 3)
        measurements = [0] * self.tones
        if on:
            measurements = [track.measurement(int(entry["i"][tone]), int(entry["q"][tone]),
                                              self.loop.parameters[tone], loop_settings.scale, result.offsets[tone])
                            for tone in range(self.tones)]
        outcome = self.capture.window(settings, window.sequence, window.first, on, self.thresholds, self.enables,
                                      measurements, flags.tolist(), result.retune)

        # Mark the window before, then take this window's events through the store
        marked = self.history.drained(window.sequence, outcome.triggers, settings.coincidence)
        sent, lost, vetoed = capture.store_events(outcome.events, self.tones, self.history, settings.veto)
        entry["pulse"] = np.array(outcome.pulse, dtype=bool)
        entry["measurements"] = measurements
        entry["capture"] = {"on": on, "select": (window.capture >> 4) & 3, "events": sent, "lost": lost,
                            "vetoed": vetoed, "triggers": outcome.triggers, "truncated": outcome.truncated,
                            "aborted": outcome.aborted, "coincident": marked,
                            "states": [self.capture.state(tone) for tone in range(self.tones)]}
        for name, count, span in (("CAPTURE_TRIGGERS", outcome.triggers, (drain, request)),
                                  ("CAPTURE_TRUNCATED", outcome.truncated, (drain, request)),
                                  ("CAPTURE_LOST", lost, (drain, request)),
                                  ("CAPTURE_ABORTED", outcome.aborted, (drain + 1, drain + 1)),
                                  ("CAPTURE_COINCIDENT", int(marked), (drain, request))):
            self.events[name] += [span] * count
        if on or outcome.cleared:
            self.capture_changes.append((drain, request))
        return outcome.pulse

    def _capture_write(self, access):
        tone, word = access.capture_region
        if word == capture.WORD_THRESHOLD:
            self.thresholds[tone] = access.data & 0xFFFF
        else:
            self.enables[tone] = bool(access.data & 1)

    def _capture_word(self, tone, word):
        if word == capture.WORD_THRESHOLD:
            return self.thresholds[tone]
        if word == capture.WORD_ENABLE:
            return int(self.enables[tone])
        return self.capture.region_word(tone, word)

    def _discard(self, cycle, window):
        cleared, landed = self.loop.discard(window.tag())
        if window.land and not landed:
            raise ValueError(f"discarded window at index {window.start} carries a tracking landing that the loop "
                             f"does not expect")
        if cleared or landed:
            self.changes.append((cycle, cycle))
            self._flight_ends(cycle + 1)

    # Bit 1 of TRACK_STATUS: set from the cycle after a request, clear from the cycle after the take or cancel
    def _flight_ends(self, cycle):
        if self.flight and self.flight[-1][1] is None:
            self.flight[-1][1] = cycle

    def in_flight_at(self, cycle):
        return any(first <= cycle and (last is None or cycle < last) for first, last in self.flight)

    def _held(self, cycle):
        pending = self.control.host_pending
        if cycle < len(pending):
            return bool(pending[cycle])
        return self.control.pending is not None

    # Read the region
    def _read(self, access):
        tone, word = access.region
        self.reads[id(access)] = self.loop.region_read(tone, word)

    def _settle_reads(self):
        """A read is checked only when no take, cancel or landing of the loop can fall between its earliest and
        latest completion."""
        self.certain = {}
        for access in self.control.region_accesses:
            if access.write or id(access) not in self.reads:
                continue
            low, high = self.completion[id(access)]
            self.certain[id(access)] = not any(first <= high and low <= last for first, last in self.changes)
        for access in self.control.capture_accesses:
            if access.write or id(access) not in self.reads:
                continue
            low, high = self.completion[id(access)]
            self.certain[id(access)] = not any(first <= high and low <= last for first, last in self.capture_changes)
        for access in self.control.accesses:
            if access.deferred == "TRACK_STATUS":
                self.reads[id(access)] = int(self.in_flight_at(access.cycle + 1)) << 1
                self.certain[id(access)] = True


def value_at(changes, cycle, default):
    """Value of the last change that completed in a cycle before cycle."""
    value = default
    for done, setting in changes:
        if done < cycle:
            value = setting
    return value


def first_difference(assumed, asked):
    """Position of the first request that differs between the two lists, or None when they agree."""
    for number, (before, after) in enumerate(zip(assumed, asked)):
        if before["cycle"] != after["cycle"] or before["count"] != after["count"] \
                or not np.array_equal(before["offsets"], after["offsets"]):
            return number
    if len(assumed) != len(asked):
        return min(len(assumed), len(asked))
    return None
