# PPS expectation, load transient and DC update at a counter load
import numpy as np
import pytest

from tbx_model import BlockModel
from tbx_model import pps as pps_rules
from tbx_model.case import prepare_case
from tbx_model.control import Control
from tbx_model.pps import Pps, Segment

PERIOD = 20000
PERIOD_CYCLES = PERIOD // 4
LOAD = 0x1000


def pps_ops(width, tolerance, load=LOAD):
    return [{"cycle": 14, "write": "PPS_WIDTH", "data": width},
            {"cycle": 16, "write": "PPS_PERIOD", "data": PERIOD},
            {"cycle": 18, "write": "PPS_TOLERANCE", "data": tolerance},
            {"cycle": 20, "write": "PPS_LOAD_LO", "data": load},
            {"cycle": 24, "write": "PPS_CONFIG", "data": 0x301}]


def start_case(width, tolerance, pulses, cycles, extra=(), converter=None, fe_control=1):
    ops = pps_ops(width, tolerance) + [{"cycle": 10, "write": "N_NEXT", "data": 1024},
                                       {"cycle": 12, "write": "FE_CONTROL", "data": fe_control},
                                       {"cycle": 700, "write": "COMMIT", "data": 3},
                                       {"cycle": 2000, "write": "PPS_CONTROL", "data": 1}] + list(extra)
    case = {"tones": 64, "cycles": cycles, "ops": sorted(ops, key=lambda op: op["cycle"]),
            "tone_set": {"kind": "random", "bank": 1, "amp": 2, "n": 1024},
            "pps": {"pulses": [{"cycle": cycle, "width": pulse_width} for cycle, pulse_width in pulses]}}
    if converter:
        case["converter"] = converter
    return prepare_case(case)


def run_control(case):
    control = Control(case["tones"], (case["cycles"] + 1) // 2 + 64, case["accesses"], case["pps"])
    return control.run()


def run_model(case):
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], seed=case["seed"],
                      progress=None, pps=case["pps"]).run()


# Expected time after an armed start
@pytest.mark.parametrize("width", [0, 1, 8, 40, 200])
def test_expected_time_after_start(width):
    effective = max(width, 1)
    print(f"pps: W = {width}, a pulse one period after the start pulse lands on E with tolerance 0")
    lock, start = 1000, 1000 + PERIOD_CYCLES
    pulses = [(lock, effective + 4), (start, effective + 4), (start + PERIOD_CYCLES, effective + 4),
              (start + 2 * PERIOD_CYCLES, effective + 4)]
    pps = run_control(start_case(width, 0, pulses, start + 2 * PERIOD_CYCLES + 1000)).pps
    load = pps.loads[0]
    assert load["decided"] == start + effective and load["cycle"] == start + effective + 4
    decided = [cycle + effective for cycle, _ in pulses]
    assert pps.events["PPS_PULSES"] == decided
    assert pps.events["PPS_OUTSIDE"] == [] and pps.events["PPS_MISSES"] == []

    # Stop before the next pulse to see E and the capture of the start pulse
    before = run_control(start_case(width, 0, pulses[:2], start + 100)).pps
    assert before.expected == LOAD - 4 * (effective + 3) + PERIOD
    assert before.capture == 4 * (start + 1)
    assert before.start_pulse_time(LOAD) == LOAD - 4 * (effective + 3)
    print(f"  load in cycle {load['cycle']}, E = {before.expected}, capture {before.capture}")

    # Capture the next pulse on the new scale
    assert pps.capture == LOAD - 4 * (effective + 3) + 2 * PERIOD


@pytest.mark.parametrize("width", [1, 40])
@pytest.mark.parametrize("tolerance", [0, 8])
def test_window_edges_after_start(width, tolerance):
    print(f"pps: W = {width}, tolerance {tolerance}, pulses at the window edges after the load")
    start = 1000 + PERIOD_CYCLES
    edge = tolerance // 4
    for offset, inside in ((-edge, True), (edge, True), (-edge - 1, False), (edge + 1, False)):
        pulses = [(1000, width + 2), (start, width + 2), (start + PERIOD_CYCLES + offset, width + 2)]
        pps = run_control(start_case(width, tolerance, pulses, start + PERIOD_CYCLES + 1000)).pps
        if inside:
            assert pps.events["PPS_OUTSIDE"] == [] and len(pps.events["PPS_PULSES"]) == 3
        else:
            assert pps.events["PPS_OUTSIDE"] == [start + PERIOD_CYCLES + offset + width]
            assert len(pps.events["PPS_PULSES"]) == 2


# DAC words and clip events around the load
def running_load_case(pulse_cycle, cycles=14000, **keywords):
    extra = [{"cycle": 1200, "write": "CONTROL", "data": 1}]
    return start_case(8, 200, [(pulse_cycle - PERIOD_CYCLES, 12), (pulse_cycle, 12)], cycles, extra=extra,
                      **keywords)


