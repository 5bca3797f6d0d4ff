# Converter noise, glitches and overloads
import numpy as np

from .plant import resolve_plants, table_frequencies


def converter_noise(cycles, converter, seed):
    samples = 4 * cycles
    rng = np.random.default_rng(seed)
    sigma = float(converter.get("noise_sigma", 0.0))
    if sigma > 0:
        re = np.round(rng.normal(0.0, sigma, samples))
        im = np.round(rng.normal(0.0, sigma, samples))
    else:
        re = np.zeros(samples)
        im = np.zeros(samples)

    # Add a constant offset
    re += int(converter.get("dc_re", 0))
    im += int(converter.get("dc_im", 0))

    # Add decaying glitches
    for glitch in converter.get("glitches", []):
        if "tone" in glitch:
            continue
        start = int(glitch["sample"])
        amplitude = float(glitch["amplitude"])
        decay = float(glitch.get("decay", 0.9))
        length = 1
        if 0 < decay < 1:
            length = int(np.ceil(np.log(0.5 / abs(amplitude)) / np.log(decay))) + 1 if abs(amplitude) > 0.5 else 1
        k = np.arange(max(length, 1))
        tail = np.round(amplitude * decay ** k)
        end = min(start + len(k), samples)
        if start < samples:
            re[start:end] += tail[:end - start]
            im[start:end] += tail[:end - start]

    re = np.clip(re, -32768, 32767).astype(np.int64)
    im = np.clip(im, -32768, 32767).astype(np.int64)
    over = np.zeros(samples, dtype=bool)

    # Drive overloads to full scale
    for overload in converter.get("overloads", []):
        start = int(overload["sample"])
        end = min(start + int(overload.get("length", 1)), samples)
        over[start:end] = True
        re[start:end] = 32767
        im[start:end] = 32767
    return re, im, over


# Resolve tone glitches to integer rotors
def tone_glitches(converter, control, tones):
    """Integer parameters of every glitch that names a tone: first converter sample, length, start value
    and rotor (Q15), taken from the tone's word in the window running at the glitch's cycle."""
    resolved = []
    for glitch in repeated(converter.get("glitches", [])):
        if "tone" not in glitch:
            continue
        tone = int(glitch["tone"])
        cycle = int(glitch["cycle"])
        amplitude = float(glitch["amplitude"])
        decay = float(glitch.get("decay", 0.999))
        if not 0 < decay < 1 or not 0 <= tone < tones:
            raise ValueError(f"glitch on tone {tone}: decay {decay} must lie in (0, 1) and the tone must exist")
        if "frequency" in glitch:
            frequency = float(glitch["frequency"])
        else:
            frequency = tone_frequency(control, tone, cycle // 2, tones)
        length = int(glitch.get("length", 0)) or int(np.ceil(np.log(0.5 / max(abs(amplitude), 0.5)) / np.log(decay))) + 1
        phase = 2 * np.pi * float(glitch.get("phase", 0.0))
        resolved.append({"sample": 4 * cycle, "length": length,
                         "start_re": int(np.round(amplitude * np.cos(phase))),
                         "start_im": int(np.round(amplitude * np.sin(phase))),
                         "rotor_re": int(np.round(32768 * decay * np.cos(2 * np.pi * frequency))),
                         "rotor_im": int(np.round(32768 * decay * np.sin(2 * np.pi * frequency)))})
    return resolved


def repeated(glitches):
    """Expand a glitch with repeat and every into that many copies, every cycles apart."""
    for glitch in glitches:
        if "tone" not in glitch:
            yield glitch
            continue
        for copy in range(int(glitch.get("repeat", 1))):
            yield dict(glitch, cycle=int(glitch["cycle"]) + copy * int(glitch.get("every", 0)))


def tone_frequency(control, tone, index, tones):
    """Frequency of a tone in turns per converter sample at generator index, from the window that runs
    there or, while idle, the last one started before it."""
    started = [window for window in control.windows if window.start <= index]
    if not started:
        raise ValueError(f"glitch on tone {tone} at generator index {index}: no window has started")
    params = control.params[started[-1].params]
    offset = int(params.word[tone]) % params.modulus / params.modulus
    if offset >= 0.5:
        offset -= 1.0
    channel = tone // (tones // 16)
    return channel / 16 + offset / 8


# Place the plants on their tones
def converter_plants(converter, control, tones, cycles):
    """Plants of the case's converter settings, placed from the tone words and N of the first landing, so a
    plant stays where the table put its tone while a sweep or the tracking loop moves the tone."""
    specs = converter.get("plants", [])
    if not specs:
        return []
    landed = [window for window in control.windows if control.landings and window.start == control.landings[0]]
    if not landed:
        raise ValueError("the case has plants, but no change lands to place them")
    params = control.params[landed[0].params]
    return resolve_plants(specs, table_frequencies(params.word, params.modulus, tones), params.modulus, cycles)


def glitch_samples(resolved, samples):
    """Sum of the tone glitches at every converter sample. Each term is z_(k+1) = rnd(z_k x rotor, 15)."""
    glitch_re = np.zeros(samples, dtype=np.int64)
    glitch_im = np.zeros(samples, dtype=np.int64)
    for glitch in resolved:
        z_re, z_im = glitch["start_re"], glitch["start_im"]
        r_re, r_im = glitch["rotor_re"], glitch["rotor_im"]
        first = glitch["sample"]
        for n in range(first, min(first + glitch["length"], samples)):
            glitch_re[n] += z_re
            glitch_im[n] += z_im
            z_re, z_im = ((z_re * r_re - z_im * r_im + 16384) >> 15, (z_re * r_im + z_im * r_re + 16384) >> 15)
    return glitch_re, glitch_im


def ready_pattern(cycles, ready, seed):
    rng = np.random.default_rng(seed + 7919)
    percent = float(ready.get("percent", 100)) if ready else 100.0
    pattern = rng.random(cycles) * 100 < percent
    for first, last in (ready or {}).get("stalls", []):
        pattern[max(first, 0):min(last, cycles)] = False
    return pattern
