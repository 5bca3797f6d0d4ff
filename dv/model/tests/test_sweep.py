# Sweep sequencer and settings changes
import numpy as np

from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.control import Control, ERROR_BITS

LENGTH = 1024
FIRST = 654
WORDS = [40, 1000, 1020, 3, 500, 77, 990, 1023]


def sweep_ops(step=5, k=1, count=3, end=0, go=1400, extra=()):
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 1000, "write": "COMMIT", "data": 3},
           {"cycle": 1300, "write": "CONTROL", "data": 1}]
    if go is not None:
        ops += [{"cycle": go - 8, "write": "SWEEP_STEP", "data": step & 0xFFFF},
                {"cycle": go - 6, "write": "SWEEP_K", "data": k},
                {"cycle": go - 4, "write": "SWEEP_COUNT", "data": count},
                {"cycle": go - 2, "write": "SWEEP_END", "data": end},
                {"cycle": go, "write": "SWEEP_CONTROL", "data": 1}]
    return sorted(ops + list(extra), key=lambda op: op["cycle"])


def control_run(ops, windows=12, tones=64):
    tone_set = {"kind": "fixed", "words": WORDS, "bank": 1, "amp": 2}
    case = prepare_case({"tones": tones, "cycles": 1300 + 2 * LENGTH * windows, "ops": ops, "tone_set": tone_set})
    indices = (case["cycles"] + 1) // 2 + 64
    return Control(tones, indices, case["accesses"]).run()


def by_cycle(control, cycle):
    return next(access for access in control.accesses if access.cycle == cycle)


def starts(control):
    return [window.start for window in control.windows]


def sweep_words(control, window):
    return control.params[window.params].word


def table_words(tones=64):
    return np.array([WORDS[tone % len(WORDS)] for tone in range(tones)], dtype=np.int64)


def test_steps_land_every_window_with_k_one():
    print("sweep: K = 1, three steps, hold")
    control = control_run(sweep_ops(step=5, k=1, count=3))
    assert starts(control)[:6] == [FIRST + LENGTH * n for n in range(6)]
    sweep_landings = [step["landing"] for step in control.sweep.steps]
    assert sweep_landings == [FIRST + LENGTH, FIRST + 2 * LENGTH, FIRST + 3 * LENGTH]
    assert [window.sweep for window in control.windows[:6]] == [0, 1, 2, 3, 3, 3]
    assert [window.epoch for window in control.windows[:6]] == [1, 2, 3, 4, 4, 4]
    assert [window.first for window in control.windows[:6]] == [True, True, True, True, False, False]
    for number, window in enumerate(control.windows[1:4], 1):
        assert np.array_equal(sweep_words(control, window), (table_words() + 5 * number) % LENGTH)
    assert not control.sweep.running and not control.sweep.late
    assert control.pending is None


def test_step_held_to_its_kth_start():
    print("sweep: K = 3 holds each staged step for three starts")
    control = control_run(sweep_ops(step=-7, k=3, count=3), windows=14)
    landings = [step["landing"] for step in control.sweep.steps]
    assert landings == [FIRST + LENGTH, FIRST + 4 * LENGTH, FIRST + 7 * LENGTH]
    second = control.sweep.steps[1]
    assert second["complete"] == 2 * landings[0] + 64 + 40
    assert second["armed_cycle"] == 2 * (landings[0] + 2 * LENGTH)
    assert [window.sweep for window in control.windows[:9]] == [0, 1, 1, 1, 2, 2, 2, 3, 3]
    for window in control.windows[4:7]:
        assert np.array_equal(sweep_words(control, window), (table_words() - 14) % LENGTH)
    assert not control.sweep.late


def test_return_step_restores_table_words():
    print("sweep: return action stages w mod N with index 0")
    control = control_run(sweep_ops(step=300, k=2, count=2, end=1), windows=12)
    landings = [step["landing"] for step in control.sweep.steps]
    assert landings == [FIRST + LENGTH, FIRST + 3 * LENGTH, FIRST + 5 * LENGTH]
    window = next(window for window in control.windows if window.start == landings[-1])
    assert window.sweep == 0 and window.first
    assert np.array_equal(sweep_words(control, window), table_words() % LENGTH)
    wrapped = next(window for window in control.windows if window.start == landings[1])
    assert np.array_equal(sweep_words(control, wrapped), (table_words() + 600) % LENGTH)
    assert (table_words() + 600 >= LENGTH).any()
    assert not control.sweep.running


