# Resonator plant
import numpy as np
import pytest

from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.plant import (POLE_BITS, STATE_BITS, Plant, PlantChain, apply_plants, calibrate, calibrate_case,
                             coefficients, error_signal, plant_states, resolve_plants, response, tone_frequency,
                             tone_values)

LENGTH = 1024
TONES = 64


def one_plant(offset=0.3, width=3.0, depth=0.9, phase=0.0, moves=(), reference=0.1):
    spec = {"frequency": reference, "offset": offset, "width": width, "depth": depth, "phase": phase,
            "moves": list(moves)}
    return resolve_plants([spec], [], LENGTH, 100000)[0]


def float_output(plant, x):
    _, p_re, p_im, g_re, g_im = plant.blocks[0]
    pole = complex(p_re, p_im) / 2 ** POLE_BITS
    coupling = complex(g_re, g_im) / 2 ** POLE_BITS
    r = 0j
    out = np.zeros(len(x), dtype=complex)
    for n, value in enumerate(x):
        r = pole * r + coupling * value
        out[n] = value - r
    return out


def rounding_bound(plant):
    """Largest error of an output part: its own rounding plus the state's roundings through the pole."""
    _, p_re, p_im, _, _ = plant.blocks[0]
    radius = np.hypot(p_re, p_im) / 2 ** POLE_BITS
    return 0.5 + np.sqrt(0.5) * 2.0 ** -STATE_BITS / (1 - radius)


def sinusoid(frequency, amplitude, count):
    n = np.arange(count)
    wave = amplitude * np.exp(2j * np.pi * frequency * n)
    return np.round(wave.real).astype(np.int64), np.round(wave.imag).astype(np.int64)


def test_tone_frequency_rule():
    print("plant: tone frequencies from the channel centre and (w mod N) / N of a channel sample")
    assert tone_frequency(100, LENGTH, 2) == 2 / 16 + 100 / LENGTH / 8
    assert tone_frequency(900, LENGTH, 11) == 11 / 16 - 124 / LENGTH / 8
    assert tone_frequency(100 + 3 * LENGTH, LENGTH, 0) == 100 / LENGTH / 8
    assert tone_frequency(512, LENGTH, 4) == 4 / 16 - 0.5 / 8

    # Place a resonance 0.3 bins above a tone
    reference = tone_frequency(37, LENGTH, 5)
    plant = resolve_plants([{"tone": 1, "offset": 0.3}], [0.0, reference], LENGTH, 1000)[0]
    _, p_re, p_im, _, _ = plant.blocks[0]
    angle = np.angle(complex(p_re, p_im)) / (2 * np.pi)
    print(f"  resonance at {angle:.9f} turns, tone at {reference:.9f}, bin {1 / (8 * LENGTH):.9f}")
    assert abs((angle - reference) * 8 * LENGTH - 0.3) < 1e-5


def test_impulse_and_step_follow_the_float_recursion():
    print("plant: impulse, step and switched-on resonance within rounding of the float recursion")
    for width, depth, phase in ((3.0, 0.9, 0.0), (1.0, 1.0, 0.1), (6.0, 0.5, -0.2)):
        plant = one_plant(width=width, depth=depth, phase=phase)
        count = 30000
        bound = rounding_bound(plant)
        assert bound < 1
        burst = 8000 * np.exp(2j * np.pi * plant.resonance(0.3) * np.arange(count))
        for name, x in (("impulse", np.r_[20000 - 7000j, np.zeros(count - 1)]),
                        ("step", np.full(count, 3000 - 1000j)), ("resonance", burst)):
            x_re = np.round(x.real).astype(np.int64)
            x_im = np.round(x.imag).astype(np.int64)
            y_re, y_im, over = apply_plants(x_re, x_im, [plant])
            expected = float_output(plant, x_re + 1j * x_im)
            worst = max(np.abs(y_re - expected.real).max(), np.abs(y_im - expected.imag).max())
            removed = np.abs((x_re - y_re) + 1j * (x_im - y_im)).max()
            print(f"  width {width}, depth {depth}, phase {phase}: {name} off by {worst:.3f} at most, "
                  f"bound {bound:.3f}, up to {removed:.0f} removed")
            assert worst <= bound
            assert not over.any()
            if name != "step":
                assert removed > 5

        # Check the depth reached on resonance
        tail = np.abs(y_re + 1j * y_im)[-500:] / 8000
        assert np.all(np.abs(tail - abs(1 - depth * np.exp(2j * np.pi * phase))) < 2e-3)