@pytest.mark.parametrize("pulse_cycle", [6001, 6002])
def test_dac_zero_from_load(pulse_cycle):
    model = run_model(running_load_case(pulse_cycle))
    pps = model.control.pps
    load = pps.loads[0]
    t_load = load["cycle"]
    settled = pps.cycle_of(load["first"] + pps_rules.TRANSIENT)
    changes = t_load % 2 == 1
    print(f"pps: load in cycle {t_load} (C mod 8 {'changes' if changes else 'kept'}), DAC zero until {settled}")
    assert t_load == pulse_cycle + 1 + 8 + 3
    assert settled == t_load + 2 * pps_rules.TRANSIENT

    words = (model.dac_re != 0) | (model.dac_im != 0)
    per_cycle = words.reshape(-1, 4).any(axis=1)
    assert per_cycle[t_load - 100:t_load].any(), "windows must run up to the load"
    assert model.transient_samples > 0, "old samples must be in the pipeline at the load"
    assert not per_cycle[t_load:settled].any()

    # Show idle zeros until the first window's samples at C = T0 + 8 x 81
    first_samples = t_load + 2 * 81
    assert not per_cycle[settled:first_samples].any()
    assert per_cycle[first_samples:first_samples + 8].any()

    # Compare the words after the transient with the synthesis output on the new scale
    phase = pps.segments[-1].phase
    for cycle in range(settled, settled + 400):
        for lane in range(4):
            source = 4 * cycle + lane - 4 * phase - 136
            assert model.dac_re[4 * cycle + lane] == model.y_re[source]
            assert model.dac_im[4 * cycle + lane] == model.y_im[source]

    # Show the shortened channel sample's cycle once on the cycle axis
    before = 4 * (t_load - 1)
    assert np.array_equal(model.dac_re[before:before + 4], model.y_re[before - 4 * pps.segments[0].phase - 136:][:4])


def load_at(first, phase):
    pps = Pps(None)
    t_load = 2 * first + phase
    pps.segments.append(Segment(first, phase, 0, t_load, LOAD))
    pps.loads.append({"first": first, "cycle": t_load, "decided": t_load - 4, "delay": 44, "value": LOAD})
    return pps


@pytest.mark.parametrize("kind, lag", [("csum", 9), ("synth", 17)])
@pytest.mark.parametrize("phase", [0, -1])
def test_clip_events_against_a_load(kind, lag, phase):
    shortened = phase == -1
    print(f"pps: {kind} clip events around a load that {'shortens' if shortened else 'keeps'} channel sample m0 - 1")
    first = 1000
    pps = load_at(first, phase)
    t_load = pps.loads[0]["cycle"]
    settled = 2 * (first + 64) + phase
    marks = np.zeros(1300, dtype=bool)
    marks[[10, 63 - lag, 64 - lag, 900, first - lag - 2, first - lag - 1, first - lag, first - 1, first, first + 63 - lag,
           first + 64 - lag, first + 64, 1200]] = True

    # Count in the second cycle of channel sample g + lag, on the old scale before the load
    for g in (900, first - lag - 2, first - lag):
        assert pps.clip_count_cycle(g, kind) == 2 * (g + lag) + 1
    for g in (first + 64 - lag, first + 64):
        assert pps.clip_count_cycle(g, kind) == 2 * (g + lag) + phase + 1
    last_before = pps.clip_count_cycle(first - lag - 1, kind)
    assert last_before == (None if shortened else t_load - 1)

    counted, dropped = pps.clip_events(marks, kind)
    kept = [64 - lag, 900, first - lag - 2] + ([] if shortened else [first - lag - 1])
    kept += [first + 64 - lag, first + 64, 1200]
    assert counted == [pps.clip_count_cycle(g, kind) for g in kept]
    assert dropped == [10, 63 - lag] + ([first - lag - 1] if shortened else []) + [first - lag, first - 1, first,
                                                                             first + 63 - lag]
    assert all(cycle < t_load or cycle >= settled for cycle in counted)
    print(f"  load in cycle {t_load}, counted {len(counted)}, dropped indices {dropped}")


def clip_case(load_after_start):
    """All tones in phase with no headroom, so synthesis clips at every window start (index 604 + 1024 k),
    and a PPS load load_after_start channel samples after the third start."""
    t_load = 2 * (604 + 2 * 1024) + 2 * load_after_start
    pulse = t_load - 12
    ops = pps_ops(8, 200) + [{"cycle": 10, "write": "N_NEXT", "data": 1024},
                             {"cycle": 12, "write": "FE_CONTROL", "data": 1},
                             {"cycle": 16, "write": "HEADROOM", "data": 0},
                             {"cycle": 700, "write": "COMMIT", "data": 3},
                             {"cycle": 1200, "write": "CONTROL", "data": 1},
                             {"cycle": 2000, "write": "PPS_CONTROL", "data": 1}]
    case = prepare_case({"tones": 64, "cycles": 12000, "ops": sorted(ops, key=lambda op: op["cycle"]),
                         "tone_set": {"kind": "random", "bank": 1, "amp": 0, "n": 1024, "random_phase": False},
                         "pps": {"pulses": [{"cycle": pulse - PERIOD_CYCLES, "width": 12},
                                            {"cycle": pulse, "width": 12}]}})
    return run_model(case)


