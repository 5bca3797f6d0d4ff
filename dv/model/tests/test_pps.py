# PPS qualifier and armed start
import pytest

from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.control import Control
from tbx_model.pps import expand_pulses

PERIOD = 20000
TOLERANCE = 200
WIDTH = 8


def setup_ops(limit=3, enable_cycle=24):
    return [{"cycle": 14, "write": "PPS_WIDTH", "data": WIDTH},
            {"cycle": 16, "write": "PPS_PERIOD", "data": PERIOD},
            {"cycle": 18, "write": "PPS_TOLERANCE", "data": TOLERANCE},
            {"cycle": 20, "write": "PPS_LOAD_LO", "data": 0x1000},
            {"cycle": enable_cycle, "write": "PPS_CONFIG", "data": 1 | (limit << 8)}]


def run_control(pulses, ops=(), cycles=40000, limit=3):
    case = prepare_case({"tones": 64, "cycles": cycles, "ops": sorted(setup_ops(limit) + list(ops),
                                                                      key=lambda op: op["cycle"]),
                         "pps": {"pulses": [{"cycle": cycle, "width": width} for cycle, width in pulses]}})
    control = Control(64, (cycles + 1) // 2 + 64, case["accesses"], case["pps"])
    return control.run()


def test_pulse_train_expansion():
    print("pps: train with jitter, a missing pulse and a runt")
    pulses = expand_pulses({"train": {"first": 1000, "period": 500, "count": 5, "width": 10, "jitter": 3,
                                      "missing": [2], "runts": {"3": 2}}}, seed=5)
    assert len(pulses) == 4
    assert [width for _, width in pulses] == [10, 10, 2, 10]
    assert all(abs(cycle - (1000 + 500 * k)) <= 3 for (cycle, _), k in zip(pulses, (0, 1, 3, 4)))
    with pytest.raises(ValueError):
        expand_pulses({"pulses": [[100, 10], [105, 3]]})


def test_first_pulse_locks_and_captures():
    print("pps: the first pulse of valid width qualifies and is captured")
    pps = run_control([(1000, 12)], cycles=3000).pps
    assert pps.events["PPS_PULSES"] == [1001 + WIDTH - 1]
    assert pps.capture == 4 * 1001
    assert pps.locked and pps.expected == 4 * 1001 + PERIOD


def test_runt_counted_when_it_falls():
    print("pps: a runt is counted in the first low cycle and changes nothing else")
    pps = run_control([(1000, 12), (6000, 3)], cycles=10000).pps
    assert pps.events["PPS_RUNTS"] == [6001 + 3]
    assert pps.events["PPS_PULSES"] == [1008]
    assert pps.capture == 4 * 1001


def test_outside_pulse_ignored():
    print("pps: a pulse beyond the tolerance is counted as outside and the next good one qualifies")
    early = 6001 - TOLERANCE // 4 - 10
    pps = run_control([(1000, 12), (early - 1, 12), (6000, 12)], cycles=10000).pps
    assert pps.events["PPS_OUTSIDE"] == [early + WIDTH - 1]
    assert pps.events["PPS_PULSES"] == [1008, 6008]
    assert pps.events["PPS_MISSES"] == []


def test_edge_of_window_qualifies():
    print("pps: pulses exactly at E - Tt and E + Tt qualify")
    for offset in (-TOLERANCE // 4, TOLERANCE // 4):
        edge = 1001 + PERIOD // 4 + offset
        pps = run_control([(1000, 12), (edge - 1, 12)], cycles=8000).pps
        assert pps.events["PPS_PULSES"] == [1008, edge + 7]
        assert pps.events["PPS_OUTSIDE"] == [] and pps.events["PPS_MISSES"] == []
    for offset in (-TOLERANCE // 4 - 1, TOLERANCE // 4 + 1):
        edge = 1001 + PERIOD // 4 + offset
        pps = run_control([(1000, 12), (edge - 1, 12)], cycles=8000).pps
        assert pps.events["PPS_PULSES"] == [1008]


def test_missing_pulse_keeps_the_window():
    print("pps: one missing pulse is counted and the pulse after it qualifies")
    pps = run_control([(1000, 12), (11000, 12), (16000, 12)], cycles=20000).pps
    expected = 4 * 1001 + PERIOD
    first_miss = (expected + TOLERANCE) // 4 + 1
    assert pps.events["PPS_MISSES"] == [first_miss]
    assert pps.events["PPS_PULSES"] == [1008, 11008, 16008]
    assert pps.events["PPS_REACQUIRES"] == []


def test_pulse_over_the_window_end_is_not_a_miss():
    print("pps: a pulse that began inside the window and is still high past E + Tt is not a miss")
    late = 1001 + PERIOD // 4 + TOLERANCE // 4 - 2
    pps = run_control([(1000, 12), (late - 1, 12)], cycles=8000).pps
    assert pps.events["PPS_MISSES"] == []
    assert pps.events["PPS_PULSES"] == [1008, late + 7]


def test_reacquire_after_misses():
    print("pps: L consecutive misses return to acquiring, and an off-grid pulse then qualifies")
    pps = run_control([(1000, 12), (18333, 12)], cycles=22000, limit=2).pps
    assert len(pps.events["PPS_MISSES"]) == 2
    assert pps.events["PPS_REACQUIRES"] == pps.events["PPS_MISSES"][1:]
    assert pps.events["PPS_PULSES"] == [1008, 18341]
    assert pps.locked


def test_limit_zero_never_reacquires():
    print("pps: miss limit 0 keeps the lock")
    pps = run_control([(1000, 12)], cycles=30000, limit=0).pps
    assert len(pps.events["PPS_MISSES"]) == 5
    assert pps.events["PPS_REACQUIRES"] == [] and pps.locked


def test_pulse_high_at_enable_is_not_a_pulse():
    print("pps: a pulse already high when PPS is enabled is ignored")
    pps = run_control([(20, 30), (2000, 12)], cycles=4000).pps
    assert pps.events["PPS_PULSES"] == [2008]
    assert pps.events["PPS_RUNTS"] == []


def armed_case(arm_cycle, pulses, extra=(), cycles=30000):
    ops = setup_ops() + [{"cycle": 10, "write": "N_NEXT", "data": 1024},
                         {"cycle": 12, "write": "FE_CONTROL", "data": 1},
                         {"cycle": 700, "write": "COMMIT", "data": 3},
                         {"cycle": arm_cycle, "write": "PPS_CONTROL", "data": 1}] + list(extra)
    case = prepare_case({"tones": 64, "cycles": cycles, "ops": sorted(ops, key=lambda op: op["cycle"]),
                         "tone_set": {"kind": "random", "bank": 1, "amp": 2, "n": 1024},
                         "pps": {"pulses": [{"cycle": cycle, "width": width} for cycle, width in pulses]}})
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], seed=case["seed"],
                      progress=None, pps=case["pps"]).run()


def test_armed_start_loads_and_starts():
    print("pps: the armed start loads T four cycles after the decision and starts at T / 8 + 64")
    model = armed_case(2000, [(1000, 12), (6000, 12), (10988, 12)])
    pps = model.control.pps
    decided = 6008
    assert [load["cycle"] for load in pps.loads] == [decided + 4]
    assert pps.counter(decided + 4) == 0x1000 and pps.counter(decided + 3) == 4 * (decided + 3)
    first = model.control.windows[0]
    assert 8 * (first.start + first.offset) == 0x1000 + 512 and first.first
    assert model.completed[0]["frame"][8:16] == (0x1000 + 512).to_bytes(8, "little")
    assert pps.events["PPS_PULSES"] == [1008, decided, 10996] and pps.events["PPS_OUTSIDE"] == []


def test_arm_in_deciding_cycle_waits():
    print("pps: an ARM completing in the deciding cycle waits for the next pulse")
    model = armed_case(6008 - 1, [(1000, 12), (6000, 12), (11000, 12)])
    assert [load["decided"] for load in model.control.pps.loads] == [11008]


def test_disarm_in_deciding_cycle_cancels():
    print("pps: a DISARM completing in the deciding cycle cancels the start")
    model = armed_case(2000, [(1000, 12), (6000, 12)], extra=[{"cycle": 6007, "write": "PPS_CONTROL", "data": 2}])
    assert model.control.pps.loads == [] and model.control.windows == []


def test_load_discards_running_windows():
    print("pps: a load while windows run discards every window not finished at the demodulators")
    extra = [{"cycle": 1200, "write": "CONTROL", "data": 1}]
    model = armed_case(2000, [(1000, 12), (6000, 12)], extra=extra, cycles=20000)
    kinds = [window.kind for window in model.control.windows]
    assert "discard" in kinds
    load = model.control.pps.loads[0]
    assert model.control.pps.discards == [load["cycle"] + 1 + k for k in range(kinds.count("discard"))]
    assert all(entry["window"].end + entry["window"].delay < load["first"] for entry in model.completed
               if entry["window"].start < load["first"])
    after = [entry["window"] for entry in model.completed if entry["window"].start >= load["first"]]
    assert after[0].start == load["first"] + 64 and after[0].first
