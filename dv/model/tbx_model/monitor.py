# Quality monitor statistics
from dataclasses import dataclass

GLITCH = 1 << 4
SUBSTITUTED = 1 << 5
WARMING_UP = 1 << 6
RETUNE = 1 << 7
MONITOR_BITS = GLITCH | SUBSTITUTED | WARMING_UP
UNUSABLE = 0x8F
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
MEAN_FRACTION = 8
COUNT_MAX = 255

CONTROL_RESET = 0
SETTINGS_RESET = 0x08400445
SETTINGS_MASK = 0xFFFF0FFF
CONTROL_ADDRESS = 0x100
SETTINGS_ADDRESS = 0x104
OBSERVED = "observed"
RECORDS_OFFSET = 32
RECORD_BYTES = 9


@dataclass(frozen=True)
class Settings:
    enable: bool = False
    substitute: bool = False
    k: int = 5
    mean_shift: int = 4
    var_shift: int = 4
    warmup: int = 64
    restart: int = 8

    @classmethod
    def from_registers(cls, control, settings):
        return cls(bool(control & 1), bool(control & 2), settings & 15, (settings >> 4) & 15,
                   (settings >> 8) & 15, (settings >> 16) & 255, (settings >> 24) & 255)


def settings_rejected(value):
    """A MON_SETTINGS write with k = 0 or W = 0 is rejected."""
    return value & 15 == 0 or (value >> 16) & 255 == 0


def observed_writes(accesses):
    """Completion cycles of the monitor writes marked "from_frame": "observed" in their case. The frame such a
    write reaches is taken from the run, so it may fall while frames can enter the monitor."""
    return {access.cycle + 1 for access in accesses
            if access.write and access.address in (CONTROL_ADDRESS, SETTINGS_ADDRESS)
            and access.source.get("from_frame") == OBSERVED}


def candidate_settings(changes, low, high, sequence, observed):
    """Every setting of a frame whose first record enters the monitor in a cycle from low to high. changes
    holds (completion cycle, settings) in order, and only a write in observed may complete inside that range."""
    candidates = [changes[0][1]]
    for cycle, value in changes:
        if cycle < low:
            candidates = [value]
        elif cycle < high:
            if cycle not in observed:
                raise ValueError(f"monitor settings written in cycle {cycle}, while frame {sequence} may enter "
                                 f"the monitor (cycles {low} to {high})")
            candidates.append(value)
    return candidates


def open_frame_text(frame, flags, candidates, pulse=None):
    """Hex text of a frame whose monitor settings or state the model cannot know, with x for every digit
    that depends on them: the CRC, bits 4 to 7 of each usable record's flag byte, and its I and Q when a
    candidate substitutes. Pulse records are not usable."""
    if not any(settings.enable for settings in candidates):
        return frame.hex()
    substitute = any(settings.enable and settings.substitute for settings in candidates)
    text = list(frame.hex())
    for tone, value in enumerate(flags):
        if int(value) & UNUSABLE or (pulse is not None and pulse[tone]):
            continue
        first = 2 * (RECORDS_OFFSET + RECORD_BYTES * tone)
        if substitute:
            text[first:first + 16] = "x" * 16
        text[first + 16] = "x"
    text[-8:] = "x" * 8
    return "".join(text)


def sat32(value):
    return min(max(value, INT32_MIN), INT32_MAX)


@dataclass
class Part:
    mean: int = 0
    variance: int = 0

    def start(self, x):
        self.mean = x << MEAN_FRACTION
        self.variance = 0

    def move(self, x):
        self.mean = x << MEAN_FRACTION

    def error(self, x):
        d = sat32(x - (self.mean >> MEAN_FRACTION))
        return d * d

    def updated(self, x, error, settings):
        mean = self.mean + (((x << MEAN_FRACTION) - self.mean) >> settings.mean_shift)
        variance = self.variance + ((error - self.variance) >> settings.var_shift)
        return mean, variance


class ToneState:
    def __init__(self):
        self.fresh = True
        self.reseed = False
        self.parts = (Part(), Part())
        self.warmup = 0
        self.flagged = 0

    def restart(self, values, settings):
        for part, x in zip(self.parts, values):
            part.start(x)
        self.warmup = settings.warmup - 1
        self.flagged = 0
        self.fresh = False
        self.reseed = False

    def reseed_from(self, values):
        for part, x in zip(self.parts, values):
            part.move(x)
        self.flagged = 0
        self.reseed = False

    def update(self, values, errors, settings):
        for part, x, error in zip(self.parts, values, errors):
            part.mean, part.variance = part.updated(x, error, settings)


class QualityMonitor:
    def __init__(self, tones):
        self.tones = tones
        self.state = [ToneState() for _ in range(tones)]
        self.epoch = 0
        self.epoch_valid = False
        self.reseeds = 0

    def frame(self, epoch, values_i, values_q, flags, settings, pulse=None):
        """Process one frame's records in tone order. Returns I, Q, the merged flag bytes and the
        number of glitch events. pulse marks the pulse records of capture, which count as retuned."""
        out_i = [int(value) for value in values_i]
        out_q = [int(value) for value in values_q]
        out_flags = [int(value) & ~MONITOR_BITS for value in flags]
        if not settings.enable:
            self.epoch_valid = False
            return out_i, out_q, out_flags, 0

        # Restart every tone on a new epoch
        if not self.epoch_valid or epoch != self.epoch:
            for state in self.state:
                state.fresh = True
                state.reseed = False
        self.epoch = epoch
        self.epoch_valid = True

        events = 0
        for tone in range(self.tones):
            pulsed = pulse is not None and bool(pulse[tone])
            if out_flags[tone] & UNUSABLE or pulsed:
                if out_flags[tone] & RETUNE or pulsed:
                    self.state[tone].reseed = True
                continue
            bits, substitute = self.record(self.state[tone], (out_i[tone], out_q[tone]), settings)
            out_flags[tone] |= bits
            if bits & GLITCH:
                events += 1
            if substitute is not None:
                out_i[tone], out_q[tone] = substitute
        return out_i, out_q, out_flags, events

    def record(self, state, values, settings):
        """Handle one usable record. Returns the flag bits and the substituted values or None."""
        if state.fresh:
            state.restart(values, settings)
            return WARMING_UP, None
        if state.reseed:
            state.reseed_from(values)
            self.reseeds += 1
            return 0, None
        errors = [part.error(x) for part, x in zip(state.parts, values)]
        if state.warmup > 0:
            state.update(values, errors, settings)
            state.warmup -= 1
            return WARMING_UP, None

        limit = settings.k * settings.k
        flagged = any(error > limit * part.variance for part, error in zip(state.parts, errors))
        if not flagged:
            state.update(values, errors, settings)
            state.flagged = 0
            return 0, None

        count = min(state.flagged + 1, COUNT_MAX)
        if settings.restart and count >= settings.restart:
            state.restart(values, settings)
            return GLITCH | WARMING_UP, None
        state.flagged = count
        if settings.substitute:
            means = tuple(part.mean >> MEAN_FRACTION for part in state.parts)
            return GLITCH | SUBSTITUTED, means
        return GLITCH, None

