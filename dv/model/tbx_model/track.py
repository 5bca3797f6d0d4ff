# Resonance-tracking loop
import struct
from dataclasses import dataclass

from .fixed import crc32, rnd, sat

MODE_OFF = 0
MODE_RUN = 1
MODE_HOLD = 2

COUNT_MODULUS = 16
OFFSET_BITS = 11
ESTIMATE_BITS = 20
ERROR_BITS = 16
ERROR_SHIFT = 14
ETA_BITS = 16
RUN_MAX = 255
BIN = 256
HALF_BIN = 128

FLAG_WINDOW = 0x07
FLAG_SATURATED = 0x08
FLAG_RETUNE = 0x80
UNUSABLE = 0x0F

RECORD_FORMAT_PLAIN = 0
RECORD_FORMAT_TRACKED = 1
HEADER = "<IIQHHBBH8x"
HEADER_BYTES = 32
RECORD_BYTES = 12
TRAILER_BYTES = 12

WORD_ETA = 0
WORD_ENABLE = 1
WORD_OFFSET = 2
WORD_ESTIMATE = 3

# Register offsets and reset values
MODE_ADDRESS = 0x200
STATUS_ADDRESS = 0x204
SCALE_ADDRESS = 0x208
GAIN_ADDRESS = 0x20C
BOUND_ADDRESS = 0x210
OUTLIER_ADDRESS = 0x214
STEP_ADDRESS = 0x218
LANDINGS_ADDRESS = 0x220
OUTLIERS_ADDRESS = 0x224
REACQUIRES_ADDRESS = 0x228
BOUND_HITS_ADDRESS = 0x22C
REGION_ADDRESS = 0xC000
REGION_STRIDE = 16
SCALE_RESET = 0
GAIN_RESET = 2
BOUND_RESET = 8
OUTLIER_RESET = 0x00080400
STEP_RESET = 0x00002001


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Tag:
    """Tracking fields of a window descriptor."""
    track: bool = False
    count: int = 0
    land: bool = False
    clear: bool = False


@dataclass(frozen=True)
class Settings:
    """Loop settings in force for one drain."""
    scale: int = SCALE_RESET
    gain: int = GAIN_RESET
    bound: int = BOUND_RESET
    outlier_limit: int = OUTLIER_RESET & 0xFFFF
    outlier_runs: int = (OUTLIER_RESET >> 16) & 0xFF
    step: int = STEP_RESET & 0xFF
    hysteresis: int = (STEP_RESET >> 8) & 0xFF

    @classmethod
    def from_registers(cls, scale, gain, bound, outlier, step):
        return cls(scale & 31, gain & 15, bound & 1023, outlier & 0xFFFF, (outlier >> 16) & 0xFF,
                   step & 0xFF, (step >> 8) & 0xFF)


@dataclass
class Drained:
    """Outcome of one drained window, per tone except request."""
    offsets: list
    retune: list
    outliers: list
    reacquires: list
    bound_hits: list
    request: bool = False
    measured: bool = False
    decided: bool = False
    landed: bool = False
    cleared: bool = False


@dataclass
class ToneState:
    applied: int = 0
    decided: int = 0
    estimate: int = 0
    run: int = 0


@dataclass
class ToneParameters:
    eta_re: int = 0
    eta_im: int = 0
    enable: bool = False


def error_of(value_i, value_q, eta_re, eta_im, scale):
    """e = Im(eta x zs) in 1/256 bin, from the record's I and Q."""
    zs_re = sat(value_i >> scale, ERROR_BITS)
    zs_im = sat(value_q >> scale, ERROR_BITS)
    return sat(rnd(eta_re * zs_im + eta_im * zs_re, ERROR_SHIFT), ERROR_BITS)


def measurement(value_i, value_q, parameters, scale, offset):
    """m = 256 p + e of one record, the resonance position that capture follows."""
    return BIN * offset + error_of(value_i, value_q, parameters.eta_re, parameters.eta_im, scale)


def clamp(value, bound):
    """Estimate limited to [-256 B, 256 B], and whether the limit changed it."""
    limit = BIN * bound
    limited = min(max(value, -limit), limit)
    return limited, limited != value


