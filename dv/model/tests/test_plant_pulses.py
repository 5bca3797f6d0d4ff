# Photon pulses in the resonator plant
import json
import os

import numpy as np
import pytest

from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.plant import (PULSE_BITS, Pulse, PlantChain, apply_plants, case_pulses, coefficients, offset_schedule,
                             plant_states, pulse_list, pulse_step, pulse_units, pulse_values, resolve_plants,
                             write_plants, write_pulses)

LENGTH = 1024
TONES = 64
UNIT = 1 << PULSE_BITS
CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))), "tests", "cases")


def one_plant(cycles=100000, seed=1, reference=0.1, **fields):
    spec = dict({"frequency": reference, "offset": 0.3, "width": 6.0, "depth": 0.9}, **fields)
    return resolve_plants([spec], [], LENGTH, cycles, seed)[0]


def stated_decay(height, k, count):
    """x of count channel samples from the arrival as the README states it, one sample at a time."""
    values = []
    x = height
    for _ in range(count):
        values.append(x)
        step = x // 2 ** k
        x = x - step if step != 0 else 0
    return values


def blocks_without_pulses(spec, cycles):
    """The blocks of a plant by the code path that knows no pulses: the moves' schedule and its coefficients."""
    return [(cycle,) + coefficients(spec["frequency"] + offset / (8 * LENGTH), float(spec.get("width", 3.0)),
                                    float(spec.get("depth", 0.9)), float(spec.get("phase", 0.0)), LENGTH)
            for cycle, offset in offset_schedule(spec, cycles)]


