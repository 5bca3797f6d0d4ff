# Resonator plant
import copy
from bisect import bisect_left, bisect_right
from dataclasses import dataclass, field

import numpy as np

POLE_BITS = 30
STATE_BITS = 14
STATE_LIMIT = 1 << 31
RAMP_CYCLES = 8
ERROR_BITS = 14
ETA_LIMIT = 1 << 15
TRACK_PAGE = (0x200, 0x280)
TRACK_TONE_BASE = 0xC000
PULSE_BITS = 16
PULSE_DECAY_LIMIT = 30
PULSE_RATE_CYCLES = 1000
PULSE_STREAM = 0x50554C53
DEFAULT_SEED = 1


@dataclass
class Plant:
    """One resonator: its place and shape, and the integer coefficients of every block. A block
    (cycle, p_re, p_im, g_re, g_im) applies from converter sample 4 x cycle to the next block."""
    tone: int
    reference: float
    bin: float
    width: float
    depth: float
    phase: float
    blocks: list = field(default_factory=list)
    offsets: list = field(default_factory=list)
    pulses: list = field(default_factory=list)

    def resonance(self, offset):
        return self.reference + offset * self.bin

    def block_at(self, cycle):
        found = 0
        for number, block in enumerate(self.blocks):
            if block[0] <= cycle:
                found = number
        return found


def tone_frequency(word, length, channel):
    """Turns per converter sample of a tone: its channel centre plus (w mod N) / N of a channel
    sample, the offset taken into [-0.5, 0.5)."""
    offset = (int(word) % length) / length
    if offset >= 0.5:
        offset -= 1.0
    return channel / 16 + offset / 8


