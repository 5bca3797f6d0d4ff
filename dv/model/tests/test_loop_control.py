# Tracking control, timing and registers
import numpy as np
import pytest

from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.control import ERROR_BITS, REGISTERS, Control
from tbx_model.loop_run import first_difference

LENGTH = 1024
FIRST = 604
SCALE = 4


def eta_word(error):
    """eta whose reading of a loopback tone is about error (1/256 bin) at scale shift 4."""
    return (int(round(error * 16384 / 1225)) & 0xFFFF) << 16


def loop_ops(tones=None, extra=()):
    tones = tones or {9: 300, 40: -300}
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 600, "write": "TRACK_SCALE", "data": SCALE},
           {"cycle": 602, "write": "TRACK_GAIN", "data": 0}]
    cycle = 610
    for tone, error in tones.items():
        ops += [{"cycle": cycle, "write": f"TRACK_ETA:{tone}", "data": eta_word(error)},
                {"cycle": cycle + 8, "write": f"TRACK_ENABLE:{tone}", "data": 1}]
        cycle += 16
    ops += [{"cycle": 690, "write": "TRACK_MODE", "data": 1},
            {"cycle": 700, "write": "COMMIT", "data": 3},
            {"cycle": 1200, "write": "CONTROL", "data": 1}]
    return sorted(ops + list(extra), key=lambda op: op["cycle"])


def prepared(ops, cycles):
    return prepare_case({"tones": 64, "seed": 3, "cycles": cycles, "ops": ops,
                         "tone_set": {"kind": "random", "bank": 1, "amp": 2, "avoid_odd_harmonics": 0, "n": LENGTH}})


def run(ops, cycles=20000):
    case = prepared(ops, cycles)
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], progress=None).run()


