# Photon-pulse capture
import struct
from dataclasses import dataclass, field, replace

from .fixed import crc32, rnd

WARMUP, IDLE, ACTIVE, HOLDOFF = 0, 1, 2, 3
PHASE_NAMES = ("WARMUP", "IDLE", "ACTIVE", "HOLDOFF")

BASELINE_FRACTION = 12
PEAK_MAX = 0xFFFF
AREA_MAX = 0xFFFFFFFF
COUNT_FIELD = 0xFFFF
FLAG_UNUSABLE = 0x0F
RECORD_FORMAT_EVENTS = 2
HEADER_BYTES = 32
EVENT_BYTES = 16
TRAILER_BYTES = 12
HISTORY = 256
GAIN_MAX = 12
LENGTH_MIN = 2

OFF, ON = 0, 1
WINDOWS, BOTH, EVENTS = 0, 1, 2

# Register offsets and reset values
MODE_ADDRESS = 0x280
STATUS_ADDRESS = 0x284
CONTROL_ADDRESS = 0x288
TIMING_ADDRESS = 0x28C
COINCIDENCE_ADDRESS = 0x290
CONTROL_RESET = 0x00001401
TIMING_RESET = 0x00104004
COINCIDENCE_RESET = 0x00000010
REGION_ADDRESS = 0x4000
REGION_END = 0x8000
REGION_STRIDE = 16
WORD_THRESHOLD = 0
WORD_ENABLE = 1
WORD_BASELINE = 2
WORD_STATE = 3

# Events a window can hold, by tone count
EVENT_MAX = {1024: 256, 64: 16}