def test_decay_arithmetic():
    print("plant pulses: x - (x >>> k) every channel sample, in 2^-16 bin, to zero")
    assert pulse_units(-3.0) == -3 * UNIT and pulse_units(0.5) == UNIT // 2 and pulse_units(1e-6) == 0
    assert pulse_step(-1, 8) == 0 and pulse_step(-256, 8) == -255 and pulse_step(-257, 8) == -255
    assert pulse_step(255, 8) == 0 and pulse_step(256, 8) == 255 and pulse_step(511, 8) == 510
    assert pulse_step(5, 0) == 0 and pulse_step(-5, 0) == 0
    for height in (3 * UNIT, -3 * UNIT, UNIT // 3, -12345, 1, -1, 2 ** 20 + 17):
        for k in (0, 1, 4, 8, 9, 10):
            values = pulse_values(height, k)
            assert values == stated_decay(height, k, len(values) + 1)[:len(values)]
            assert stated_decay(height, k, len(values) + 1)[-1] == 0
            assert values[0] == height and all(value != 0 for value in values)
            assert all(abs(after) <= abs(before) for before, after in zip(values, values[1:]))

            # A positive x ends below 2^k, a negative one climbs to -1
            if height > 0:
                assert 0 < values[-1] < 2 ** k or k == 0
            else:
                assert values[-1] == -1 or k == 0

            # The floor of each step keeps x within 2^k of the exact exponential
            exact = height * (1 - 2.0 ** -k) ** np.arange(len(values))
            assert np.abs(np.array(values) - exact).max() <= 2 ** k
        print(f"  height {height}: {len(pulse_values(height, 9))} channel samples at k = 9")

    # A pulse of 3 bins at k = 9 falls to 1/e in about 2^9 channel samples
    values = pulse_values(-3 * UNIT, 9)
    below = next(number for number, value in enumerate(values) if abs(value) < 3 * UNIT / np.e)
    assert abs(below - 512) <= 1
    assert pulse_values(-3 * UNIT, 9, 100) == values[:100]


def test_pulse_blocks_follow_the_decay():
    print("plant pulses: a block every channel sample while a pulse lives, back to the plain block after it")
    plant = one_plant(pulses=[{"sample": 300, "height": 2.5, "decay": 5}, {"cycle": 1001, "height": -1.0, "decay": 4}])
    plain = one_plant()
    assert [(pulse.sample, pulse.cycle, pulse.height, pulse.decay) for pulse in plant.pulses] == \
        [(300, 600, 5 * UNIT // 2, 5), (501, 1002, -UNIT, 4)]
    first = pulse_values(5 * UNIT // 2, 5)
    second = pulse_values(-UNIT, 4)
    totals = {}
    for start, values in ((300, first), (501, second)):
        for number, value in enumerate(values):
            totals[start + number] = totals.get(start + number, 0) + value
    ends = {300 + len(first), 501 + len(second)}
    cycles = [0] + sorted(2 * sample for sample in set(totals) | ends)
    assert [block[0] for block in plant.blocks] == cycles
    for (cycle, offset), block in zip(plant.offsets, plant.blocks):
        assert offset == 0.3 + totals.get(cycle // 2, 0) / UNIT
        assert block[1:] == coefficients(plant.resonance(offset), 6.0, 0.9, 0.0, LENGTH)
    assert plant.blocks[-1][1:] == plain.blocks[0][1:]
    print(f"  {len(plant.blocks)} blocks, the last at cycle {plant.blocks[-1][0]}")

    # A positive height moves the resonance up, a negative one down
    angle = [np.angle(complex(block[1], block[2])) for block in plant.blocks]
    assert angle[1] > angle[0] and min(angle) < angle[0]
    assert np.angle(complex(*plant.blocks[cycles.index(1002)][1:3])) < \
        np.angle(complex(*plant.blocks[cycles.index(1000)][1:3]))

    # Pulses that end after the run are cut there
    short = one_plant(cycles=700, pulses=[{"sample": 300, "height": 2.5, "decay": 5}])
    assert short.blocks[-1][0] == 698 and short.offsets == plant.offsets[:len(short.offsets)]
    assert one_plant(cycles=600, pulses=[{"sample": 300, "height": 2.5, "decay": 5}]).pulses == []


def test_pulses_merge_with_steps_and_ramps():
    print("plant pulses: the pulse offset adds to the moves' offset, sample by sample, against the stated rule")
    moves = [{"cycle": 301, "offset": -1.0}, {"cycle": 1100, "offset": 2.0, "ramp": 403}]
    pulses = [{"sample": 120, "height": -3.0, "decay": 6}, {"sample": 140, "height": 1.25, "decay": 4},
              {"cycle": 1203, "height": -2.0, "decay": 7}, {"sample": 140, "height": 0.5, "decay": 3}]
    cycles = 3000
    plant = one_plant(cycles=cycles, moves=moves, pulses=pulses)
    plain = one_plant(cycles=cycles, moves=moves)

    # Offset of every cycle from the moves in force and every pulse's own decay
    offset = np.zeros(cycles)
    for cycle, value in plain.offsets:
        offset[cycle:] = value
    units = np.zeros(cycles, dtype=np.int64)
    for entry in pulses:
        sample = entry["sample"] if "sample" in entry else (entry["cycle"] + 1) // 2
        values = stated_decay(pulse_units(entry["height"]), entry["decay"], cycles)
        for number in range(sample, cycles // 2):
            units[2 * number:2 * number + 2] += values[number - sample]
    stated = offset + units / UNIT
    for number, (cycle, value) in enumerate(plant.offsets):
        end = plant.offsets[number + 1][0] if number + 1 < len(plant.offsets) else cycles
        assert np.all(stated[cycle:end] == value), f"cycle {cycle}"
    assert {cycle for cycle, _ in plain.offsets} <= {cycle for cycle, _ in plant.offsets}
    assert all(cycle % 2 == 0 for cycle, _ in plant.offsets if cycle not in dict(plain.offsets))
    print(f"  {len(plant.blocks)} blocks against {len(plain.blocks)} without pulses, every cycle as stated")

    # Run it, in pieces too, and compare with the plant rebuilt from the stated offsets cycle by cycle
    rng = np.random.default_rng(23)
    x_re = rng.integers(-20000, 20000, 4 * cycles)
    x_im = rng.integers(-20000, 20000, 4 * cycles)
    rebuilt = one_plant(cycles=cycles)
    rebuilt.blocks = [(cycle,) + coefficients(plant.resonance(stated[cycle]), 6.0, 0.9, 0.0, LENGTH)
                      for cycle in range(cycles)]
    whole = apply_plants(x_re, x_im, [plant, plain])
    reference = apply_plants(x_re, x_im, [rebuilt, plain])
    for part in range(3):
        assert np.array_equal(whole[part], reference[part])
    chain = PlantChain([plant, plain])
    cuts = [0, 3, 480, 481, 4000, 4007, 8190, 4 * cycles]
    pieces = [chain.apply(x_re[low:high], x_im[low:high]) for low, high in zip(cuts, cuts[1:])]
    for part in range(3):
        assert np.array_equal(np.concatenate([piece[part] for piece in pieces]), whole[part])
    differ = np.nonzero(plant_states(plant, x_re, x_im)[0] != plant_states(plain, x_re, x_im)[0])[0]
    assert differ[0] == 8 * 120


def train_case(seed=7, trains=None, cycles=40000):
    trains = trains or [{"first": 1000, "last": 30000, "count": 6, "height": [-4, -1], "decay": 9, "min_gap": 3000}]
    plants = [{"tone": 5 + 10 * number, "width": 6.0, "pulse_train": train} for number, train in enumerate(trains)]
    return {"tones": TONES, "seed": seed, "cycles": cycles, "converter": {"plants": plants}}


def test_random_train_is_reproducible():
    print("plant pulses: a random train drawn from the case seed and the plant number, the same every time")
    train = {"first": 1001, "last": 30000, "count": 6, "height": [-4, -1], "decay": 9, "min_gap": 3000}
    case = train_case(trains=[train, train])
    drawn = case_pulses(case)
    assert drawn == case_pulses(json.loads(json.dumps(case))) == case_pulses(prepare_case(case))
    for number in range(2):
        own = [pulse for pulse in drawn if pulse.plant == number]
        arrivals = [pulse.cycle for pulse in own]
        print(f"  plant {number}: arrivals at cycle {arrivals}, heights {[pulse.height for pulse in own]}")
        assert len(own) == 6 and all(pulse.tone == 5 + 10 * number and pulse.decay == 9 for pulse in own)
        assert all(1001 <= cycle < 30000 for cycle in arrivals)
        assert all(after - before >= 3000 for before, after in zip(arrivals, arrivals[1:]))
        assert all(-4 * UNIT <= pulse.height <= -UNIT for pulse in own)
    assert [pulse.cycle for pulse in drawn if pulse.plant == 0] != [pulse.cycle for pulse in drawn if pulse.plant == 1]

    # The case seed, or the train's own seed in its place
    other = case_pulses(train_case(seed=8, trains=[train, train]))
    assert [pulse.cycle for pulse in other] != [pulse.cycle for pulse in drawn]
    assert [pulse for pulse in case_pulses(prepare_case(train_case(seed=3, trains=[dict(train, seed=7)])))] == \
        [pulse for pulse in drawn if pulse.plant == 0]

    # The block model draws the same train as the listing
    prepared = prepare_case(case)
    plants = resolve_plants(prepared["converter"]["plants"], np.linspace(0.0, 0.9, TONES), LENGTH, case["cycles"])
    assert pulse_list(plants) == case_pulses(prepared)

    # A rate draws the count from a Poisson law
    counts = [len(case_pulses(train_case(seed=seed, trains=[{"first": 0, "last": 20000, "rate": 0.5, "height": -2,
                                                               "decay": 8}]))) for seed in range(200)]
    print(f"  rate 0.5 per 1,000 cycles over 20,000 cycles: mean count {np.mean(counts):.2f} over 200 seeds")
    assert abs(np.mean(counts) - 10) < 1 and len(set(counts)) > 5
    tight = case_pulses(train_case(trains=[{"first": 0, "last": 20, "count": 10, "height": 1, "decay": 8,
                                            "min_gap": 2}]))
    assert [pulse.sample for pulse in tight] == list(range(10))
    with pytest.raises(ValueError, match="no room"):
        case_pulses(train_case(trains=[{"first": 0, "last": 20, "count": 11, "height": 1, "decay": 8, "min_gap": 2}]))


def adc_case(plants, cycles=12000):
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH}, {"cycle": 12, "write": "FE_CONTROL", "data": 0},
           {"cycle": 14, "write": "DELAY", "data": 53}, {"cycle": 700, "write": "COMMIT", "data": 3},
           {"cycle": 1200, "write": "CONTROL", "data": 1}]
    case = prepare_case({"tones": TONES, "seed": 3, "cycles": cycles,
                         "converter": {"delay": 80, "noise_sigma": 2.0, "plants": plants},
                         "tone_set": {"kind": "random", "count": TONES, "amp": 2, "avoid_odd_harmonics": 15},
                         "ops": ops})
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], seed=case["seed"],
                      progress=None, pps=case["pps"]).run()


def test_plant_without_pulses_is_unchanged(tmp_path):
    print("plant pulses: a plant without pulses gives the blocks, plant.txt and ADC words of the path without them")
    spec = {"frequency": 0.1, "offset": 0.3, "width": 6.0, "depth": 0.9, "phase": 0.01,
            "moves": [{"cycle": 301, "offset": -1.0}, {"cycle": 1100, "offset": 2.0, "ramp": 403}]}
    none = [spec, dict(spec, pulses=[]), dict(spec, pulse_train={"count": 0, "height": 1, "decay": 8}),
            dict(spec, pulses=[{"cycle": 3000, "height": 2.0, "decay": 8}]),
            dict(spec, pulse_train={"first": 3000, "last": 4000, "count": 3, "height": 1, "decay": 8})]
    for variant in none:
        plant = resolve_plants([variant], [], LENGTH, 3000)[0]
        assert plant.pulses == [] and plant.blocks == blocks_without_pulses(spec, 3000)
        assert plant.offsets == offset_schedule(spec, 3000)
        write_plants(tmp_path / "plant.txt", [plant])
        write_pulses(tmp_path / "pulses.txt", [plant])
        lines = (tmp_path / "plant.txt").read_text().splitlines()
        assert lines[:2] == ["plants 1", f"plant 0 -1 {len(plant.blocks)}"]
        assert lines[2:] == ["block " + " ".join(map(str, (block[0], 0) + block[1:]))
                             for block in blocks_without_pulses(spec, 3000)]
        assert (tmp_path / "pulses.txt").read_text() == ""

    # Every shipped case with plants: the blocks of the path without pulses
    shipped = 0
    for name in sorted(os.listdir(CASES)):
        with open(os.path.join(CASES, name)) as handle:
            case = json.load(handle)
        specs = case.get("converter", {}).get("plants", [])
        if not specs or any("pulses" in spec or "pulse_train" in spec for spec in specs):
            continue
        shipped += 1
        prepared = prepare_case(case)
        assert prepared["converter"]["plants"] == specs
        frequencies = np.arange(case.get("tones", 64)) / case.get("tones", 64) - 0.5
        for spec, plant in zip(specs, resolve_plants(specs, frequencies, LENGTH, case["cycles"], case.get("seed", 1))):
            reference = spec if "frequency" in spec else dict(spec, frequency=float(frequencies[spec["tone"]]))
            assert plant.pulses == [] and plant.blocks == blocks_without_pulses(reference, case["cycles"])
    print(f"  {shipped} shipped cases with plants and no pulses")
    assert shipped >= 10

    # A whole run: the same ADC words, and with a pulse the same until it arrives
    plain = adc_case([{"tone": 12, "offset": 0.2, "width": 6.0}])
    late = adc_case([{"tone": 12, "offset": 0.2, "width": 6.0, "pulses": [{"sample": 6000, "height": -2, "decay": 8}],
                      "pulse_train": {"first": 12001, "last": 14000, "count": 2, "height": 1, "decay": 8}}])
    pulsed = adc_case([{"tone": 12, "offset": 0.2, "width": 6.0,
                        "pulses": [{"sample": 3000, "height": -2, "decay": 8}]}])
    for part in ("adc_re", "adc_im", "adc_ovr"):
        assert np.array_equal(getattr(plain, part), getattr(late, part))
    assert [plant.blocks for plant in plain.plants] == [plant.blocks for plant in late.plants]
    differ = np.nonzero((plain.adc_re != pulsed.adc_re) | (plain.adc_im != pulsed.adc_im))[0]
    print(f"  a pulse at channel sample 3000 first changes ADC sample {differ[0]}")
    assert differ[0] >= 4 * 6000 and differ[0] < 4 * 6000 + 400

    # The pulse reaches the tone's records in the window it arrives in, and not before
    changed = [entry["window"].sequence for entry, other in zip(plain.completed, pulsed.completed)
               if entry["i"][12] != other["i"][12] or entry["q"][12] != other["q"][12]]
    hit = [entry["window"].sequence for entry in plain.completed
           if 2 * entry["window"].start <= 6000 < 2 * entry["window"].start + 2 * entry["window"].length]
    assert changed and min(changed) == hit[0]


def test_pulses_file(tmp_path):
    print("plant pulses: pulses.txt lists every pulse in arrival order")
    plants = resolve_plants([{"tone": 3, "pulses": [{"sample": 900, "height": -1.5, "decay": 9}],
                              "pulse_train": {"first": 100, "last": 2000, "count": 2, "height": 2, "decay": 8}},
                             {"frequency": 0.3, "pulses": [{"cycle": 901, "height": 0.25, "decay": 10}]}],
                            np.zeros(TONES), LENGTH, 4000, 11)
    write_pulses(tmp_path / "pulses.txt", plants)
    rows = [list(map(int, line.split())) for line in (tmp_path / "pulses.txt").read_text().splitlines()]
    print("  " + "; ".join(" ".join(map(str, row)) for row in rows))
    assert len(rows) == 4 and rows == sorted(rows, key=lambda row: row[2])
    assert [3, 1800, 900, -3 * UNIT // 2, 9] in rows and [-1, 902, 451, UNIT // 4, 10] in rows
    assert all(row[1] == 2 * row[2] for row in rows)
    assert [Pulse(row[0], 0 if row[0] == 3 else 1, row[2], row[3], row[4]) for row in rows] == pulse_list(plants)
