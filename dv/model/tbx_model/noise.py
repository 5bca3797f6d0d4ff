# Converter noise, glitches and overloads
import numpy as np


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

    # Add decaying glitches
    for glitch in converter.get("glitches", []):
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


def ready_pattern(cycles, ready, seed):
    rng = np.random.default_rng(seed + 7919)
    percent = float(ready.get("percent", 100)) if ready else 100.0
    pattern = rng.random(cycles) * 100 < percent
    for first, last in (ready or {}).get("stalls", []):
        pattern[max(first, 0):min(last, cycles)] = False
    return pattern