@pytest.mark.parametrize("load_after_start", [20, 21, 200])
def test_clip_count_near_a_load(load_after_start):
    print(f"pps: synth clips of a window start {load_after_start} channel samples before a load")
    model = clip_case(load_after_start)
    pps = model.control.pps
    load = pps.loads[0]
    t_load, first = load["cycle"], load["first"]
    assert t_load == 2 * (604 + 2048) + 2 * load_after_start
    settled = pps.cycle_of(first + pps_rules.TRANSIENT)
    synth = np.nonzero(model.raw_synth_clip)[0]
    starts = [window.start for window in model.control.windows if window.start < first]
    before = [g for g in synth if g < first]
    assert len(starts) == 3 and before
    assert all(any(-8 <= g - start < 16 for start in starts) for g in before)

    # Work out every event's counting cycle from the old scale
    old_phase = pps.segments[0].phase
    shortened = t_load == 2 * (first - 1) + old_phase + 1
    expected = []
    for g in synth.tolist():
        if g < first:
            if shortened and g + 17 == first - 1:
                continue
            cycle = 2 * (g + 17) + old_phase + 1
        else:
            cycle = 2 * (g + 17) + pps.segments[-1].phase + 1
        if cycle < t_load or cycle >= settled:
            expected.append(cycle)
    assert model.counter_events["SYNTH_CLIPS"].tolist() == expected
    value, certain = model.counter_value("SYNTH_CLIPS", 11000)
    assert certain and value == sum(1 for cycle in expected if cycle <= 11000)
    near = [g for g in before if g >= first - 40]
    if load_after_start < 40:
        assert near, "the third start's clips must come within 40 channel samples of the load"
        assert len(model.dropped_clips["SYNTH_CLIPS"]) > 0
    print(f"  load in cycle {t_load}, {len(near)} clips in the 40 channel samples before it, "
          f"{value} counted, dropped indices {model.dropped_clips['SYNTH_CLIPS']}")


# DC update across the load
@pytest.mark.parametrize("pulse_cycle", [6001, 6002])
def test_dc_update_skipped_at_load(pulse_cycle):
    shift = 3
    converter = {"delay": 8, "gain_re": 16384, "gain_im": 16384, "noise_sigma": 40.0, "dc_re": 300, "dc_im": -200}
    model = run_model(running_load_case(pulse_cycle, cycles=12000, converter=converter,
                                        fe_control=0x10 | (shift << 8)))
    pps = model.control.pps
    load = pps.loads[0]
    first, t_load = load["first"], load["cycle"]
    changes = t_load % 2 == 1
    print(f"pps: DC update at a load in cycle {t_load} (C mod 8 {'changes' if changes else 'kept'})")

    def physical_sum(values, cycles):
        return int(sum(int(values[4 * cycle + lane]) for cycle in cycles for lane in range(4)))

    def update(estimate, total):
        return estimate + ((total * 8192 - estimate) >> shift)

    for part, estimate, adc in (("re", model.dc_re, model.adc_re), ("im", model.dc_im, model.adc_im)):
        last = first - 1
        last_cycles = [cycle for cycle in pps.cycles_of(last) if cycle < t_load]
        assert len(last_cycles) == (1 if changes else 2)

        # Correct m0 with the estimate of the channel sample that holds t_L - 1
        assert estimate[first] == estimate[last]
        skipped = update(int(estimate[last]), physical_sum(adc, last_cycles))
        assert skipped != estimate[last], "the skipped update must matter"

        # Update from the whole channel samples on each side
        assert estimate[last] == update(int(estimate[last - 1]), physical_sum(adc, pps.cycles_of(last - 1)))
        assert estimate[first + 1] == update(int(estimate[first]), physical_sum(adc, [t_load, t_load + 1]))
        assert estimate[first + 2] == update(int(estimate[first + 1]), physical_sum(adc, [t_load + 2, t_load + 3]))
        print(f"  {part}: e(m0) = {int(estimate[first])}, e(m0 + 1) = {int(estimate[first + 1])}")

    # Settle near the offset and keep the window frames in use
    assert abs(int(model.dc_re[first + 200]) / 65536 - 300) < 40
    assert any(entry["window"].start >= first for entry in model.completed)
