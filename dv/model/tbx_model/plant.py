# Resonator plant
import copy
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


def resolve_plants(specs, frequencies, length, cycles):
    """Plants of a case. frequencies holds every tone's frequency from its table word (turns per converter
    sample) and length is the window length N that sets the bin, 1 / (8N) turn per converter sample."""
    plants = []
    for spec in specs:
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
        plant.offsets = offset_schedule(spec, cycles)
        for cycle, offset in plant.offsets:
            plant.blocks.append((cycle,) + coefficients(plant.resonance(offset), width, depth, phase, length))
        plants.append(plant)
    return plants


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
    edges = [4 * block[0] for block in plant.blocks[1:]] + [last]
    for (cycle, p_re, p_im, g_re, g_im), end in zip(plant.blocks, edges):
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