def test_notch_depth_width_and_position():
    print("plant: steady-state gain of sinusoids around the resonance")
    plant = one_plant(offset=0.3, width=3.0, depth=0.9)
    centre = plant.resonance(0.3)
    settle = 12000
    count = settle + 8192
    measured = {}
    for detuning in (-1.5, -0.1, -0.05, 0.0, 0.05, 0.1, 1.5, 4.0):
        frequency = centre + detuning * plant.bin
        x_re, x_im = sinusoid(frequency, 12000, count)
        y_re, y_im, _ = apply_plants(x_re, x_im, [plant])
        x = (x_re + 1j * x_im)[settle:]
        y = (y_re + 1j * y_im)[settle:]
        measured[detuning] = np.vdot(x, y) / np.vdot(x, x)
        predicted = response(plant, frequency)
        print(f"  {detuning:+.2f} bins: gain {abs(measured[detuning]):.4f}, predicted {abs(predicted):.4f}")
        assert abs(measured[detuning] - predicted) < 2e-3

    # Check the depth, the half width and the centre
    assert abs(abs(measured[0.0]) - 0.1) < 2e-3
    for side in (-1.5, 1.5):
        assert abs(abs(1 - measured[side]) - 0.9 / np.sqrt(2)) < 5e-3
    gains = [abs(measured[detuning]) for detuning in (-0.1, -0.05, 0.0, 0.05, 0.1)]
    assert int(np.argmin(gains)) == 2
    assert abs(measured[4.0]) > 0.9


def test_step_and_ramp_land_at_their_cycles():
    print("plant: a step lands at sample 4 x cycle, a ramp moves every 8 cycles to its target")
    rng = np.random.default_rng(5)
    count = 4 * 4000
    x_re = rng.integers(-3000, 3000, count)
    x_im = rng.integers(-3000, 3000, count)
    still = plant_states(one_plant(offset=0.3), x_re, x_im)
    for cycle in (1000, 1001, 2345):
        moved = plant_states(one_plant(offset=0.3, moves=[{"cycle": cycle, "offset": 1.6}]), x_re, x_im)
        first = int(np.nonzero((moved[0] != still[0]) | (moved[1] != still[1]))[0][0])
        print(f"  step at cycle {cycle}: first state that differs is sample {first}")
        assert first == 4 * cycle

    plant = one_plant(offset=-1.0, moves=[{"cycle": 600, "offset": 1.0, "ramp": 100},
                                          {"cycle": 800, "offset": 0.5}])
    assert [cycle for cycle, _ in plant.offsets] == [0, 608, 616, 624, 632, 640, 648, 656, 664, 672, 680, 688, 696,
                                                     700, 800]
    for cycle, offset in plant.offsets[1:-2]:
        assert abs(offset - (-1.0 + 2.0 * (cycle - 600) / 100)) < 1e-12
    assert plant.offsets[-2] == (700, 1.0) and plant.offsets[-1] == (800, 0.5)
    ramped = plant_states(plant, x_re, x_im)
    before = plant_states(one_plant(offset=-1.0), x_re, x_im)
    first = int(np.nonzero(ramped[0] != before[0])[0][0])
    print(f"  ramp from cycle 600: first state that differs is sample {first}")
    assert first == 4 * 608


