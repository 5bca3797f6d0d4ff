# PPS pulses and alignment
import numpy as np


def _number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


# Expand the case's pulse description
def expand_pulses(spec, seed=1):
    """Sorted list of (cycle, width) from the case's "pps" object. Pulses may be listed one by one in
    "pulses" ({"cycle", "width"} or [cycle, width]) and as a "train" with "first", "period", "count",
    "width", "jitter" (largest offset in cycles, drawn uniformly), "missing" (pulse numbers left out) and
    "runts" (pulse number to width)."""
    if not spec:
        return []
    pulses = []
    for entry in spec.get("pulses", []):
        if isinstance(entry, dict):
            pulses.append((_number(entry["cycle"]), _number(entry.get("width", 1))))
        else:
            pulses.append((_number(entry[0]), _number(entry[1])))

    train = spec.get("train")
    if train:
        rng = np.random.default_rng(seed + 31337)
        first = _number(train["first"])
        period = _number(train["period"])
        width = _number(train.get("width", 1))
        jitter = _number(train.get("jitter", 0))
        missing = {_number(k) for k in train.get("missing", [])}
        runts = {_number(k): _number(v) for k, v in train.get("runts", {}).items()}
        for k in range(_number(train["count"])):
            offset = int(rng.integers(-jitter, jitter + 1)) if jitter else 0
            if k in missing:
                continue
            pulses.append((first + k * period + offset, runts.get(k, width)))

    pulses = sorted(pulses)
    for (cycle, width), (next_cycle, _) in zip(pulses, pulses[1:]):
        if cycle + width >= next_cycle:
            raise ValueError(f"PPS pulse at cycle {cycle} runs into the one at {next_cycle}")
    for cycle, width in pulses:
        if cycle < 0 or width < 1:
            raise ValueError(f"PPS pulse at cycle {cycle} with width {width} cannot be driven")
    return pulses


def pps_level(pulses, cycles):
    """Port level for cycles 0 to cycles - 1."""
    level = np.zeros(cycles, dtype=bool)
    for cycle, width in pulses:
        level[max(cycle, 0):min(cycle + width, cycles)] = True
    return level


PPS_REGISTERS = {
    "PPS_CONTROL": 0x180, "PPS_CONFIG": 0x184, "PPS_WIDTH": 0x188, "PPS_PERIOD": 0x18C, "PPS_TOLERANCE": 0x190,
    "PPS_LOAD_LO": 0x194, "PPS_LOAD_HI": 0x198, "PPS_STATUS": 0x19C, "PPS_CAPTURE_LO": 0x1A0,
    "PPS_CAPTURE_HI": 0x1A4, "PPS_PULSES": 0x1A8, "PPS_RUNTS": 0x1AC, "PPS_OUTSIDE": 0x1B0, "PPS_MISSES": 0x1B4,
    "PPS_REACQUIRES": 0x1B8,
}
PPS_NAMES = {address: name for name, address in PPS_REGISTERS.items()}
PPS_PAGE = range(0x180, 0x200)
PPS_COUNTERS = ("PPS_PULSES", "PPS_RUNTS", "PPS_OUTSIDE", "PPS_MISSES", "PPS_REACQUIRES")
PPS_READ_ONLY = ("PPS_STATUS", "PPS_CAPTURE_LO", "PPS_CAPTURE_HI")
CONFIG_RESET = 0x300
WIDTH_RESET = 16
PERIOD_RESET = 1_800_000_000
TOLERANCE_RESET = 1800

# Cycles from the deciding cycle to the load, and channel samples from the load to the first window
LOAD_LATENCY = 4
START_LATENCY = 64
# Cycles from the start pulse's first cycle to the load, beyond W
PULSE_TO_LOAD = 3
# Channel samples from the load in which the DAC port drives zero and no clip event is counted
TRANSIENT = 64
# Channel samples after reset in which no clip event is counted
RESET_QUIET = 64
# Channel samples from a clip event's index to the one it is counted in, in that one's second cycle
CLIP_COUNT_LAG = {"csum": 9, "synth": 17}
# Demodulator indices after the load whose sideband is ignored, beyond D
SIDEBAND_QUIET = 32
FLAG_SETTLE = 36
# Reads this close to an event or a clear are left unchecked
EVENT_GUARD = 3


class Segment:
    """Generator indices from first on, whose first cycles are 2g + phase and whose counter index is g + offset."""

    def __init__(self, first, phase, offset, load_cycle, load_value):
        self.first = first
        self.phase = phase
        self.offset = offset
        self.load_cycle = load_cycle
        self.load_value = load_value