def test_negative_offset_wraps_below_zero():
    print("sweep: a negative offset wraps the word below zero")
    control = control_run(sweep_ops(step=-1000, k=1, count=2), windows=6)
    window = next(window for window in control.windows if window.sweep == 2)
    assert np.array_equal(sweep_words(control, window), (table_words() - 2000) % LENGTH)
    assert (sweep_words(control, window) >= 0).all()


def test_stop_during_staging_pass_abandons_the_step():
    print("sweep: STOP while step 2 stages")
    landing = FIRST + LENGTH
    stop = 2 * landing + 20
    control = control_run(sweep_ops(step=5, k=1, count=4, extra=[
        {"cycle": stop, "write": "SWEEP_CONTROL", "data": 2},
        {"cycle": stop + 4, "read": "STATUS"},
        {"cycle": stop + 2 * LENGTH, "write": "COMMIT", "data": 1}]), windows=8)
    outcomes = [step["outcome"] for step in control.sweep.steps]
    assert outcomes == ["landed", "abandoned"]
    assert [window.sweep for window in control.windows[:5]] == [0, 1, 1, 0, 0]
    assert not control.windows[2].first and control.windows[3].first
    status = by_cycle(control, stop + 4).read_data
    assert status & (1 << 3) == 0 and status & (1 << 10) == 0
    assert by_cycle(control, stop + 2 * LENGTH).error == 0


def test_stop_in_the_arming_cycle_keeps_the_step():
    print("sweep: STOP completing in the cycle that arms step 2")
    landing = FIRST + LENGTH
    armed = 2 * landing + 64 + 40
    control = control_run(sweep_ops(step=5, k=1, count=4, extra=[
        {"cycle": armed - 1, "write": "SWEEP_CONTROL", "data": 2},
        {"cycle": armed + 40, "write": "COMMIT", "data": 1}]), windows=8)
    outcomes = [step["outcome"] for step in control.sweep.steps]
    assert outcomes == ["landed", "landed"]
    assert [window.sweep for window in control.windows[:5]] == [0, 1, 2, 2, 2]
    commit = by_cycle(control, armed + 40)
    assert commit.error == 1 and commit.reason == "COMMIT_REJECTED"


def test_stop_a_cycle_before_arming_abandons_the_step():
    print("sweep: STOP completing one cycle before step 2 is armed")
    armed = 2 * (FIRST + LENGTH) + 64 + 40
    control = control_run(sweep_ops(step=5, k=1, count=4, extra=[
        {"cycle": armed - 2, "write": "SWEEP_CONTROL", "data": 2}]), windows=6)
    assert [step["outcome"] for step in control.sweep.steps] == ["landed", "abandoned"]
    assert [window.sweep for window in control.windows[:4]] == [0, 1, 1, 1]


def test_engine_stop_ends_the_sweep():
    print("sweep: an engine stop while step 2 stages")
    stop = 2 * (FIRST + LENGTH) + 30
    control = control_run(sweep_ops(step=5, k=1, count=4, extra=[
        {"cycle": stop, "write": "CONTROL", "data": 2}]), windows=6)
    assert [step["outcome"] for step in control.sweep.steps] == ["landed", "abandoned"]
    assert control.windows[-1].kind == "finish" and control.state == 0
    assert control.pending is None and not control.sweep.running


def test_rejected_requests_during_a_sweep():
    print("sweep: rejected commit, GO and values")
    extra = [{"cycle": 1380, "write": "SWEEP_K", "data": 0},
             {"cycle": 1382, "write": "SWEEP_COUNT", "data": 0x10000},
             {"cycle": 1384, "write": "SWEEP_CONTROL", "data": 3},
             {"cycle": 1500, "write": "COMMIT", "data": 2},
             {"cycle": 1502, "write": "SWEEP_CONTROL", "data": 1},
             {"cycle": 1504, "write": "COMMIT", "data": 0},
             {"cycle": 1506, "read": "ERROR"},
             {"cycle": 1508, "write": "SWEEP_STATUS", "data": 0},
             {"cycle": 1510, "read": "SWEEP_K"},
             {"cycle": 1512, "write": "SWEEP_CONTROL", "data": 0},
             {"cycle": 1514, "read": "SWEEP_CONTROL"}]
    control = control_run(sweep_ops(step=5, k=2, count=3, extra=extra), windows=8)
    reasons = [by_cycle(control, cycle).reason for cycle in (1380, 1382, 1384, 1500, 1502, 1504, 1508, 1512)]
    assert reasons == ["VALUE_REJECTED", "VALUE_REJECTED", "VALUE_REJECTED", "SWEEP_REJECTED",
                       "SWEEP_REJECTED", "VALUE_REJECTED", "ADDRESS", ""]
    error = by_cycle(control, 1506).read_data
    assert error == (1 << ERROR_BITS["VALUE_REJECTED"]) | (1 << ERROR_BITS["SWEEP_REJECTED"])
    assert by_cycle(control, 1510).read_data == 2
    assert by_cycle(control, 1514).read_data == 0
    assert [step["outcome"] for step in control.sweep.steps] == ["landed"] * 3