def reference_plants(blocks_of, x_re, x_im):
    """The stated arithmetic, one sample and one plant at a time."""
    states = [[0, 0] for _ in blocks_of]
    y_re, y_im, over = [], [], []
    for n, (u_re, u_im) in enumerate(zip(x_re.tolist(), x_im.tolist())):
        total_re = total_im = 0
        for k, blocks in enumerate(blocks_of):
            _, p_re, p_im, g_re, g_im = [block for block in blocks if 4 * block[0] <= n][-1]
            r_re, r_im = states[k]
            a_re = p_re * r_re - p_im * r_im + (g_re * u_re - g_im * u_im) * 2 ** 14
            a_im = p_re * r_im + p_im * r_re + (g_re * u_im + g_im * u_re) * 2 ** 14
            r_re = min(max((a_re + 2 ** 29) // 2 ** 30, -2 ** 31), 2 ** 31 - 1)
            r_im = min(max((a_im + 2 ** 29) // 2 ** 30, -2 ** 31), 2 ** 31 - 1)
            states[k] = [r_re, r_im]
            total_re += (r_re + 2 ** 13) // 2 ** 14
            total_im += (r_im + 2 ** 13) // 2 ** 14
        out_re, out_im = u_re - total_re, u_im - total_im
        over.append(not (-32768 <= out_re <= 32767 and -32768 <= out_im <= 32767))
        y_re.append(min(max(out_re, -32768), 32767))
        y_im.append(min(max(out_im, -32768), 32767))
    return np.array(y_re), np.array(y_im), np.array(over), states


def test_plants_follow_the_stated_arithmetic():
    print("plant: several plants, a saturated output and a saturated state against the stated arithmetic")
    rng = np.random.default_rng(11)
    count = 4 * 1500
    x_re = rng.integers(-32768, 32768, count)
    x_im = rng.integers(-32768, 32768, count)
    x_re[2000:2400] = 32767
    x_im[2000:2400] = -32768
    plants = [one_plant(offset=0.2, moves=[{"cycle": 300, "offset": -2.0, "ramp": 200}]),
              one_plant(offset=0.0, width=1.0, depth=1.0, phase=0.3, reference=0.25)]

    # Make one plant whose state saturates
    p_re, p_im, _, _ = coefficients(0.0, 0.5, 1.0, 0.0, LENGTH)
    loud = Plant(-1, 0.0, 1 / (8 * LENGTH), 0.5, 1.0, 0.0, [(0, p_re, p_im, 1 << 30, 0), (900, p_re, p_im, 0, 0)],
                 [(0, 0.0), (900, 0.0)])
    plants.append(loud)
    y_re, y_im, over = apply_plants(x_re, x_im, plants)
    ref_re, ref_im, ref_over, _ = reference_plants([plant.blocks for plant in plants], x_re, x_im)
    saturated = plant_states(loud, x_re, x_im)[0]
    print(f"  {int(over.sum())} saturated outputs, state at its limit on {int((np.abs(saturated) >= 2 ** 31 - 1).sum())} "
          f"samples")
    assert np.array_equal(y_re, ref_re) and np.array_equal(y_im, ref_im) and np.array_equal(over, ref_over)
    assert over.any() and (np.abs(saturated) >= 2 ** 31 - 1).any()


def test_pieces_continue_the_stream():
    print("plant: a stream applied in pieces equals the whole stream")
    rng = np.random.default_rng(17)
    count = 4 * 3000
    x_re = rng.integers(-20000, 20000, count)
    x_im = rng.integers(-20000, 20000, count)
    plants = [one_plant(offset=0.2, moves=[{"cycle": 700, "offset": -1.0, "ramp": 600}]),
              one_plant(offset=0.5, width=1.0, depth=1.0, moves=[{"cycle": 1501, "offset": 2.0}], reference=-0.2)]
    whole = apply_plants(x_re, x_im, plants)
    chain = PlantChain(plants)
    cuts = [0, 1, 2799, 2800, 4004, 6001, 6003, 9000, count]
    pieces = [chain.apply(x_re[low:high], x_im[low:high]) for low, high in zip(cuts, cuts[1:])]
    for part in range(3):
        assert np.array_equal(np.concatenate([piece[part] for piece in pieces]), whole[part])
    print(f"  {len(pieces)} pieces, {count} samples, equal")


# Run a small case in ADC mode
def adc_case(plants, cycles=24000, noise=2.0):
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH}, {"cycle": 12, "write": "FE_CONTROL", "data": 0},
           {"cycle": 14, "write": "DELAY", "data": 53}, {"cycle": 700, "write": "COMMIT", "data": 3},
           {"cycle": 1200, "write": "CONTROL", "data": 1}]
    return prepare_case({"tones": TONES, "seed": 3, "cycles": cycles,
                         "converter": {"delay": 80, "noise_sigma": noise, "plants": plants},
                         "tone_set": {"kind": "random", "count": TONES, "amp": 2, "avoid_odd_harmonics": 15},
                         "ops": ops})


def run_case(case):
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], seed=case["seed"],
                      progress=None, pps=case["pps"]).run()