def control_only(ops, cycles, requests=()):
    case = prepared(ops, cycles)
    return Control(64, (cycles + 1) // 2 + 64, case["accesses"], (), list(requests)).run()


@pytest.fixture(scope="module")
def moving():
    return run(loop_ops())


def test_drain_and_request_cycles(moving):
    print("tracking: each drain starts at the flags-final cycle and asks at c_d + T/2 + 24")
    assert moving.completed
    for entry in moving.completed:
        assert entry["drain"] == 2 * (entry["end"] + 36)
        assert entry["request"] == entry["drain"] + 32 + 24
    for request in moving.loop_run.requests:
        assert any(entry["request"] == request["cycle"] for entry in moving.completed)


def test_pass_landing_count_and_words(moving):
    print("tracking: a pass completes T + 41 cycles after its request and lands at the next start after that")
    control = moving.control
    changes = control.track_changes
    assert len(changes) >= 3 and all(change["outcome"] == "landed" for change in changes[:3])
    starts = [window.start for window in control.windows]
    for number, change in enumerate(changes[:3]):
        assert change["complete"] == change["request"] + 64 + 41
        decision = change["complete"] // 2 + 4
        assert change["landing"] == min(start for start in starts if start >= decision)
        landed = [window for window in control.windows if window.start == change["landing"]][0]
        assert landed.land and not landed.first and landed.count == number + 1
        assert landed.count == change["count"]
        params = control.params[landed.params]
        table = control.table[control.active_bank]
        assert np.array_equal(params.word, (table[:, 0] + change["offsets"]) % LENGTH)
    epochs = {window.epoch for window in control.windows}
    assert epochs == {1}


def test_records_carry_offsets_and_retune_bits(moving):
    print("tracking: records carry the offset in force and bit 7 on both sides of a landing")
    entries = moving.completed
    for entry, following in zip(entries, entries[1:] + [None]):
        window = entry["window"]
        frame = entry["frame"]
        assert frame[21] == 1 and len(frame) == 48 + 12 * 64
        offsets = np.frombuffer(frame[32:32 + 12 * 64], dtype=np.uint8).reshape(64, 12)
        for tone in (9, 40):
            record = int(np.array(offsets[tone, 10:12], dtype=np.uint8).view("<i2")[0])
            assert record == entry["offsets"][tone]
            retune = bool(offsets[tone, 8] & 0x80)
            assert retune == bool(entry["retune"][tone])
            if retune:
                assert window.land or entry["after_land"]
        assert entry["offsets"][0] == 0 and not entry["retune"][0]
    assert entries[-1]["offsets"][9] > 0 and entries[-1]["offsets"][40] < 0


def test_cancel_window_of_a_commit():
    print("tracking: a commit in channel sample m lets a landing at m + 3 happen and stops one at m + 4")
    ops = loop_ops()
    offsets = np.zeros(64, dtype=np.int64)
    offsets[9] = 1
    request = 5520
    landing = 3676
    for lead, lands in ((3, True), (4, False)):
        commit = {"cycle": 2 * (landing - lead) - 1, "write": "COMMIT", "data": 2}
        control = control_only(ops + [commit], 9000, [{"cycle": request, "offsets": offsets, "count": 1}])
        change = control.track_changes[0]
        print(f"  commit {lead} channel samples ahead: {change['outcome']}")
        assert (change["outcome"] == "landed") == lands
        assert change["cancel_from"] == landing - lead + 4
        assert control.cancels[-1] == 2 * (landing - lead)


def test_commit_abandons_a_running_pass():
    print("tracking: a commit while the pass runs abandons it at the end of the commit's cycle")
    offsets = np.zeros(64, dtype=np.int64)
    offsets[9] = 1
    commit = {"cycle": 5540, "write": "COMMIT", "data": 2}
    control = control_only(loop_ops(extra=[commit]), 9000, [{"cycle": 5520, "offsets": offsets, "count": 1}])
    change = control.track_changes[0]
    assert change["pass_end"] == 5541 and change["outcome"] == "cancelled"
    assert control._track_pass_running(5541) and not control._track_pass_running(5542)


def test_request_while_host_change_pending_is_refused():
    print("tracking: the control refuses a pass that the loop asks for while a commit is pending")
    commit = {"cycle": 5400, "write": "COMMIT", "data": 2}
    with pytest.raises(ValueError, match="host change is pending"):
        control_only(loop_ops(extra=[commit]), 9000, [{"cycle": 5520, "offsets": np.zeros(64), "count": 1}])


def test_mode_rejections_and_held_setting():
    print("tracking: TRACK_MODE rejections in order, the loop turned on as a held setting, the return to OFF")
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
           {"cycle": 700, "write": "COMMIT", "data": 3},
           {"cycle": 1200, "write": "CONTROL", "data": 1},
           {"cycle": 1400, "write": "TRACK_MODE", "data": 3},
           {"cycle": 1404, "write": "TRACK_MODE", "data": 1},
           {"cycle": 1408, "write": "SWEEP_CONTROL", "data": 1},
           {"cycle": 3400, "write": "TRACK_MODE", "data": 0},
           {"cycle": 3404, "write": "TRACK_MODE", "data": 1},
           {"cycle": 3408, "write": "TRACK_MODE", "data": 0},
           {"cycle": 3412, "write": "TRACK_STEP", "data": 0x2000},
           {"cycle": 3416, "write": "TRACK_STATUS", "data": 0}]
    control = control_only(ops, 8000)
    errors = {access.cycle: access.reason for access in control.accesses if access.error}
    assert errors == {1400: "VALUE_REJECTED", 1408: "SWEEP_REJECTED", 3404: "COMMIT_REJECTED",
                      3408: "COMMIT_REJECTED", 3412: "VALUE_REJECTED", 3416: "ADDRESS"}
    windows = {window.start: window for window in control.windows}
    assert not windows[FIRST].track and windows[FIRST + LENGTH].track and windows[FIRST + LENGTH].first
    assert windows[FIRST + 2 * LENGTH].clear and not windows[FIRST + 2 * LENGTH].track
    assert [window.epoch for window in control.windows[:4]] == [1, 2, 3, 3]
    assert control.track_registers["TRACK_STEP"] == 0x2001
    assert control.error == (1 << ERROR_BITS["VALUE_REJECTED"]) | (1 << ERROR_BITS["SWEEP_REJECTED"]) | \
        (1 << ERROR_BITS["COMMIT_REJECTED"]) | (1 << ERROR_BITS["ADDRESS"])