def nearest_bin(estimate):
    return (estimate + HALF_BIN) >> 8


def decide(estimate, applied, settings):
    """Decided offset of one tone from its updated estimate."""
    if abs(estimate - BIN * applied) <= HALF_BIN + settings.hysteresis:
        return applied
    move = min(max(nearest_bin(estimate) - applied, -settings.step), settings.step)
    return applied + move


class TrackingLoop:
    """Per-tone state and parameters of the loop, and its one tracking change."""

    def __init__(self, tones):
        self.tones = tones
        self.reset()

    def reset(self):
        """State and parameters of every tone as after reset."""
        self.state = [ToneState() for _ in range(self.tones)]
        self.parameters = [ToneParameters() for _ in range(self.tones)]
        self.in_flight = False
        self.target = 0
        self.cancelled = False

    # Per-tone region
    def region_write(self, tone, word, value):
        """Write word 0 (eta) or 1 (enable) of a tone's region."""
        parameters = self.parameters[tone]
        if word == WORD_ETA:
            parameters.eta_re = signed(value, ETA_BITS)
            parameters.eta_im = signed(value >> 16, ETA_BITS)
        elif word == WORD_ENABLE:
            parameters.enable = bool(value & 1)
        else:
            raise ValueError(f"word {word} of the per-tone region is read-only")

    def region_read(self, tone, word):
        """Word 0 to 3 of a tone's region as a 32-bit read returns it."""
        parameters = self.parameters[tone]
        state = self.state[tone]
        if word == WORD_ETA:
            return (parameters.eta_re & 0xFFFF) | ((parameters.eta_im & 0xFFFF) << 16)
        if word == WORD_ENABLE:
            return int(parameters.enable)
        if word == WORD_OFFSET:
            return (state.applied & 0xFFFF) | ((self.offset_read(tone) & 0xFFFF) << 16)
        if word == WORD_ESTIMATE:
            return state.estimate & 0xFFFFFFFF
        raise ValueError(f"no word {word} in the per-tone region")

    def offset_read(self, tone):
        """a_t as word 2 shows it, which is p_t after a cancel."""
        state = self.state[tone]
        return state.applied if self.cancelled else state.decided

    def pass_offset(self, tone):
        """a_t as the tracking pass reads it."""
        return self.state[tone].decided

    def state_of(self, tone):
        """(p, a, f, r) of a tone."""
        state = self.state[tone]
        return state.applied, state.decided, state.estimate, state.run

    # Host events
    def cancel(self):
        """A commit or the return to OFF. The change may already have landed, so c* and a_t are kept."""
        if self.in_flight:
            self.cancelled = True

    def _clear(self):
        self.state = [ToneState() for _ in range(self.tones)]
        self.in_flight = False
        self.cancelled = False

    def _land(self):
        for state in self.state:
            state.applied = state.decided
        self.in_flight = False
        self.cancelled = False

    def discard(self, tag):
        """A window aborted or discarded at a counter load. Returns whether it cleared and whether it landed."""
        cleared = bool(tag.clear)
        if cleared:
            self._clear()
        landed = self.in_flight and tag.count % COUNT_MODULUS == self.target
        if landed:
            self._land()
        return cleared, landed

    def drain(self, values_i, values_q, saturated, win_flags, tag, after_land, mode, settings,
              held_at_drain, held_at_request, pulse=None):
        """Take one completed window. held_at_drain and held_at_request say whether a host change or
        the return to OFF is pending in cycles c_d and t_r, and pulse marks the pulse records of capture."""
        result = self.take(tag, after_land)
        return self.measure(result, values_i, values_q, saturated, win_flags, tag, mode, settings, held_at_drain,
                            held_at_request, pulse)

    def take(self, tag, after_land):
        """First half of a drain: clear, give each record its offset and retune bit, and land."""
        tones = self.tones
        result = Drained([0] * tones, [False] * tones, [False] * tones, [False] * tones, [False] * tones)

        # Clear first
        if tag.clear:
            self._clear()
            result.cleared = True

        # Give each record its offset and retune bit
        landing = self.in_flight and tag.count % COUNT_MODULUS == self.target
        spread = self.in_flight and (tag.land or after_land)
        if tag.track:
            for tone, state in enumerate(self.state):
                result.offsets[tone] = state.decided if landing else state.applied
                result.retune[tone] = spread and state.decided != state.applied

        # Land the change behind the records
        if landing:
            self._land()
            result.landed = True
        return result

    def measure(self, result, values_i, values_q, saturated, win_flags, tag, mode, settings, held_at_drain,
                held_at_request, pulse=None):
        """Second half of a drain: measure, decide and ask for a pass. A pulse record is neither usable nor an
        outlier."""
        tones = self.tones
        pulse = pulse if pulse is not None else [False] * tones
        measured = bool(tag.track) and mode == MODE_RUN and not held_at_drain
        result.measured = measured
        if not measured:
            return result

        # Measure every tone
        taken = [False] * tones
        for tone, state in enumerate(self.state):
            parameters = self.parameters[tone]
            flags = (win_flags & FLAG_WINDOW) | (FLAG_SATURATED if saturated[tone] else 0)
            if not parameters.enable or flags & UNUSABLE or result.retune[tone] or pulse[tone]:
                continue
            applied = result.offsets[tone]
            error = error_of(int(values_i[tone]), int(values_q[tone]), parameters.eta_re, parameters.eta_im,
                             settings.scale)
            if abs(error) > settings.outlier_limit:
                result.outliers[tone] = True
                state.run = min(state.run + 1, RUN_MAX)
                if settings.outlier_runs == 0 or state.run < settings.outlier_runs:
                    continue
                result.reacquires[tone] = True
                state.run = 0
                state.estimate, result.bound_hits[tone] = clamp(BIN * applied + error, settings.bound)
            else:
                state.run = 0
                step = rnd(BIN * applied + error - state.estimate, settings.gain)
                state.estimate, result.bound_hits[tone] = clamp(state.estimate + step, settings.bound)
            taken[tone] = True

        # Decide new offsets
        decided = not self.in_flight
        result.decided = decided
        if not decided:
            return result
        moves = False
        for tone, state in enumerate(self.state):
            state.decided = decide(state.estimate, state.applied, settings) if taken[tone] else state.applied
            moves |= state.decided != state.applied

        # Ask for a pass at t_r
        if moves and held_at_request:
            for state in self.state:
                state.decided = state.applied
        elif moves:
            self.in_flight = True
            self.target = (tag.count + 1) % COUNT_MODULUS
            result.request = True
        return result