def table_frequencies(words, length, tones):
    per_channel = tones // 16
    return np.array([tone_frequency(words[tone], length, tone // per_channel) for tone in range(tones)])


# Quantize the pole and the coupling
def coefficients(frequency, width, depth, phase, length):
    """Integer p and g (POLE_BITS fraction bits) of a notch at frequency (turns per converter sample)
    whose depth |1 - H| is depth at its centre and stays above depth / sqrt(2) over width bins."""
    scale = 1 << POLE_BITS
    radius = np.exp(-np.pi * width / (8 * length))
    pole = radius * np.exp(2j * np.pi * frequency)
    p_re = int(np.round(pole.real * scale))
    p_im = int(np.round(pole.imag * scale))
    quantized = np.hypot(p_re, p_im) / scale
    coupling = depth * (1 - quantized) * np.exp(2j * np.pi * phase)
    g_re = int(np.round(coupling.real * scale))
    g_im = int(np.round(coupling.imag * scale))
    if p_re * p_re + p_im * p_im >= scale * scale or g_re * g_re + g_im * g_im > scale * scale:
        raise ValueError(f"plant coefficients out of range: p ({p_re}, {p_im}), g ({g_re}, {g_im})")
    return p_re, p_im, g_re, g_im


# Expand the moves into offsets per block
def offset_schedule(spec, cycles):
    """(cycle, offset in bins) from cycle 0 on. A step changes the offset at its cycle. A ramp moves it
    linearly over ramp cycles, updated every RAMP_CYCLES cycles, and reaches the target at cycle + ramp."""
    offset = float(spec.get("offset", 0.0))
    points = [(0, offset)]
    free_from = 0
    for move in spec.get("moves", []):
        cycle = int(move["cycle"])
        target = float(move["offset"])
        ramp = int(move.get("ramp", 0))
        if cycle < free_from or ramp < 0:
            raise ValueError(f"plant move at cycle {cycle} overlaps the move before it or has a negative ramp")
        for step in range(RAMP_CYCLES, ramp, RAMP_CYCLES):
            points.append((cycle + step, offset + (target - offset) * step / ramp))
        points.append((cycle + ramp, target))
        offset = target
        free_from = cycle + ramp + 1
    merged = []
    for cycle, value in points:
        if cycle >= cycles:
            break
        if merged and merged[-1][0] == cycle:
            merged[-1] = (cycle, value)
        else:
            merged.append((cycle, value))
    return merged


def resolve_plants(specs, frequencies, length, cycles, seed=DEFAULT_SEED):
    """Plants of a case. frequencies holds every tone's frequency from its table word (turns per converter
    sample) and length is the window length N that sets the bin, 1 / (8N) turn per converter sample. seed is
    the case's, from which a pulse train without its own seed is drawn."""
    plants = []
    for number, spec in enumerate(specs):
        width = float(spec.get("width", 3.0))
        depth = float(spec.get("depth", 0.9))
        phase = float(spec.get("phase", 0.0))
        if width <= 0 or not 0 < depth <= 1:
            raise ValueError(f"plant {spec}: width must be positive and depth in (0, 1]")
        if "frequency" in spec:
            tone = -1
            reference = float(spec["frequency"])
        else:
            tone = int(spec["tone"])
            if not 0 <= tone < len(frequencies):
                raise ValueError(f"plant on tone {tone}: no such tone")
            reference = float(frequencies[tone])
        plant = Plant(tone, reference, 1 / (8 * length), width, depth, phase)
        plant.pulses = plant_pulses(spec, number, cycles, seed)
        plant.offsets = offset_schedule(spec, cycles)
        if plant.pulses:
            plant.offsets = add_pulses(plant.offsets, plant.pulses, cycles)
        for cycle, offset in plant.offsets:
            plant.blocks.append((cycle,) + coefficients(plant.resonance(offset), width, depth, phase, length))
        plants.append(plant)
    return plants


# Draw and list the pulses
@dataclass(frozen=True)
class Pulse:
    """One pulse of a plant: from its channel sample (cycles 2 x sample and 2 x sample + 1) the
    resonance jumps by height in 2^-PULSE_BITS bin, and the jump decays by x - (x >>> decay) every
    channel sample after it."""
    tone: int
    plant: int
    sample: int
    height: int
    decay: int

    @property
    def cycle(self):
        return 2 * self.sample

    @property
    def bins(self):
        return self.height / (1 << PULSE_BITS)


def pulse_step(x, k):
    """x of the next channel sample: x - (x >>> k), or zero when x >>> k is zero (0 < x < 2^k), where
    x would stay for good."""
    step = x >> k
    return x - step if step else 0


def pulse_values(height, k, count=None):
    """x from the arrival on, up to the last nonzero value (or count values)."""
    values = []
    x = height
    while x and (count is None or len(values) < count):
        values.append(x)
        x = pulse_step(x, k)
    return values


def pulse_units(height):
    """A height in bins as an integer in 2^-PULSE_BITS bin, rounded to the nearest, ties to even."""
    return int(round(float(height) * (1 << PULSE_BITS)))


def pulse_decay(value, where):
    k = int(value)
    if k != value or not 0 <= k <= PULSE_DECAY_LIMIT:
        raise ValueError(f"{where}: decay k must be an integer from 0 to {PULSE_DECAY_LIMIT}, not {value}")
    return k


def listed_pulses(spec, where):
    """(channel sample, height, k) of every entry of a plant's pulses list. An entry with cycle arrives at
    the first channel sample that starts at or after it."""
    listed = []
    for entry in spec.get("pulses", []):
        if ("sample" in entry) == ("cycle" in entry) or "height" not in entry or "decay" not in entry:
            raise ValueError(f"{where}: pulse {entry} needs sample or cycle, height and decay")
        sample = int(entry["sample"]) if "sample" in entry else -(-int(entry["cycle"]) // 2)
        if sample < 0:
            raise ValueError(f"{where}: pulse {entry} arrives before cycle 0")
        listed.append((sample, pulse_units(entry["height"]), pulse_decay(entry["decay"], where)))
    return listed


def train_pulses(train, number, cycles, seed, where):
    """(channel sample, height, k) of a seeded random train. The generator is seeded with the train's seed
    (by default the case's), the plant's number and PULSE_STREAM. With rate, the count is drawn first from
    a Poisson law of mean rate x (last - first) / 1000. The arrivals are then placed in [first, last) with
    at least min_gap cycles between them, and a height range draws every height last. With last given, the
    draws do not depend on the run's length, and a pulse drawn after the end never arrives."""
    first = int(train.get("first", 0))
    last = int(train.get("last", cycles))
    gap = -(-int(train.get("min_gap", 0)) // 2)
    rng = np.random.default_rng([int(train.get("seed", seed)), number, PULSE_STREAM])
    if ("count" in train) == ("rate" in train):
        raise ValueError(f"{where}: a pulse train needs count or rate")
    if "count" in train:
        count = int(train["count"])
    else:
        count = int(rng.poisson(float(train["rate"]) * max(last - first, 0) / PULSE_RATE_CYCLES))
    low = -(-first // 2)
    slots = -(-last // 2) - low
    free = slots - 1 - (count - 1) * gap
    if count < 0 or first < 0 or gap < 0 or (count and free < 0):
        raise ValueError(f"{where}: no room for {count} pulses {gap} channel samples apart in cycles "
                         f"{first} to {last}")
    if not count:
        return []
    samples = np.sort(rng.integers(0, free, count, endpoint=True)) + gap * np.arange(count) + low
    height = train.get("height")
    if isinstance(height, (list, tuple)):
        bounds = sorted(pulse_units(value) for value in height)
        heights = rng.integers(bounds[0], bounds[1], count, endpoint=True)
    elif height is not None:
        heights = [pulse_units(height)] * count
    else:
        raise ValueError(f"{where}: a pulse train needs a height")
    k = pulse_decay(train["decay"], where)
    return [(int(sample), int(value), k) for sample, value in zip(samples, heights)]


def plant_pulses(spec, number, cycles, seed=DEFAULT_SEED, tone=None):
    """Every pulse of plant number number that arrives within the run, the listed ones first, then those of
    its train, in arrival order."""
    where = f"plant {number}"
    if tone is None:
        tone = int(spec.get("tone", -1)) if "frequency" not in spec else -1
    drawn = listed_pulses(spec, where)
    if "pulse_train" in spec:
        drawn += train_pulses(spec["pulse_train"], number, cycles, seed, where)
    arrivals = sorted(range(len(drawn)), key=lambda index: (drawn[index][0], index))
    return [Pulse(tone, number, *drawn[index]) for index in arrivals if 2 * drawn[index][0] < cycles]


def pulse_totals(pulses, cycles):
    """{channel sample: sum of the pulses' x} at every channel sample from the first arrival on at which
    the sum can change: where a pulse is alive, and where one has just ended. Every other sum is zero."""
    totals = {}
    for pulse in pulses:
        sample = pulse.sample
        for x in pulse_values(pulse.height, pulse.decay, max(-(-cycles // 2) - sample, 0)):
            totals[sample] = totals.get(sample, 0) + x
            sample += 1
        if 2 * sample < cycles:
            totals.setdefault(sample, 0)
    return totals


def add_pulses(offsets, pulses, cycles):
    """The schedule of offset_schedule with the pulses added: a point at every cycle of the moves and at
    the first cycle of every channel sample where the pulses' sum can change, each with the moves' offset
    in force there plus the sum in bins."""
    totals = pulse_totals(pulses, cycles)
    merged = []
    number = 0
    for cycle in sorted({cycle for cycle, _ in offsets} | {2 * sample for sample in totals}):
        while number + 1 < len(offsets) and offsets[number + 1][0] <= cycle:
            number += 1
        merged.append((cycle, offsets[number][1] + totals.get(cycle // 2, 0) / (1 << PULSE_BITS)))
    return merged


def pulse_list(plants):
    """The pulses of every plant in arrival order (channel sample, then plant)."""
    return sorted((pulse for plant in plants for pulse in plant.pulses), key=lambda pulse: (pulse.sample, pulse.plant))


def case_pulses(case):
    """The pulses of a case after the random draws, without running it: a prepared case or its JSON object."""
    specs = case.get("converter", {}).get("plants", [])
    cycles = int(case["cycles"])
    seed = int(case.get("seed", DEFAULT_SEED))
    return sorted((pulse for number, spec in enumerate(specs) for pulse in plant_pulses(spec, number, cycles, seed)),
                  key=lambda pulse: (pulse.sample, pulse.plant))


def write_pulses(path, plants):
    """pulses.txt: <tone> <arrival cycle> <arrival channel sample> <height in 2^-16 bin> <k>, one line a
    pulse in arrival order, and an empty file without pulses."""
    with open(path, "w") as handle:
        for pulse in pulse_list(plants):
            handle.write(f"{pulse.tone} {pulse.cycle} {pulse.sample} {pulse.height} {pulse.decay}\n")


# Run one plant over a sample stream
def run_plant(plant, x_re, x_im, first=0, state=(0, 0)):
    """State r of samples first to first + len(x) - 1 (STATE_BITS fraction bits), from the state after
    sample first - 1: r[n] = sat32(rnd(p r[n-1] + g x[n] 2^STATE_BITS, POLE_BITS)), part by part.
    Returns both parts and the state after the last sample."""
    count = len(x_re)
    x_re = x_re.tolist() if isinstance(x_re, np.ndarray) else list(x_re)
    x_im = x_im.tolist() if isinstance(x_im, np.ndarray) else list(x_im)
    state_re = [0] * count
    state_im = [0] * count
    half = 1 << (POLE_BITS - 1)
    high = STATE_LIMIT - 1
    low = -STATE_LIMIT
    r_re, r_im = state
    last = first + count

    # Take only the blocks that reach the piece, since a pulse gives a block every channel sample
    blocks = plant.blocks
    begin = max(bisect_right(blocks, first, key=lambda block: 4 * block[0]) - 1, 0)
    stop = bisect_left(blocks, last, key=lambda block: 4 * block[0])
    for number in range(begin, stop):
        cycle, p_re, p_im, g_re, g_im = blocks[number]
        end = 4 * blocks[number + 1][0] if number + 1 < len(blocks) else last
        for n in range(max(4 * cycle, first), min(end, last)):
            u_re = x_re[n - first] << STATE_BITS
            u_im = x_im[n - first] << STATE_BITS
            if not (u_re or u_im or r_re or r_im):
                continue
            next_re = (p_re * r_re - p_im * r_im + g_re * u_re - g_im * u_im + half) >> POLE_BITS
            r_im = (p_re * r_im + p_im * r_re + g_re * u_im + g_im * u_re + half) >> POLE_BITS
            r_re = next_re
            if r_re > high or r_re < low:
                r_re = high if r_re > high else low
            if r_im > high or r_im < low:
                r_im = high if r_im > high else low
            state_re[n - first] = r_re
            state_im[n - first] = r_im
    return np.array(state_re, dtype=np.int64), np.array(state_im, dtype=np.int64), (r_re, r_im)


def plant_states(plant, x_re, x_im):
    """State r of every sample of a stream that starts at sample 0, with r[-1] = 0."""
    state_re, state_im, _ = run_plant(plant, x_re, x_im)
    return state_re, state_im


class PlantChain:
    """The plants of a run, applied to consecutive pieces of the sample stream from sample 0 on, each plant
    keeping its state from one piece to the next."""

    def __init__(self, plants):
        self.plants = list(plants)
        self.states = [(0, 0)] * len(self.plants)
        self.first = 0

    def apply(self, x_re, x_im):
        """y[n] = sat16(x[n] - sum over plants of rnd(r[n], STATE_BITS)) for the next len(x) samples, and where
        either part saturated."""
        x_re = np.asarray(x_re, dtype=np.int64)
        x_im = np.asarray(x_im, dtype=np.int64)
        total_re = np.zeros(len(x_re), dtype=np.int64)
        total_im = np.zeros(len(x_re), dtype=np.int64)
        for number, plant in enumerate(self.plants):
            state_re, state_im, self.states[number] = run_plant(plant, x_re, x_im, self.first, self.states[number])
            total_re += (state_re + (1 << (STATE_BITS - 1))) >> STATE_BITS
            total_im += (state_im + (1 << (STATE_BITS - 1))) >> STATE_BITS
        self.first += len(x_re)
        y_re = x_re - total_re
        y_im = x_im - total_im
        over = (y_re < -32768) | (y_re > 32767) | (y_im < -32768) | (y_im > 32767)
        return np.clip(y_re, -32768, 32767), np.clip(y_im, -32768, 32767), over


def apply_plants(x_re, x_im, plants):
    """The plants applied to a whole stream from sample 0."""
    return PlantChain(plants).apply(x_re, x_im)


def write_plants(path, plants):
    """The stimulus file of the converter model: one line per plant, then every block in cycle order."""
    lines = [f"plants {len(plants)}"]
    blocks = []
    for number, plant in enumerate(plants):
        lines.append(f"plant {number} {plant.tone} {len(plant.blocks)}")
        blocks += [(block[0], number) + tuple(block[1:]) for block in plant.blocks]
    for block in sorted(blocks):
        lines.append("block " + " ".join(str(value) for value in block))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# Predict the tone's response
def response(plant, frequency, cycle=0):
    """Steady-state gain 1 - g / (1 - p e^(-j 2 pi f)) of the block in force at cycle, from its integers."""
    _, p_re, p_im, g_re, g_im = plant.blocks[plant.block_at(cycle)]
    scale = float(1 << POLE_BITS)
    pole = complex(p_re, p_im) / scale
    coupling = complex(g_re, g_im) / scale
    return 1 - coupling / (1 - pole * np.exp(-2j * np.pi * np.asarray(frequency)))


def calibrate(plant, value, scale_shift, cycle=0, span=0.25, points=11, strict=True):
    """eta (two 16-bit signed parts) such that rnd(Im(eta x zs), 14) is 256 times the tone's detuning below
    its resonance in bins. value is the tone's I + jQ without the plant, and zs is that value through the
    plant, shifted right by scale_shift. e is zero at the resonance and its slope is fitted over +/- span
    bins. With strict, a plant whose e strays from 256 x detuning by more than 20% within +/- span raises."""
    offset = dict(plant.offsets)[plant.blocks[plant.block_at(cycle)][0]]
    centre = plant.resonance(offset)
    detuning = np.linspace(-span, span, points)
    level = value * response(plant, centre, cycle) / 2.0 ** scale_shift
    change = value * response(plant, centre - detuning * plant.bin, cycle) / 2.0 ** scale_shift - level
    slope = np.vdot(detuning, change) / np.vdot(detuning, detuning)

    # Solve Im(eta level) = 0 and Im(eta slope) = 256 x 2^14 per bin
    # A full-depth notch has almost no level, so the first row is dropped
    # when it is that small and the shortest eta is taken.
    system = np.array([[level.imag, level.real], [slope.imag, slope.real]])
    (eta_re, eta_im), *_ = np.linalg.lstsq(system, [0.0, 256.0 * (1 << ERROR_BITS)], rcond=1e-3)
    eta = (int(np.round(eta_re)), int(np.round(eta_im)))
    if max(abs(part) for part in eta) >= ETA_LIMIT:
        raise ValueError(f"plant on tone {plant.tone}: eta {eta} needs more than 16 bits, lower the scale shift")

    # Check the linear reading over the span
    reading = (eta[0] * (level + change).imag + eta[1] * (level + change).real) / (1 << ERROR_BITS)
    stray = np.abs(reading - 256 * detuning) - 0.2 * 256 * np.abs(detuning)
    if strict and stray.max() > 1:
        worst = int(np.argmax(stray))
        raise ValueError(f"plant on tone {plant.tone}: e reads {reading[worst]:.1f} at {detuning[worst]:+.2f} bins, "
                         f"more than 20% from {256 * detuning[worst]:.1f}; the plant is too asymmetric")
    return eta


def scale_shift(value, depth=1.0):
    """Smallest S that keeps every part of the tone's value through a plant of this depth within 16 bits,
    since the gain of a notch never exceeds 1 + depth."""
    peak = (1 + depth) * abs(value)
    shift = 0
    while peak / 2.0 ** shift >= 32767:
        shift += 1
    return shift


def error_signal(eta, i, q, shift):
    """e = sat16(rnd(re(eta) x im(zs) + im(eta) x re(zs), 14)) with zs = (sat16(I >>> S), sat16(Q >>> S))."""
    zs_re = int(np.clip(int(i) >> shift, -32768, 32767))
    zs_im = int(np.clip(int(q) >> shift, -32768, 32767))
    value = (eta[0] * zs_im + eta[1] * zs_re + (1 << (ERROR_BITS - 1))) >> ERROR_BITS
    return int(np.clip(value, -32768, 32767))


# Calibrate from the case itself
def tone_values(completed, tone):
    """Mean I + jQ of a tone over the completed windows with no window flag and no saturation."""
    values = [complex(int(entry["i"][tone]), int(entry["q"][tone])) for entry in completed
              if not entry["flags"] & 7 and not entry["saturated"][tone]]
    if not values:
        raise ValueError(f"tone {tone}: no clean window to calibrate from")
    return complex(np.mean(values))


def without_tracking(case):
    """A copy of a prepared case without plants, converter noise, glitches or tracking-page accesses."""
    plain = copy.deepcopy(case)
    converter = plain["converter"]
    converter.pop("plants", None)
    converter.update(noise_sigma=0.0, glitches=[], overloads=[])
    plain["accesses"] = [access for access in plain["accesses"]
                         if not TRACK_PAGE[0] <= access.address < TRACK_PAGE[1]
                         and access.address < TRACK_TONE_BASE]
    return plain


def calibrate_case(case, shift=None, progress=None):
    """eta and S for every plant of a prepared case that names a tone, from a run of the same case without
    plants, noise or tracking accesses. Returns {tone: (eta_re, eta_im)} and the shift used."""
    from .model import BlockModel
    from .noise import converter_plants

    plain = without_tracking(case)
    model = BlockModel(plain["tones"], plain["cycles"], plain["accesses"], plain["converter"], seed=plain["seed"],
                       progress=progress, pps=plain["pps"]).run()
    plants = [plant for plant in converter_plants(case["converter"], model.control, case["tones"], case["cycles"])
              if plant.tone >= 0]
    values = {plant.tone: tone_values(model.completed, plant.tone) for plant in plants}
    if shift is None:
        shift = max((scale_shift(values[plant.tone], plant.depth) for plant in plants), default=0)
    return {plant.tone: calibrate(plant, values[plant.tone], shift) for plant in plants}, shift