def test_loop_setting_while_idle():
    print("tracking: OFF undoes RUN while idle, and is the return to OFF once the engine runs or a window ran on")
    base = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
            {"cycle": 600, "write": "TRACK_MODE", "data": 1},
            {"cycle": 604, "read": "TRACK_STATUS"},
            {"cycle": 700, "write": "COMMIT", "data": 3}]
    undone = control_only(base + [{"cycle": 606, "write": "TRACK_MODE", "data": 0},
                                  {"cycle": 1200, "write": "CONTROL", "data": 1}], 6000)
    assert undone.accesses[2].read_data & 1 == 0
    assert undone.landings == [FIRST] and not any(window.track for window in undone.windows)

    running = control_only([{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
                            {"cycle": 700, "write": "COMMIT", "data": 3},
                            {"cycle": 1200, "write": "CONTROL", "data": 1},
                            {"cycle": 1400, "write": "CONTROL", "data": 2},
                            {"cycle": 4000, "write": "TRACK_MODE", "data": 1},
                            {"cycle": 4200, "write": "CONTROL", "data": 1},
                            {"cycle": 4202, "write": "TRACK_MODE", "data": 0}], 9000)
    assert not any(access.error for access in running.accesses)
    assert [window.track for window in running.windows[:3]] == [False, True, False]
    assert running.windows[2].clear and running.windows[2].first

    stopped = control_only(base + [{"cycle": 1200, "write": "CONTROL", "data": 1},
                                   {"cycle": 1400, "write": "CONTROL", "data": 2},
                                   {"cycle": 3600, "read": "TRACK_STATUS"},
                                   {"cycle": 3700, "write": "TRACK_MODE", "data": 0},
                                   {"cycle": 3900, "write": "CONTROL", "data": 1},
                                   {"cycle": 4100, "read": "TRACK_STATUS"}], 8000)
    reads = {access.cycle: access.read_data for access in stopped.accesses if not access.write}
    assert reads[604] == 0 and reads[3600] == 1 and reads[4100] == 0
    assert stopped.windows[0].track and not stopped.windows[1].track and stopped.windows[1].clear


def test_status_bit_1_follows_requests_takes_and_cancels(moving):
    print("tracking: TRACK_STATUS bit 1 from t_r + 1 to the cycle after the landing window's drain")
    run_of_loop = moving.loop_run
    assert run_of_loop.flight
    by_window = {entry["window"].start: entry for entry in moving.completed}
    for first, last in run_of_loop.flight:
        request = first - 1
        assert any(entry["request"] == request for entry in moving.completed)
        assert not run_of_loop.in_flight_at(request) and run_of_loop.in_flight_at(first)
        if last is not None:
            landing = [entry for entry in by_window.values() if entry["drain"] + 1 == last]
            assert landing and landing[0]["window"].land
            assert run_of_loop.in_flight_at(last - 1) and not run_of_loop.in_flight_at(last)


def test_region_access_waits_for_the_busy_span():
    print("tracking: a per-tone read in the first busy cycle waits for the drain, and a transfer behind it must wait")
    drain = 2 * (FIRST + 2 * LENGTH + 44 + 36)
    model = run(loop_ops(extra=[{"cycle": drain - 11, "read": "TRACK_ESTIMATE:9"},
                                {"cycle": drain - 5, "read": "TRACK_ESTIMATE:9"}]), 12000)
    reads = [access for access in model.control.accesses if access.address == 0xC000 + 16 * 9 + 12]
    taken = [entry for entry in model.completed if entry["drain"] == drain][0]
    estimate = taken["loop_state"][9][2]
    assert estimate > 200
    assert reads[0].read_data == 0 and reads[1].read_data == estimate and reads[1].mask == 0xFFFFFFFF
    with pytest.raises(ValueError, match="may still wait"):
        run(loop_ops(extra=[{"cycle": drain - 5, "read": "TRACK_ESTIMATE:9"},
                            {"cycle": drain + 60, "read": "EPOCH"}]), 12000)


def test_outliers_count_two_records_a_cycle():
    print("tracking: outliers of two tones of one pair fall in one drain cycle and both count")
    extra = [{"cycle": 604, "write": "TRACK_OUTLIER", "data": 0x64}, {"cycle": 9000, "read": "TRACK_OUTLIERS"}]
    model = run(loop_ops(tones={10: 300, 11: -300}, extra=extra), 9100)
    spans = model.counter_spans["TRACK_OUTLIERS"]
    firsts = spans[:, 0].tolist()
    assert len(firsts) >= 4 and all(firsts.count(cycle) == 2 for cycle in firsts)
    read = [access for access in model.control.accesses if access.address == REGISTERS["TRACK_OUTLIERS"]][0]
    assert read.mask == 0xFFFFFFFF and read.read_data == len(firsts)


def test_first_difference():
    print("tracking: requests are compared by cycle, count and offsets")
    one = {"cycle": 5, "count": 1, "offsets": np.array([0, 1])}
    two = {"cycle": 9, "count": 2, "offsets": np.array([0, 2])}
    assert first_difference([one, two], [one, two]) is None
    assert first_difference([one], [one, two]) == 1
    assert first_difference([one, two], [one]) == 1
    assert first_difference([one, two], [one, dict(two, offsets=np.array([1, 2]))]) == 1
    assert first_difference([], [one]) == 0


def test_case_statements_fail_when_the_loop_disagrees(moving):
    print("tracking: the generator stops when a case's final or still statement does not hold")
    import gen_case
    last = int(moving.completed[-1]["offsets"][9])
    lines = gen_case.tracking_report({"tracking": {"final": {"9": last}}}, moving)
    assert any(f"offset {last} in the last frame" in line for line in lines)
    with pytest.raises(gen_case.CaseError, match="ends at offset"):
        gen_case.tracking_report({"tracking": {"final": {"9": last + 1}}}, moving)
    with pytest.raises(gen_case.CaseError, match="moves"):
        gen_case.tracking_report({"tracking": {"still": {"from": 0, "tones": [9], "windows": 1}}}, moving)
    gen_case.tracking_report({"tracking": {"still": {"from": 0, "tones": [0], "windows": 5}}}, moving)