def record_flags(win_flags, saturated, retune=False, monitor=0):
    return (win_flags & FLAG_WINDOW) | (FLAG_SATURATED if saturated else 0) | (monitor & 0x70) | \
        (FLAG_RETUNE if retune else 0)


def frame_header(sequence, epoch, timestamp, length, tones, win_flags, sweep, record_format):
    return struct.pack(HEADER, sequence & 0xFFFFFFFF, epoch & 0xFFFFFFFF, timestamp & 0xFFFFFFFFFFFFFFFF,
                       length & 0xFFFF, tones & 0xFFFF, win_flags & FLAG_WINDOW, record_format, sweep & 0xFFFF)


def frame_bytes_tracked(sequence, epoch, timestamp, length, win_flags, sweep, values_i, values_q, flags, offsets):
    """Frame of record format 1. flags are whole flag bytes, offsets are in bins."""
    tones = len(flags)
    body = bytearray(frame_header(sequence, epoch, timestamp, length, tones, win_flags, sweep,
                                  RECORD_FORMAT_TRACKED))
    for value_i, value_q, flag, offset in zip(values_i, values_q, flags, offsets):
        body += struct.pack("<IIBBh", int(value_i) & 0xFFFFFFFF, int(value_q) & 0xFFFFFFFF, int(flag) & 0xFF, 0,
                            int(offset))
    body += bytes(TRAILER_BYTES)
    body += struct.pack("<I", crc32(body))
    return bytes(body)


def frame_beats_tracked(tones):
    return 3 + 3 * tones // 4