def event_max(tones):
    return EVENT_MAX.get(tones, max(16, tones // 4))


def mode_rejected(value):
    """CAPTURE_MODE with output select 3, or OFF with an output select other than WINDOWS."""
    select = (value >> 4) & 3
    return select == 3 or (not value & 1 and select != WINDOWS)


def control_rejected(value):
    return (value >> 8) & 15 > GAIN_MAX


def timing_rejected(value):
    return (value >> 8) & 0xFF < LENGTH_MIN


@dataclass(frozen=True)
class CaptureSettings:
    """Capture settings in force for one drain."""
    negative: bool = True
    veto: bool = False
    gain: int = 4
    end_shift: int = 1
    holdoff: int = 4
    max_length: int = 64
    warmup: int = 16
    coincidence: int = 16

    @classmethod
    def from_registers(cls, control=CONTROL_RESET, timing=TIMING_RESET, coincidence=COINCIDENCE_RESET):
        return cls(bool(control & 1), bool(control & 2), (control >> 8) & 15, (control >> 12) & 15,
                   timing & 0xFF, (timing >> 8) & 0xFF, (timing >> 16) & 0xFF, coincidence & 0xFFF)

    @property
    def polarity(self):
        return -1 if self.negative else 1

    @property
    def warmup_length(self):
        return max(self.warmup, 1)


@dataclass
class Event:
    tone: int
    trigger_seq: int
    length: int
    peak_pos: int
    truncated: bool
    flagged: bool
    retuned: bool
    coincident: bool
    peak: int
    area: int
    baseline: int

    def to_bytes(self):
        word = (self.tone & 0x3FF) | (int(self.truncated) << 12) | (int(self.flagged) << 13) | \
            (int(self.retuned) << 14) | (int(self.coincident) << 15)
        return struct.pack("<HHBBHIi", word, self.trigger_seq & 0xFFFF, self.length & 0xFF, self.peak_pos & 0xFF,
                           self.peak & 0xFFFF, self.area & AREA_MAX, self.baseline)


@dataclass
class ToneCapture:
    baseline: int = 0
    phase: int = WARMUP
    count: int = 0
    trigger_seq: int = 0
    peak: int = 0
    peak_pos: int = 0
    area: int = 0
    flagged: bool = False
    retuned: bool = False


@dataclass
class WindowResult:
    """Outcome of one drained window: pulse bits per tone, the events that end in it and the counts."""
    pulse: list
    events: list = field(default_factory=list)
    triggers: int = 0
    truncated: int = 0
    aborted: int = 0
    cleared: bool = False


class CaptureTones:
    """Capture state of every tone, taken one drained window at a time."""

    def __init__(self, tones):
        self.tones = tones
        self.reset()

    def reset(self):
        self.tone = [ToneCapture() for _ in range(self.tones)]

    def state(self, tone):
        """(b_t, phase, c_t) as words 2 and 3 of the region read them."""
        state = self.tone[tone]
        if state.phase == WARMUP and state.count == 0:
            return 0, WARMUP, 0
        return state.baseline, state.phase, state.count

    def region_word(self, tone, word):
        baseline, phase, count = self.state(tone)
        if word == WORD_BASELINE:
            return baseline & 0xFFFFFFFF
        if word == WORD_STATE:
            return phase | (count << 8)
        raise ValueError(f"word {word} of the capture region holds no state")

    def _clear(self):
        aborted = sum(state.phase == ACTIVE for state in self.tone)
        for state in self.tone:
            state.phase = WARMUP
            state.count = 0
        return aborted

    def window(self, settings, seq, first_of_epoch, capture_on, thresholds, enables, meas, flags, retune):
        result = WindowResult([False] * self.tones)

        # Clear at the first window of an epoch
        if first_of_epoch:
            result.aborted = self._clear()
            result.cleared = True
        if not capture_on:
            return result

        for tone, state in enumerate(self.tone):
            usable = bool(enables[tone]) and not int(flags[tone]) & FLAG_UNUSABLE and not retune[tone]
            result.pulse[tone] = state.phase in (ACTIVE, HOLDOFF)
            event = self._record(state, tone, settings, seq, int(thresholds[tone]), usable, int(meas[tone]),
                                 int(flags[tone]), bool(retune[tone]), result)
            if event is not None:
                result.events.append(event)
        return result

    def _record(self, state, tone, settings, seq, threshold, usable, measurement, flags, retune, result):
        """One record through the rules of its tone's phase. Returns the event that it ends, if any."""
        scaled = measurement << BASELINE_FRACTION
        deviation = settings.polarity * (measurement - rnd(state.baseline, BASELINE_FRACTION))

        if state.phase == WARMUP:
            if usable:
                self._follow(state, scaled, settings)
                state.count += 1
                if state.count >= settings.warmup_length:
                    state.phase, state.count = IDLE, 0
            return None

        if state.phase == IDLE:
            if usable and deviation > threshold:
                state.phase, state.count = ACTIVE, 1
                state.trigger_seq = seq & 0xFFFF
                state.peak = min(deviation, PEAK_MAX)
                state.peak_pos = 0
                state.area = deviation
                state.flagged = state.retuned = False
                result.triggers += 1
                result.pulse[tone] = True
            elif usable:
                self._follow(state, scaled, settings)
            return None

        if state.phase == HOLDOFF:
            state.count -= 1
            if state.count == 0:
                state.phase = IDLE
            return None

        # Follow an active pulse
        length = state.count + 1
        level = threshold >> settings.end_shift
        if usable and deviation > level:
            state.area = min(state.area + deviation, AREA_MAX)
            if deviation > state.peak:
                state.peak = min(deviation, PEAK_MAX)
                state.peak_pos = length - 1
        elif not usable:
            state.flagged |= bool(flags & FLAG_UNUSABLE)
            state.retuned |= retune
        ended = usable and deviation <= level
        truncated = not ended and length >= settings.max_length
        if not (ended or truncated):
            state.count = length
            return None

        # End the pulse
        event = Event(tone, state.trigger_seq, length, state.peak_pos, truncated, state.flagged, state.retuned,
                      False, state.peak, state.area, rnd(state.baseline, BASELINE_FRACTION))
        if truncated:
            state.phase, state.count = WARMUP, 0
            result.truncated += 1
        elif settings.holdoff:
            state.phase, state.count = HOLDOFF, settings.holdoff
        else:
            state.phase, state.count = IDLE, 0
        return event

    @staticmethod
    def _follow(state, scaled, settings):
        if state.phase == WARMUP and state.count == 0:
            state.baseline = scaled
        else:
            state.baseline += rnd(scaled - state.baseline, settings.gain)


class EventHistory:
    """Triggers and coincidence marks of the last 256 sequence numbers."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.triggers = {}
        self.marks = {}
        self.latest = -1

    def drained(self, seq, triggers, coincidence):
        """Record the triggers of window seq after its drain, and mark window seq - 1. Returns whether it
        was marked coincident."""
        self.triggers[seq] = triggers
        self.latest = max(self.latest, seq)
        for old in [key for key in self.triggers if key < seq - HISTORY]:
            del self.triggers[old]
        for old in [key for key in self.marks if key < seq - HISTORY]:
            del self.marks[old]
        marked = seq - 1
        if marked < 0:
            return False
        count = self.triggers.get(marked, 0)
        before = self.triggers.get(marked - 1, 0)
        coincident = count + before > coincidence or count + triggers > coincidence
        self.marks[marked] = coincident
        return coincident

    def coincident(self, trigger_seq16):
        """Mark of the latest window with these low 16 bits of its sequence number among the last 256."""
        for seq in range(self.latest, self.latest - HISTORY, -1):
            if seq >= 0 and seq & 0xFFFF == trigger_seq16 & 0xFFFF:
                return self.marks.get(seq, False)
        return False


def store_events(events, tones, history, veto):
    """Keep the first E_max events of a window in tone order, set each one's coincident bit from the mark of
    its trigger window, and take out the vetoed ones. Returns the sent events and the lost and vetoed counts."""
    limit = event_max(tones)
    kept = events[:limit]
    lost = len(events) - len(kept)
    sent = []
    vetoed = 0
    for event in kept:
        event = replace(event, coincident=history.coincident(event.trigger_seq))
        if veto and event.coincident:
            vetoed += 1
        else:
            sent.append(event)
    return sent, lost, vetoed


def header_field(header, name, default=None):
    if isinstance(header, dict):
        return header.get(name, default)
    return getattr(header, name, default)


def event_header(header, tones, sent, lost, vetoed, triggers):
    """The first 32 bytes of an event frame. header gives sequence, epoch, length (N), flags and sweep, and the
    timestamp or the window's start and counter offset, as a dict or as attributes (a window descriptor)."""
    timestamp = header_field(header, "timestamp")
    if timestamp is None:
        timestamp = 8 * (header_field(header, "start") + header_field(header, "offset", 0))
    counts = [min(value, COUNT_FIELD) for value in (sent, lost, vetoed, triggers)]
    return struct.pack("<IIQHHBBHHHHH", header_field(header, "sequence") & 0xFFFFFFFF,
                       header_field(header, "epoch") & 0xFFFFFFFF, timestamp & 0xFFFFFFFFFFFFFFFF,
                       header_field(header, "length") & 0xFFFF, tones & 0xFFFF, header_field(header, "flags", 0) & 7,
                       RECORD_FORMAT_EVENTS, header_field(header, "sweep", 0) & 0xFFFF, *counts)


def event_frame_bytes(header, events, lost, vetoed, triggers, tones):
    body = bytearray(event_header(header, tones, len(events), lost, vetoed, triggers))
    for event in events:
        body += event.to_bytes()
    body += bytes(TRAILER_BYTES)
    body += struct.pack("<I", crc32(body))
    return bytes(body)


def event_frame_beats(events):
    return 3 + events