def test_calibration_reads_the_detuning():
    print("plant: e from the calibrated eta against the detuning in the model's frames")
    detunings = {3: -0.4, 12: -0.15, 22: 0.0, 35: 0.1, 47: 0.25, 58: 0.4}
    plants = [{"tone": tone, "offset": offset, "width": 3.0, "depth": 0.9, "phase": 0.01 if tone == 35 else 0.0}
              for tone, offset in detunings.items()]
    case = adc_case(plants)
    etas, shift = calibrate_case(case)
    assert (etas, shift) == calibrate_case(case)
    print(f"  scale shift {shift}, eta {etas}")

    model = run_case(case)
    for tone, detuning in detunings.items():
        errors = [error_signal(etas[tone], entry["i"][tone], entry["q"][tone], shift) for entry in model.completed
                  if not entry["flags"] & 7]
        mean = float(np.mean(errors))
        print(f"  tone {tone}: detuning {detuning:+.2f} bins, e {mean:+.1f} (256 x detuning {256 * detuning:+.1f}) "
              f"over {len(errors)} windows")
        assert len(errors) >= 8
        assert abs(mean - 256 * detuning) <= max(0.2 * abs(256 * detuning), 0.05 * 256)

    # Check that the plants reached the frames at all
    plain = run_case(adc_case([]))
    for tone in detunings:
        ratio = abs(tone_values(model.completed, tone)) / abs(tone_values(plain.completed, tone))
        assert ratio < 0.7


def test_calibration_of_a_lone_plant():
    print("plant: eta reads the detuning of a symmetric notch and refuses a lopsided one")
    value = 19844 * np.exp(0.7j)
    grid = np.linspace(-0.4, 0.4, 9)
    for depth in (0.6, 0.9, 1.0):
        plant = one_plant(offset=0.0, width=3.0, depth=depth)
        eta = calibrate(plant, value, 1)
        z = value * response(plant, plant.resonance(0.0) - grid * plant.bin)
        readings = [error_signal(eta, int(part.real), int(part.imag), 1) for part in z]
        print(f"  depth {depth}: eta {eta}, e {readings}")
        assert readings[4] == 0
        assert all(abs(e - 256 * d) <= 0.06 * 256 * abs(d) + 1 for e, d in zip(readings, grid))
    with pytest.raises(ValueError, match="too asymmetric"):
        calibrate(one_plant(offset=0.0, width=3.0, depth=0.9, phase=0.04), value, 1)
    with pytest.raises(ValueError, match="16 bits"):
        calibrate(one_plant(offset=0.0, width=3.0, depth=0.9), value, 8)
