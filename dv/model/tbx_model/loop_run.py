# Tracking loop over the windows of a run
import numpy as np

from . import track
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


class LoopRun:
    """Takes every window in start order at the cycles of the datapath chapter: a completed window at its
    drain, an aborted or discarded one when it is handed over. Host writes, cancels and reads of the loop
    are placed on the same cycle axis."""

    def __init__(self, model, assumed):
        self.model = model
        self.control = model.control
        self.tones = model.tones
        self.assumed = {request["cycle"] for request in assumed}
        self.loop = track.TrackingLoop(self.tones)
        self.requests = []
        self.events = {name: [] for name in COUNTED}
        self.changes = []
        self.flight = []
        self.reads = {}

    def run(self):
        self._busy_spans()
        self._region_timing()
        self._check_table_waits()
        for cycle, _, kind, item in self._timeline():
            if kind == "cancel" and self.loop.in_flight:
                self.loop.cancel()
                self.changes.append((cycle, cycle))
                self._flight_ends(cycle)
            elif kind == "write":
                tone, word = item.region
                self.loop.region_write(tone, word, item.data & 0xFFFFFFFF)
            elif kind == "drain":
                self._drain(item)
            elif kind == "discard":
                self._discard(cycle, item)
            elif kind == "read":
                self._read(item)
        self._settle_reads()
        return self

    # Spans in which the per-tone region is busy
    def _busy_spans(self):
        tones = self.tones
        self.busy = []
        for entry in self.model.completed:
            last = entry["request"] + (tones if entry["request"] in self.assumed else 0)
            self.busy.append((entry["drain"] - REGION_LEAD, last))

    def _region_timing(self):
        """Completion bracket of every region access, and a check that the next transfer waits for it."""
        ordered = self.control.accesses
        following = {id(access): ordered[number + 1] if number + 1 < len(ordered) else None
                     for number, access in enumerate(ordered)}
        self.completion = {}
        for access in self.control.region_accesses:
            first = access.cycle + 1
            low, high = first, first + REGION_SETTLE
            for begin, end in self.busy:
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
        result = self.loop.drain(entry["i"], entry["q"], entry["saturated"], entry["flags"], tag, entry["after_land"],
                                 mode, settings, self._held(drain), self._held(request))
        if tag.land and not result.landed:
            raise ValueError(f"window at index {window.start} carries a tracking landing that the loop does not "
                             f"expect")
        entry["offsets"] = np.array(result.offsets, dtype=np.int64)
        entry["retune"] = np.array(result.retune, dtype=bool)
        entry["measured"], entry["decided"] = result.measured, result.decided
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