class Pps:
    def __init__(self, control, pulses=()):
        self.control = control
        self.pulses = list(pulses)
        last = max((cycle + width for cycle, width in self.pulses), default=0)
        self.port = pps_level(self.pulses, last + 2)
        self.segments = [Segment(0, 0, 0, 0, 0)]

        # Reset register state
        self.config = CONFIG_RESET
        self.width = WIDTH_RESET
        self.period = PERIOD_RESET
        self.tolerance = TOLERANCE_RESET
        self.load = 0
        self.enabled_from = None
        self.capture = 0
        self.capture_high = 0

        # Reset qualifier and arm
        self.locked = False
        self.expected = 0
        self.misses = 0
        self.measuring = None
        self.armed = False
        self.arm_cycle = -1
        self.take = None
        self.loads = []
        self.events = {name: [] for name in PPS_COUNTERS}
        self.clears = {name: [] for name in PPS_COUNTERS}
        self.state_changes = []
        self.discards = []

    # Map cycles, counter values and generator indices
    def segment_of_index(self, g):
        for segment in reversed(self.segments):
            if g >= segment.first:
                return segment
        return self.segments[0]

    def cycle_of(self, g):
        return 2 * g + self.segment_of_index(g).phase

    def index_of(self, cycle):
        for segment in reversed(self.segments):
            if cycle >= 2 * segment.first + segment.phase:
                return (cycle - segment.phase) // 2
        return cycle // 2

    def counter(self, cycle):
        for segment in reversed(self.segments):
            if cycle >= segment.load_cycle and segment.first > 0:
                return segment.load_value + 4 * (cycle - segment.load_cycle)
        return 4 * cycle

    def offset_at(self, g):
        return self.segment_of_index(g).offset

    def offsets(self, indices):
        values = np.zeros(indices, dtype=np.int64)
        for segment in self.segments:
            values[min(segment.first, indices):] = segment.offset
        return values

    def to_index_axis(self, *arrays):
        """Move converter-sample arrays, indexed by 4 x cycle + lane, onto the generator-index axis."""
        if all(segment.phase == 0 for segment in self.segments):
            return arrays
        samples = len(arrays[0])
        shift = np.repeat(self.offsets_phase(samples // 8), 8)
        source = np.clip(np.arange(samples) + 4 * shift, 0, samples - 1)
        return tuple(array[source] for array in arrays)

    def offsets_phase(self, indices):
        values = np.zeros(indices, dtype=np.int64)
        for segment in self.segments:
            values[min(segment.first, indices):] = segment.phase
        return values

    def phase_of_cycle(self, cycles):
        """Phase in force in each cycle: that of the last segment loaded at or before it."""
        cycles = np.asarray(cycles)
        values = np.zeros(cycles.shape, dtype=np.int64)
        for segment in self.segments[1:]:
            values[cycles >= segment.load_cycle] = segment.phase
        return values

    def to_cycle_axis(self, *arrays):
        """Move arrays on the generator-index axis onto converter samples, indexed by 4 x cycle + lane. A
        channel sample shortened by a load keeps only its first cycle."""
        if all(segment.phase == 0 for segment in self.segments):
            return arrays
        samples = len(arrays[0])
        shift = self.phase_of_cycle(np.arange(samples) // 4)
        source = np.clip(np.arange(samples) - 4 * shift, 0, samples - 1)
        return tuple(array[source] for array in arrays)

    def cycle_of_group(self, groups):
        """Cycle of each half channel sample (4 converter samples) of the generator-index axis. The second
        half of a shortened channel sample lands on the load cycle."""
        groups = np.asarray(groups, dtype=np.int64)
        return groups + self.offsets_phase(int(groups.max(initial=0)) // 2 + 1)[groups // 2]

    def transient_indices(self):
        """Generator indices from each load until channel sample m0 + 64."""
        return [(load["first"], load["first"] + TRANSIENT) for load in self.loads]

    def clip_count_cycle(self, g, kind):
        """Counting cycle of a clip event of index g: the second cycle of channel sample g + lag on the scale
        of g. None when a load shortens that channel sample to one cycle."""
        segment = self.segment_of_index(g)
        target = g + CLIP_COUNT_LAG[kind]
        for load in self.loads:
            if load["first"] > g and target == load["first"] - 1 and load["cycle"] == 2 * target + segment.phase + 1:
                return None
        return 2 * target + segment.phase + 1

    def clip_counted(self, cycle):
        if cycle is None or cycle < 2 * RESET_QUIET:
            return False
        return not any(load["cycle"] <= cycle < self.cycle_of(load["first"] + TRANSIENT) for load in self.loads)

    def clip_events(self, marks, kind):
        """Counting cycles of the clip events that are counted, and the indices of those that are not."""
        counted = []
        dropped = []
        for g in np.nonzero(marks)[0].tolist():
            cycle = self.clip_count_cycle(g, kind)
            if self.clip_counted(cycle):
                counted.append(cycle)
            else:
                dropped.append(g)
        return counted, dropped

    def cycles_of(self, g):
        return range(self.cycle_of(g), self.cycle_of(g + 1))

    def level(self, cycle):
        return 0 <= cycle < len(self.port) and bool(self.port[cycle])

    def enabled(self, cycle):
        return self.enabled_from is not None and cycle >= self.enabled_from

    # Step the qualifier through one cycle
    def step(self, t):
        now = self.counter(t)
        p = self.level(t - 1)
        before = self.level(t - 2)

        # Put the start pulse on the new scale at a load
        for segment in self.segments[1:]:
            if segment.load_cycle == t:
                self.expected = self.start_pulse_time(segment.load_value) + self.period
                if self.measuring is not None and self.measuring["first"] < t:
                    self.measuring = None

        if not self.enabled(t):
            if self.locked:
                self.state_changes.append(t)
            self.measuring = None
            self.locked = False
            self.misses = 0
            return

        # Begin a pulse on a rising edge
        if p and not before and self.measuring is None:
            inside = self.locked and abs(now - self.expected) <= self.tolerance
            self.measuring = {"first": t, "time": now, "inside": inside}

        # Drop a runt, or decide at the full width
        decided = None
        if self.measuring is not None:
            if not p:
                self.events["PPS_RUNTS"].append(t)
                self.measuring = None
            elif t == self.measuring["first"] + max(self.width, 1) - 1:
                decided = self.measuring
                self.measuring = None

        # Count a missing pulse past the window
        if self.locked and now > self.expected + self.tolerance:
            spared = (decided is not None and decided["inside"]) or (
                self.measuring is not None and self.measuring["inside"] and p)
            if not spared:
                self.events["PPS_MISSES"].append(t)
                self.expected += self.period
                self.misses += 1
                limit = (self.config >> 8) & 0xFF
                if limit and self.misses >= limit:
                    self.locked = False
                    self.events["PPS_REACQUIRES"].append(t)
                    self.state_changes.append(t)

        if decided is None:
            return
        if self.locked and not decided["inside"]:
            self.events["PPS_OUTSIDE"].append(t)
            return

        # Qualify the pulse
        self.events["PPS_PULSES"].append(t)
        self.state_changes.append(t)
        self.locked = True
        self.misses = 0
        self.capture = decided["time"]
        self.expected = decided["time"] + self.period
        if self.armed and self.arm_cycle < t:
            self._take(t)

    def start_pulse_time(self, load_value):
        """P0, the counter value that the start pulse's first cycle would have had on the new scale."""
        return load_value - 4 * (max(self.width, 1) + PULSE_TO_LOAD)

    # Take the armed start at the deciding cycle
    def _take(self, t):
        from .control import RUNNING
        control = self.control
        self.armed = False
        load_cycle = t + LOAD_LATENCY
        last = self.index_of(load_cycle - 1)
        first = last + 1
        phase = load_cycle - 2 * first
        index = self.load // 8
        self.take = {"decided": t, "load_cycle": load_cycle, "first": first, "cut": False}
        self.segments.append(Segment(first, phase, index - first, load_cycle, self.load))
        self.loads.append({"decided": t, "cycle": load_cycle, "first": first, "delay": control.delay,
                           "value": self.load})
        start = first + START_LATENCY
        control.state = RUNNING
        control.started_once = True
        control.last_start = start
        control.status_changes += [self.index_of(t), start + control.delay + 3]
        self.take["start"] = start

    # Stop presenting indices, then discard what the load leaves in the loop
    def enter(self, g):
        take = self.take
        if take is None:
            return
        control = self.control
        if not take["cut"] and self.cycle_of(g) >= take["decided"] + 3:
            take["cut"] = True
            if control.current is not None:
                control.current.end = g
                control.current.kind = "cut"
                control.current = None
            control.restart_at = None
            control.scheduled_start = None
        if g == take["first"]:
            self._discard(take)
            control.scheduled_start = take["start"]
            self.take = None

    def _discard(self, take):
        control = self.control
        last = take["first"] - 1
        count = 0
        for window in control.windows:
            if window.kind in ("cut", "open"):
                reached = False
            elif window.kind in ("finish", "abort"):
                reached = window.end + window.delay <= last
            else:
                continue
            if not reached:
                window.kind = "discard"
                count += 1
                self.discards.append(take["load_cycle"] + count)
                window.discarded_at = take["load_cycle"] + count

        # Move a pending change whose staging completes after the load onto the new scale
        pending = control.pending
        if pending is not None and pending.get("complete", -1) >= take["load_cycle"] - 2:
            pending["decision"] = self.index_of(pending["complete"]) + 4
        change = control.track_change
        if change is not None and change["complete"] >= take["load_cycle"] - 2:
            change["decision"] = self.index_of(change["complete"]) + 4

    # Apply the load to the sideband and the flags
    def mask_sideband(self, *arrays):
        for load in self.loads:
            low = load["first"]
            high = load["first"] + load["delay"] + SIDEBAND_QUIET
            for array in arrays:
                array[low:min(high, len(array))] = False

    def open_flags(self, end):
        """Reconfiguration bit for a completed window whose flags, final at demodulator index end + 36, are
        still open at a load."""
        for load in self.loads:
            if end < load["first"] <= end + FLAG_SETTLE:
                return 4
        return 0

    # Handle the register page
    def access(self, access, done, m):
        control = self.control
        name = PPS_NAMES.get(access.address)
        data = access.data & 0xFFFFFFFF
        if name is None:
            access.read_data = 0
            control._reject(access, "ADDRESS")
            return
        if not access.write:
            access.read_data = self._read(name, access, done)
            return
        enabled = self.config & 1

        if name in PPS_READ_ONLY:
            control._reject(access, "ADDRESS")
        elif name == "PPS_CONTROL":
            arm, disarm = data & 1, (data >> 1) & 1
            if arm and disarm:
                control._reject(access, "VALUE_REJECTED")
            elif arm:
                if self.armed or not control._status(done, m) & 4:
                    control._reject(access, "START_REJECTED")
                else:
                    self.armed = True
                    self.arm_cycle = done
                    control.status_changes.append(m)
            elif disarm:
                self.cancel(m)
        elif name == "PPS_CONFIG":
            was = self.config & 1
            self.config = data & 0xFF01
            if (data & 1) and not was:
                self.enabled_from = done + 1
            elif not data & 1:
                self.enabled_from = None
                if self.locked:
                    self.state_changes.append(done)
        elif name in ("PPS_WIDTH", "PPS_PERIOD", "PPS_TOLERANCE"):
            if enabled:
                control._reject(access, "VALUE_REJECTED")
            elif name == "PPS_WIDTH":
                self.width = data & 0xFFFF
            elif name == "PPS_PERIOD":
                self.period = data
            else:
                self.tolerance = data & 0xFFFF
        elif name == "PPS_LOAD_LO":
            if data & 0xF or self.armed:
                control._reject(access, "VALUE_REJECTED")
            else:
                self.load = (self.load & ~0xFFFFFFFF) | data
        elif name == "PPS_LOAD_HI":
            if self.armed:
                control._reject(access, "VALUE_REJECTED")
            else:
                self.load = (self.load & 0xFFFFFFFF) | (data << 32)
        elif name in PPS_COUNTERS:
            self.clears[name].append(done)

    def cancel(self, m):
        if self.armed:
            self.armed = False
            self.control.status_changes.append(m)

    def _near(self, cycles, cycle, guard=EVENT_GUARD):
        return any(abs(cycle - other) <= guard for other in cycles)

    def _read(self, name, access, done):
        if name == "PPS_CONTROL":
            return 0
        if name == "PPS_CONFIG":
            return self.config
        if name == "PPS_WIDTH":
            return self.width
        if name == "PPS_PERIOD":
            return self.period
        if name == "PPS_TOLERANCE":
            return self.tolerance
        if name == "PPS_LOAD_LO":
            return self.load & 0xFFFFFFFF
        if name == "PPS_LOAD_HI":
            return self.load >> 32
        if name == "PPS_STATUS":
            if self._near(self.state_changes, done) or (self.take is not None and done <= self.take["decided"] + 2):
                access.mask = 0
                access.reason = "PPS state changes nearby"
            return int(self.locked) | (int(self.armed) << 1)
        if name == "PPS_CAPTURE_LO":
            if self._near(self.events["PPS_PULSES"], done):
                access.mask = 0
                access.reason = "pulse qualified nearby"
            self.capture_high = (self.capture >> 32) & 0xFFFFFFFF
            return self.capture & 0xFFFFFFFF
        if name == "PPS_CAPTURE_HI":
            return self.capture_high

        # Count events shown by the read
        clears = [cycle for cycle in self.clears[name] if cycle <= done]
        since = max(clears) if clears else -1
        events = self.events[name]
        if self._near(events, done, EVENT_GUARD + 2) or (since >= 0 and self._near(events, since, EVENT_GUARD + 2)):
            access.mask = 0
            access.reason = "PPS event nearby"
        return min(sum(1 for cycle in events if since < cycle <= done - 2), 0xFFFFFFFF)