def test_go_rejected_while_idle_or_pending():
    print("sweep: GO while idle and while a commit's change is pending")
    control = control_run(sweep_ops(go=None, extra=[
        {"cycle": 202, "write": "SWEEP_CONTROL", "data": 1},
        {"cycle": 1306, "write": "SWEEP_CONTROL", "data": 1},
        {"cycle": 1400, "write": "SWEEP_CONTROL", "data": 1},
        {"cycle": 1404, "write": "SWEEP_CONTROL", "data": 2}]), windows=3)
    assert by_cycle(control, 202).reason == "SWEEP_REJECTED"
    assert by_cycle(control, 1306).reason == "SWEEP_REJECTED"
    assert by_cycle(control, 1400).error == 0
    assert by_cycle(control, 1404).error == 0
    assert [step["outcome"] for step in control.sweep.steps] == ["abandoned"]
    assert control.pending is None and all(window.sweep == 0 for window in control.windows)
    assert not any(window.first for window in control.windows[1:])


def test_restart_counts_toward_k_and_sets_late():
    print("sweep: a restart right after a landing makes the next step late")
    landing = FIRST + LENGTH
    restart = 2 * (landing + 20)
    restart_index = restart // 2 + 4
    read = 2 * (restart_index + LENGTH + 100)
    control = control_run(sweep_ops(step=5, k=1, count=3, extra=[
        {"cycle": restart, "write": "CONTROL", "data": 1},
        {"cycle": read, "read": "SWEEP_STATUS"}]), windows=8)
    assert restart_index in starts(control)
    second = control.sweep.steps[1]
    assert second["landing"] == restart_index + LENGTH and second.get("late")
    assert control.sweep.late
    status = by_cycle(control, read).read_data
    assert status == 2 | (1 << 16) | (1 << 17)


def test_restart_lands_an_armed_step():
    print("sweep: K = 3 with a restart after the step is armed")
    landing = FIRST + LENGTH
    restart = 2 * (landing + 2 * LENGTH + 100)
    control = control_run(sweep_ops(step=5, k=3, count=2, extra=[
        {"cycle": restart, "write": "CONTROL", "data": 1}]), windows=8)
    second = control.sweep.steps[1]
    assert second["landing"] == restart // 2 + 4
    assert not control.sweep.late


def test_settings_while_idle_apply_next_channel_sample():
    print("settings: idle writes apply from m + 1")
    ops = [{"cycle": 98, "write": "HEADROOM", "data": 2},
           {"cycle": 118, "write": "IQ_GAIN", "data": 15000}]
    control = control_run(ops, windows=1)
    assert (50, 2) in control.headroom_changes
    assert control.frontend_changes[-1] == (60, (0, 15000, 0))
    assert control.settings_pending is None and control.epoch == 0


def test_settings_while_running_land_at_next_start():
    print("settings: running writes land at the next start and bump the epoch")
    second = FIRST + LENGTH
    early = 2 * second - 30
    ops = sweep_ops(go=None, extra=[
        {"cycle": 2000, "write": "HEADROOM", "data": 3},
        {"cycle": 2002, "read": "HEADROOM"},
        {"cycle": 2004, "read": "STATUS"},
        {"cycle": early, "write": "FE_CONTROL", "data": 0x1011},
        {"cycle": 2 * second, "write": "IQ_GAIN", "data": 12000},
        {"cycle": 2 * second + 100, "write": "DELAY", "data": 50}])
    control = control_run(ops, windows=5)
    assert by_cycle(control, 2002).read_data == 3
    assert by_cycle(control, 2004).read_data & (1 << 9)
    assert control.settings_landings == [second, second + LENGTH]
    assert (second, 3) in control.headroom_changes
    assert (second + 44 - 10, (0x1011, 16384, 0)) in control.frontend_changes
    assert (second + LENGTH + 34, (0x1011, 12000, 0)) in control.frontend_changes
    assert [window.epoch for window in control.windows[:4]] == [1, 2, 3, 3]
    assert [window.first for window in control.windows[:4]] == [True, True, True, False]
    assert by_cycle(control, 2 * second + 100).reason == "DELAY_REJECTED"


