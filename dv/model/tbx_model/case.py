# Test case loading and tone sets
import json

import numpy as np

from . import capture, pairs
from .channel_gain import channel_taps
from .control import REGION_BASE, REGION_STRIDE, REGISTERS, TABLE_BANK_STRIDE, TABLE_BASE, Access, N_RESET
from .pps import expand_pulses

TABLE_WRITE_SPACING = 8
REGION_WORDS = {"TRACK_ETA": 0, "TRACK_ENABLE": 1, "TRACK_OFFSET": 2, "TRACK_ESTIMATE": 3}
CAPTURE_WORDS = {"CAPTURE_THRESHOLD": 0, "CAPTURE_ENABLE": 1, "CAPTURE_BASELINE": 2, "CAPTURE_STATE": 3}
# Cycles between the per-tone writes of a tracking setup, enough for a region access that does not wait
REGION_WRITE_SPACING = 8
DEFAULT_CONVERTER = {"delay": 0, "gain_re": 16384, "gain_im": 16384, "noise_sigma": 0.0,
                     "glitches": [], "overloads": []}


def number(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


def address_of(op, key):
    """A register name, a per-tone word as NAME:tone (TRACK_ETA:5), or a number."""
    target = op[key]
    if isinstance(target, str):
        name, _, tone = target.upper().partition(":")
        if tone and name in REGION_WORDS:
            return region_address(number(tone), REGION_WORDS[name])
        if tone and name in CAPTURE_WORDS:
            return capture_address(number(tone), CAPTURE_WORDS[name])
        if name in REGISTERS:
            return REGISTERS[name]
    return number(target)


def region_address(tone, word):
    return REGION_BASE + REGION_STRIDE * tone + 4 * word


def capture_address(tone, word):
    return capture.REGION_ADDRESS + capture.REGION_STRIDE * tone + 4 * word


def table_address(bank, tone, word=0):
    return TABLE_BASE + TABLE_BANK_STRIDE * bank + 8 * tone + 4 * word


def table_writes(cycle, entry, source):
    address = table_address(number(entry["bank"]), number(entry["tone"]))
    word0 = (number(entry.get("w", 0)) & 0xFFFF) | ((number(entry.get("o", 0)) & 0xFFFF) << 16)
    word1 = (number(entry.get("a", 0)) & 7) | ((number(entry.get("en", 1)) & 1) << 4)
    return [Access(cycle, True, address, word0, source), Access(cycle + 4, True, address + 4, word1, source)]


def table_burst(cycle, spec, source, tones, seed):
    """Back-to-back writes of random entries, word 0 then word 1 of each tone, spacing cycles apart."""
    rng = np.random.default_rng(number(spec.get("seed", seed)) + 7919)
    bank = number(spec["bank"])
    first = number(spec.get("tone", 0))
    spacing = number(spec.get("spacing", 2))
    accesses = []
    for pair in range(number(spec["count"])):
        address = table_address(bank, (first + pair) % tones)
        words = rng.integers(0, 1 << 32, 2)
        accesses.append(Access(cycle, True, address, int(words[0]), source))
        accesses.append(Access(cycle + spacing, True, address + 4, int(words[1]), source))
        cycle += 2 * spacing
    return accesses


# Pick tone offsets
def pick_offsets(tones, length, rng, harmonics=15, spread=0.25, attempts=20):
    """Channel offsets w' (mod N) such that no odd harmonic 3..harmonics of a tone's offset hits a tone
    seen by the same channel, counting the neighbours' tones at their offset plus or minus N/2."""
    # Retry from a fresh draw because the greedy fill can run out of room in the last channel.
    for attempt in range(attempts):
        try:
            return fill_offsets(tones, length, rng, harmonics, spread)
        except ValueError as error:
            failure = error
    raise failure


def fill_offsets(tones, length, rng, harmonics, spread):
    per_channel = tones // 16
    orders = list(range(3, harmonics + 1, 2))
    half = length // 2
    limit = max(int(length * spread), per_channel + 1)
    chosen = [[] for _ in range(16)]

    def visible(channel):
        seen = set(chosen[channel])
        for neighbour in ((channel - 1) % 16, (channel + 1) % 16):
            seen.update((w + half) % length for w in chosen[neighbour])
        return seen

    def clashes(candidate, channel):
        seen = visible(channel)
        if candidate in seen:
            return True
        if any((h * candidate) % length in seen or (h * candidate) % length == candidate for h in orders):
            return True
        for own in chosen[channel]:
            if any((h * own) % length == candidate for h in orders):
                return True
        for neighbour in ((channel - 1) % 16, (channel + 1) % 16):
            shifted = (candidate + half) % length
            for other in chosen[neighbour]:
                if any((h * other) % length == shifted for h in orders):
                    return True
            if any((h * candidate) % length == (other + half) % length
                   for other in chosen[neighbour] for h in orders):
                return True
        return False

    for channel in range(16):
        for candidate in rng.permutation(np.arange(-limit, limit)) % length:
            if len(chosen[channel]) == per_channel:
                break
            candidate = int(candidate)
            if candidate in (0, half) or candidate in chosen[channel]:
                continue
            if harmonics and clashes(candidate, channel):
                continue
            chosen[channel].append(candidate)
        if len(chosen[channel]) < per_channel:
            raise ValueError(f"channel {channel}: only {len(chosen[channel])} of {per_channel} tones fit "
                             f"free of harmonic collisions")
    return np.array([w for channel in chosen for w in channel], dtype=np.int64)


def expand_tone_set(spec, tones, length, seed, first_cycle):
    rng = np.random.default_rng(seed + 104729)
    count = int(spec.get("count", tones))
    harmonics = int(spec.get("avoid_odd_harmonics", 0))
    kind = spec.get("kind", "random")
    if kind == "random" and spec.get("square_pairs"):
        words = pairs.square_offsets(tones, length, rng, float(spec.get("spread", 0.5)))
    elif kind == "random":
        words = pick_offsets(tones, length, rng, harmonics, float(spec.get("spread", 0.25)))
    elif kind == "fixed":
        words = np.array([number(w) for w in spec["words"]], dtype=np.int64)
    else:
        raise ValueError(f"unknown tone_set kind {kind}")
    offsets = rng.integers(0, 65536, tones) if spec.get("random_phase", True) else np.zeros(tones, dtype=np.int64)
    if "align_at" in spec:
        # Line every tone up at window index align_at, where the synthesis peak lands.
        align = int(spec["align_at"])
        offsets = (-(((align * words) % length) << 16) // length) % 65536
    enabled = np.zeros(tones, dtype=bool)
    enabled[np.sort(rng.choice(tones, size=min(count, tones), replace=False))] = True
    cycle = int(spec.get("cycle", first_cycle))
    accesses = []
    for tone in range(tones):
        entry = {"bank": spec.get("bank", 1), "tone": tone, "w": int(words[tone % len(words)]),
                 "o": int(offsets[tone]), "a": int(spec.get("amp", 2)), "en": int(enabled[tone])}
        accesses += table_writes(cycle, entry, {"tone_set": tone})
        cycle += TABLE_WRITE_SPACING
    return accesses, cycle


def window_length_of(ops):
    length = N_RESET
    for op in ops:
        if str(op.get("write", "")).upper() == "N_NEXT" and not op.get("error"):
            value = number(op["data"]) & 0xFFFF
            if value >= 1024 and value % 2 == 0:
                length = value
    return length


def load_case(path):
    with open(path) as handle:
        case = json.load(handle)
    return prepare_case(case)


def prepare_case(case):
    tones = int(case.get("tones", 64))
    if tones not in (64, 1024) and tones % 32:
        raise ValueError("tone count must be a multiple of 32")
    cycles = int(case["cycles"])
    seed = int(case.get("seed", 1))
    converter = dict(DEFAULT_CONVERTER)
    converter.update(case.get("converter", {}))
    if any("pulse_train" in plant for plant in converter.get("plants", [])):
        # A pulse train without a seed of its own draws from the case's
        converter["plants"] = [dict(plant, pulse_train={"seed": seed, **plant["pulse_train"]}) if "pulse_train" in plant
                               else plant for plant in converter["plants"]]
    if "channel_gains" in converter:
        converter["taps"] = channel_taps(converter["channel_gains"])
    ops = case.get("ops", [])
    accesses = []

    # Expand the tone set first
    if "tone_set" in case:
        spec = case["tone_set"]
        length = int(spec.get("n", window_length_of(ops)))
        tone_accesses, _ = expand_tone_set(spec, tones, length, seed, tones + 8)
        accesses += tone_accesses

    for index, op in enumerate(ops):
        cycle = int(op["cycle"])
        source = dict(op, index=index)
        if "table" in op:
            accesses += table_writes(cycle, op["table"], source)
        elif "table_burst" in op:
            accesses += table_burst(cycle, op["table_burst"], source, tones, seed + index)
        elif "table_read" in op:
            entry = op["table_read"]
            address = table_address(number(entry["bank"]), number(entry["tone"]), number(entry.get("word", 0)))
            accesses.append(Access(cycle, False, address, 0, source))
        elif "write" in op:
            accesses.append(Access(cycle, True, address_of(op, "write"), number(op.get("data", 0)), source))
        elif "read" in op:
            accesses.append(Access(cycle, False, address_of(op, "read"), 0, source))
        else:
            raise ValueError(f"operation {index} has no write, read or table field")
    accesses += capture_writes(case.get("capture"), converter)
    return {"tones": tones, "cycles": cycles, "seed": seed, "converter": converter, "accesses": accesses,
            "ready": case.get("ready", {"percent": 100}), "description": case.get("description", ""),
            "counter_reads": case.get("counter_reads", True), "pps": expand_pulses(case.get("pps"), seed),
            "tracking": case.get("tracking"), "capture": case.get("capture"),
            "capture_expect": case.get("capture_expect"), "pulse_gate_checks": case.get("pulse_gate_checks", []),
            "crest_reads": case.get("crest_reads", True), "square_collisions": case.get("square_collisions", False)}


# Write the per-tone capture setup from the case's capture object
def capture_writes(spec, converter):
    """Threshold, then enable, of every listed tone, 8 cycles apart from the object's cycle."""
    if not spec or "cycle" not in spec:
        return []
    listed = spec.get("tones", "plants")
    if listed == "plants":
        listed = [plant["tone"] for plant in converter.get("plants", []) if "tone" in plant]
    thresholds = spec.get("threshold", 0)
    cycle = number(spec["cycle"])
    accesses = []
    for tone in listed:
        tone = number(tone)
        if isinstance(thresholds, dict):
            if str(tone) not in thresholds:
                raise ValueError(f"capture: no threshold for tone {tone}")
            threshold = number(thresholds[str(tone)])
        else:
            threshold = number(thresholds)
        accesses.append(Access(cycle, True, capture_address(tone, capture.WORD_THRESHOLD), threshold & 0xFFFF,
                               {"capture": tone}))
        accesses.append(Access(cycle + REGION_WRITE_SPACING, True, capture_address(tone, capture.WORD_ENABLE),
                               int(bool(spec.get("enable", True))), {"capture": tone}))
        cycle += 2 * REGION_WRITE_SPACING
    return accesses


# Write the loop's setup from the case's tracking object
def expand_tracking(case, progress=None):
    """Add the writes of the case's tracking object: TRACK_SCALE, then eta and the enable of every listed
    tone. eta is given per tone, or calibrated for the tone of every plant with calibrate_case, which runs
    the case without plants, noise or loop writes. Returns the etas and the scale shift."""
    spec = case.get("tracking")
    if not spec or "cycle" not in spec:
        return {}, None
    plants = case["converter"].get("plants", [])
    listed = spec.get("tones", [plant["tone"] for plant in plants if "tone" in plant])
    etas = {int(tone): (number(value[0]), number(value[1])) for tone, value in spec.get("eta", {}).items()}
    shift = spec.get("scale")
    if spec.get("calibrate"):
        from .plant import calibrate_case
        calibrated, used = calibrate_case(case, shift=None if shift is None else int(shift), progress=progress)
        for tone, eta in calibrated.items():
            etas.setdefault(tone, eta)
        shift = used
    cycle = int(spec["cycle"])
    accesses = []
    if shift is not None:
        accesses.append(Access(cycle, True, REGISTERS["TRACK_SCALE"], int(shift), {"tracking": "scale"}))
        cycle += REGION_WRITE_SPACING
    for tone in listed:
        tone = int(tone)
        if tone not in etas:
            raise ValueError(f"tracking: no eta for tone {tone}")
        eta_re, eta_im = etas[tone]
        word = (eta_re & 0xFFFF) | ((eta_im & 0xFFFF) << 16)
        accesses.append(Access(cycle, True, region_address(tone, 0), word, {"tracking": tone}))
        accesses.append(Access(cycle + REGION_WRITE_SPACING, True, region_address(tone, 1),
                               int(spec.get("enable", 1)), {"tracking": tone}))
        cycle += 2 * REGION_WRITE_SPACING
    case["accesses"] = case["accesses"] + accesses
    return etas, shift