def test_settings_decided_too_late_wait_a_window():
    print("settings: a write within COMMAND_LEAD of a boundary waits for the one after")
    second = FIRST + LENGTH
    control = control_run(sweep_ops(go=None, extra=[
        {"cycle": 2 * (second - 3), "write": "HEADROOM", "data": 1}]), windows=4)
    assert control.settings_landings == [second + LENGTH]


def test_settings_pending_at_stop_land_at_next_start():
    print("settings: held over a stop until the next start from idle")
    second = FIRST + LENGTH
    ops = sweep_ops(go=None, extra=[
        {"cycle": 2 * second + 10, "write": "CONTROL", "data": 2},
        {"cycle": 2 * second + 20, "write": "HEADROOM", "data": 5},
        {"cycle": 2 * (second + LENGTH + 200), "write": "HEADROOM", "data": 6},
        {"cycle": 2 * (second + LENGTH + 300), "write": "CONTROL", "data": 1}])
    control = control_run(ops, windows=5)
    restart = second + LENGTH + 304
    assert control.settings_landings == [restart]
    assert control.headroom_changes[-1] == (restart, 6)
    assert next(window for window in control.windows if window.start == restart).first


def test_landing_shares_one_epoch_increment():
    print("settings and a sweep step landing at one start")
    landing = FIRST + LENGTH
    control = control_run(sweep_ops(step=5, k=1, count=2, extra=[
        {"cycle": 2 * landing + 300, "write": "HEADROOM", "data": 2}]), windows=5)
    step = control.sweep.steps[1]["landing"]
    assert control.settings_landings == [step]
    assert [window.epoch for window in control.windows[:4]] == [1, 2, 3, 3]


def test_sweep_index_in_frame_header():
    print("sweep: frame header carries the sweep index")
    ops = sweep_ops(step=9, k=1, count=2)
    tone_set = {"kind": "random", "bank": 1, "amp": 2, "n": LENGTH}
    case = prepare_case({"tones": 64, "cycles": 1300 + 2 * LENGTH * 5, "ops": ops, "tone_set": tone_set})
    model = BlockModel(64, case["cycles"], case["accesses"], case["converter"], progress=None).run()
    headers = [(entry["frame"][22] | (entry["frame"][23] << 8), entry["flags"]) for entry in model.completed]
    assert [index for index, _ in headers][:4] == [0, 1, 2, 2]
    assert all(flags & 4 for _, flags in headers[:3])


def test_status_bits_during_a_sweep():
    print("sweep: STATUS shows each step as a pending change with its staging pass")
    landing = FIRST + LENGTH
    reads = {"busy": 2 * (landing + 10), "armed": 2 * (landing + 100), "after": 2 * (landing + 2 * LENGTH + 100)}
    control = control_run(sweep_ops(step=5, k=2, count=2, extra=[
        {"cycle": reads["busy"], "read": "STATUS"},
        {"cycle": reads["busy"] + 4, "read": "N_PENDING"},
        {"cycle": reads["armed"], "read": "STATUS"},
        {"cycle": reads["after"], "read": "STATUS"},
        {"cycle": reads["after"] + 4, "read": "SWEEP_STATUS"}]), windows=6)
    assert [step["outcome"] for step in control.sweep.steps] == ["landed", "landed"]
    busy = by_cycle(control, reads["busy"]).read_data
    armed = by_cycle(control, reads["armed"]).read_data
    after = by_cycle(control, reads["after"]).read_data
    assert busy & 0x7FF == 0x45D and armed & 0x7FF == 0x44D
    assert after & 0x7FF == 0x045
    assert by_cycle(control, reads["busy"] + 4).read_data == LENGTH
    assert by_cycle(control, reads["after"] + 4).read_data == 2
