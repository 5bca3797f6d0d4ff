# Square excitation, phase plan, crest meter and search
import numpy as np

from tbx_model import BlockModel, datapath
from tbx_model.case import prepare_case
from tbx_model.control import ERROR_BITS, Control
from tbx_model.crest import measure_window, rank_key
from tbx_model.excite import PLAN_RESET, SQUARE, Plan, dither, square_lut, xorshift32
from tbx_model.meter import CrestRegisters, Report, rank

LENGTH = 1024
FIRST = 654
WORDS = [40, 1000, 1020, 3, 500, 77, 990, 1023]
COMMIT_PLAN = 4


def base_ops(extra=(), commit=3):
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 1000, "write": "COMMIT", "data": commit},
           {"cycle": 1300, "write": "CONTROL", "data": 1}]
    return sorted(ops + list(extra), key=lambda op: op["cycle"])


def control_run(ops, windows=14, tones=64, choices=None):
    tone_set = {"kind": "fixed", "words": WORDS, "bank": 1, "amp": 2, "random_phase": False}
    case = prepare_case({"tones": tones, "cycles": 1300 + 2 * LENGTH * windows, "ops": ops, "tone_set": tone_set})
    indices = (case["cycles"] + 1) // 2 + 64
    return Control(tones, indices, case["accesses"], search_choices=choices).run()


def by_cycle(control, cycle):
    return next(access for access in control.accesses if access.cycle == cycle)


def error_name(control, cycle):
    access = by_cycle(control, cycle)
    return access.reason if access.error else None


def search_ops(go=3000, count=4, base=77, extra=()):
    return base_ops([{"cycle": go - 4, "write": "SEARCH_COUNT", "data": count},
                     {"cycle": go - 2, "write": "SEARCH_BASE", "data": base},
                     {"cycle": go, "write": "SEARCH_CONTROL", "data": 1}] + list(extra))


# Square generator
def test_square_values_at_quadrant_edges():
    print("square: I and Q at the first and last angle of every quadrant")
    lut_i, lut_q = square_lut()
    expected = {0x0000: (24, 24), 0x3FFF: (24, 24), 0x4000: (-24, 24), 0x7FFF: (-24, 24),
                0x8000: (-24, -24), 0xBFFF: (-24, -24), 0xC000: (24, -24), 0xFFFF: (24, -24)}
    for theta, (i_value, q_value) in expected.items():
        assert (lut_i[theta], lut_q[theta]) == (i_value, q_value), hex(theta)
    assert np.count_nonzero(lut_i < 0) == 32768 and np.count_nonzero(lut_q < 0) == 32768


def test_square_lanes_and_reference_signs():
    print("square: one tone at a = 0 sums to +-24 x 128 in its channel, and demodulates to 2L per sample")
    ops = base_ops([{"cycle": 14, "write": "EXCITATION", "data": 1}])
    tones = 64
    case = prepare_case({"tones": tones, "cycles": 6000, "ops": ops,
                         "tone_set": {"kind": "fixed", "words": [0], "bank": 1, "amp": 0, "count": 1,
                                      "random_phase": False}})
    model = BlockModel(tones, case["cycles"], case["accesses"], case["converter"], progress=None).run()
    control = model.control
    assert all(window.excite == SQUARE for window in control.windows)
    x_re, x_im, _ = datapath.channel_sums(control)
    window = control.windows[0]
    params = control.params[window.params]
    tone = int(np.nonzero(params.enable)[0][0])
    channel = tone // (tones // 16)
    magnitudes = np.abs(x_re[window.start:window.start + 32, channel] << 4)
    assert set(magnitudes.tolist()) == {24 * 128}
    assert np.count_nonzero(x_re[window.start:window.start + 32]) == 32


# Phase plan
def test_xorshift32_from_seed_one():
    print("plan: xorshift32 from x0 = 1 and the dither of the first four tones")
    x = 1
    values = []
    for _ in range(4):
        x = xorshift32(x)
        values.append(x)
    assert values == [0x00042021, 0x04080601, 0x9DCCA8C5, 0x1255994F]
    assert dither(1, 4).tolist() == [0x0004, 0x0408, 0x9DCC, 0x1255]
    assert xorshift32(0xDEADBEEF) == 0x477D20B7


def test_dither_of_reduced_build_is_product_prefix():
    print("plan: the 64-tone dither is the first 64 of the 1,024-tone dither")
    assert np.array_equal(dither(0x12345678, 1024)[:64], dither(0x12345678, 64))
    offsets = Plan(True, 1).offsets(np.array([0xFFFF, 0, 0, 0]))
    assert offsets.tolist() == [0x0003, 0x0408, 0x9DCC, 0x1255]
    assert PLAN_RESET.offsets(np.array([5, 6])).tolist() == [5, 6]


def test_commit_with_plan_stages_dither_and_lands_it():
    print("plan: COMMIT with SWAP, NEW_N and PLAN dithers the offsets and sets the plan in force at the landing")
    ops = base_ops([{"cycle": 20, "write": "PLAN_NEXT", "data": 1},
                    {"cycle": 22, "write": "PLAN_NEXT_SEED", "data": 1},
                    {"cycle": 1400, "read": "PLAN_ACTIVE"},
                    {"cycle": 1402, "read": "PLAN_ACTIVE_SEED"}], commit=3 | COMMIT_PLAN)
    control = control_run(ops, windows=3)
    params = control.params[control.windows[0].params]
    assert np.array_equal(params.offset, dither(1, 64))
    assert control.plan_active == Plan(True, 1)
    assert by_cycle(control, 1400).read_data == 1 and by_cycle(control, 1402).read_data == 1


def test_commit_with_plan_alone_restages_active_bank():
    print("plan: COMMIT with PLAN alone keeps the bank and N, and a later SWAP keeps the plan in force")
    ops = base_ops([{"cycle": 20, "write": "PLAN_NEXT", "data": 1},
                    {"cycle": 22, "write": "PLAN_NEXT_SEED", "data": 99},
                    {"cycle": 1500, "write": "COMMIT", "data": COMMIT_PLAN},
                    {"cycle": 5000, "write": "PLAN_NEXT", "data": 0},
                    {"cycle": 5002, "write": "COMMIT", "data": 1}])
    control = control_run(ops, windows=6)
    assert control.landings[:3] == [FIRST, FIRST + LENGTH, FIRST + 2 * LENGTH]
    second = control.params[control.windows[1].params]
    assert second.modulus == LENGTH
    assert np.array_equal(second.offset, dither(99, 64))
    assert np.array_equal(second.word, np.array(WORDS * 8) % LENGTH)
    third = control.params[control.windows[2].params]
    assert np.array_equal(third.word, np.zeros(64, dtype=np.int64))
    assert np.array_equal(third.offset, dither(99, 64))
    assert control.plan_active == Plan(True, 99)


def test_sweep_step_keeps_dither():
    print("plan: a sweep step stages every tone with its dither")
    ops = base_ops([{"cycle": 20, "write": "PLAN_NEXT", "data": 1},
                    {"cycle": 22, "write": "PLAN_NEXT_SEED", "data": 5},
                    {"cycle": 1392, "write": "SWEEP_STEP", "data": 3},
                    {"cycle": 1400, "write": "SWEEP_CONTROL", "data": 1}], commit=3 | COMMIT_PLAN)
    control = control_run(ops, windows=3)
    step = control.params[control.windows[1].params]
    assert np.array_equal(step.offset, dither(5, 64))
    assert np.array_equal(step.word, (np.array(WORDS * 8) + 3) % LENGTH)


# Rejected requests
def test_crest_rejections():
    print("crest: value and state rejections with their error bits")
    ops = base_ops([{"cycle": 20, "write": "PLAN_NEXT_SEED", "data": 0},
                    {"cycle": 22, "write": "SEARCH_COUNT", "data": 0},
                    {"cycle": 24, "write": "SEARCH_COUNT", "data": 17},
                    {"cycle": 26, "write": "SEARCH_CONTROL", "data": 3},
                    {"cycle": 28, "write": "SEARCH_BASE", "data": 0},
                    {"cycle": 30, "write": "SEARCH_CONTROL", "data": 1},
                    {"cycle": 32, "write": "SEARCH_COUNT", "data": 2},
                    {"cycle": 34, "write": "SEARCH_BASE", "data": 0xFFFFFFFF},
                    {"cycle": 36, "write": "SEARCH_CONTROL", "data": 1},
                    {"cycle": 38, "write": "SEARCH_BASE", "data": 0xFFFFFFFE},
                    {"cycle": 40, "write": "SEARCH_CONTROL", "data": 1},
                    {"cycle": 42, "write": "PLAN_ACTIVE", "data": 1},
                    {"cycle": 44, "read": 0x318},
                    {"cycle": 46, "write": "SEARCH_CONTROL", "data": 2},
                    {"cycle": 48, "write": "TRACK_MODE", "data": 1},
                    {"cycle": 50, "write": "EXCITATION", "data": 1},
                    {"cycle": 52, "write": "TRACK_MODE", "data": 0},
                    {"cycle": 54, "write": "EXCITATION", "data": 1},
                    {"cycle": 56, "write": "COMMIT", "data": 0}])
    control = control_run(ops, windows=2)
    expected = {20: "VALUE_REJECTED", 22: "VALUE_REJECTED", 24: "VALUE_REJECTED", 26: "VALUE_REJECTED",
                30: "VALUE_REJECTED", 32: None, 36: "VALUE_REJECTED", 40: "SWEEP_REJECTED", 42: "ADDRESS",
                44: "ADDRESS", 46: None, 48: None, 50: "SWEEP_REJECTED", 52: None, 54: None, 56: "VALUE_REJECTED"}
    for cycle, name in expected.items():
        assert error_name(control, cycle) == name, cycle
    assert control.plan_next == PLAN_RESET
    assert control.search.count == 2 and control.search.base == 0xFFFFFFFE and control.search.runs == []
    assert control.excite_written == SQUARE


def test_track_mode_rejected_while_excitation_held():
    print("crest: TRACK_MODE RUN is rejected while an excitation write is held, and accepted after its landing")
    ops = base_ops([{"cycle": 1400, "write": "EXCITATION", "data": 1},
                    {"cycle": 1402, "read": "EXCITATION_STATUS"},
                    {"cycle": 1404, "write": "TRACK_MODE", "data": 1},
                    {"cycle": 1406, "write": "TRACK_MODE", "data": 0},
                    {"cycle": 4000, "read": "EXCITATION_STATUS"},
                    {"cycle": 4002, "write": "TRACK_MODE", "data": 1}])
    control = control_run(ops, windows=3)
    assert by_cycle(control, 1402).read_data == 0b10
    assert error_name(control, 1404) == "SWEEP_REJECTED"
    assert error_name(control, 1406) is None
    assert by_cycle(control, 4000).read_data == 0b01
    assert error_name(control, 4002) is None
    assert [window.excite for window in control.windows[:2]] == [0, SQUARE]
    assert control.error & (1 << ERROR_BITS["SWEEP_REJECTED"])


# Search sequence
def test_search_candidates_land_two_windows_apart():
    print("search: four candidates, each held two windows, the best committed at the last report")
    control = control_run(search_ops(), choices={0: 1})
    run = control.search.runs[0]
    landings = [entry["landing"] for entry in run.candidates]
    assert landings == [FIRST + 1 * LENGTH, FIRST + 3 * LENGTH, FIRST + 5 * LENGTH, FIRST + 7 * LENGTH]
    assert [entry["start"] for entry in run.candidates] == [landing + LENGTH for landing in landings]
    assert run.last_report == 2 * (FIRST + 8 * LENGTH + LENGTH + 23) + 1
    assert run.committed == 1 and run.best_landing == FIRST + 10 * LENGTH
    assert run.until == 2 * run.best_landing and run.outcome == "done"
    assert control.plan_active == Plan(True, 78)
    assert [control.params[window.params].offset.tolist() == dither(77 + c, 64).tolist()
            for c, window in zip(range(4), control.windows[1:8:2])] == [True] * 4


def test_search_last_candidate_stays():
    print("search: when the last candidate is best nothing is committed")
    control = control_run(search_ops(count=2))
    run = control.search.runs[0]
    assert run.committed == 1 and run.best_landing is None
    assert run.until == run.last_report + 1
    assert control.plan_active == Plan(True, 78)


def test_search_stop_lets_started_candidate_land():
    print("search: STOP while candidate 1 waits lands it at its pass's decision index and ends the search")
    stop = 2 * (FIRST + LENGTH) + 300
    control = control_run(search_ops(extra=[{"cycle": stop, "write": "SEARCH_CONTROL", "data": 2},
                                            {"cycle": stop + 2, "write": "COMMIT", "data": 1}]), windows=8)
    run = control.search.runs[0]
    assert run.ended == stop + 1
    assert run.candidates[1]["landing"] == FIRST + 2 * LENGTH
    assert run.candidates[2]["landing"] is None
    assert run.until == 2 * (FIRST + 2 * LENGTH) and run.outcome == "ended"
    assert error_name(control, stop + 2) == "SWEEP_REJECTED"


def last_report_cycle():
    return 2 * (FIRST + 8 * LENGTH + LENGTH + 23) + 1


def test_search_stop_in_report_cycle_stops_ranking():
    print("search: STOP completing in the last report cycle commits nothing and keeps the last candidate")
    report = last_report_cycle()
    control = control_run(search_ops(extra=[{"cycle": report - 1, "write": "SEARCH_CONTROL", "data": 2}]),
                          choices={0: 1})
    run = control.search.runs[0]
    assert run.last_report == report and run.ended == report
    assert run.committed is None and run.best_landing is None
    assert run.until == report + 1 and run.outcome == "ended"
    assert control.pending is None and control.plan_active == Plan(True, 80)


def test_search_stop_after_report_cycle_keeps_commit():
    print("search: STOP in the cycle after the last report cycle lets the best land and ends the search there")
    report = last_report_cycle()
    control = control_run(search_ops(extra=[{"cycle": report, "write": "SEARCH_CONTROL", "data": 2}]),
                          choices={0: 1})
    run = control.search.runs[0]
    assert run.ended == report + 1 and run.committed == 1
    assert run.best_landing == FIRST + 10 * LENGTH
    assert run.until == 2 * run.best_landing and run.outcome == "ended"
    assert control.plan_active == Plan(True, 78)


def test_search_best_pass_starts_after_report_cycle():
    print("search: the best's change shows as pending from the cycle after the last report cycle")
    report = last_report_cycle()
    reads = [{"cycle": report - 2, "read": "STATUS"}, {"cycle": report, "read": "STATUS"}]
    control = control_run(search_ops(extra=reads), choices={0: 1})
    pending = 1 << 3
    assert not by_cycle(control, report - 2).read_data & pending
    assert by_cycle(control, report).read_data & pending
    assert control.search.runs[0].best_landing == FIRST + 10 * LENGTH


def test_search_held_candidate_armed_by_stop():
    print("search: a candidate held for its slot is armed by the STOP, so a STOP just before the slot's start "
          "moves its landing one window on")
    slot = FIRST + 2 * LENGTH
    landings = {}
    for lead in (2, 10):
        stop = 2 * (slot - lead)
        control = control_run(search_ops(extra=[{"cycle": stop - 1, "write": "SEARCH_CONTROL", "data": 2}]),
                              windows=8)
        run = control.search.runs[0]
        assert run.ended == stop
        landings[lead] = run.candidates[1]["landing"]
        assert run.candidates[2]["landing"] is None and run.outcome == "ended"
        assert run.until == 2 * landings[lead]
    assert landings == {2: slot + LENGTH, 10: slot}


def test_search_held_candidate_lands_at_restart():
    print("search: a restart just before the slot's start lands the held candidate at the restart's own start")
    slot = FIRST + 2 * LENGTH
    restart = 2 * (slot - 2)
    control = control_run(search_ops(extra=[{"cycle": restart - 1, "write": "CONTROL", "data": 1}]), windows=8)
    run = control.search.runs[0]
    assert run.ended == restart
    assert run.candidates[1]["landing"] == slot + 2
    assert control.landings[2] == slot + 2 and run.outcome == "ended"


def load_case(pulse):
    pps = [{"cycle": 14, "write": "PPS_WIDTH", "data": 8},
           {"cycle": 16, "write": "PPS_PERIOD", "data": 40000},
           {"cycle": 18, "write": "PPS_TOLERANCE", "data": 400},
           {"cycle": 20, "write": "PPS_LOAD_LO", "data": 0x100000},
           {"cycle": 24, "write": "PPS_CONFIG", "data": 0x301},
           {"cycle": 5000, "write": "PPS_CONTROL", "data": 1}]
    tone_set = {"kind": "fixed", "words": WORDS, "bank": 1, "amp": 2, "random_phase": False}
    return prepare_case({"tones": 64, "cycles": 1300 + 2 * LENGTH * 10, "ops": search_ops(count=2, extra=pps),
                         "tone_set": tone_set, "pps": {"pulses": [{"cycle": pulse, "width": 8}]}})


def test_search_load_in_report_cycle_stops_ranking():
    print("search: a counter load in the last report cycle stops the ranking, one in the next cycle lets the best land")
    report = 2 * (FIRST + 5 * LENGTH + 23) + 1

    # Load in the report cycle
    case = load_case(report - 12)
    control = Control(64, (case["cycles"] + 1) // 2 + 64, case["accesses"], case["pps"], search_choices={0: 0}).run()
    run = control.search.runs[0]
    assert [load["cycle"] for load in control.pps.loads] == [report]
    assert run.last_report == report and run.ended == report
    assert run.committed is None and run.best_landing is None and run.outcome == "ended"
    assert control.plan_active == Plan(True, 78)

    # Load in the cycle after it
    case = load_case(report - 11)
    control = Control(64, (case["cycles"] + 1) // 2 + 64, case["accesses"], case["pps"], search_choices={0: 0}).run()
    run = control.search.runs[0]
    assert run.ended == report + 1 and run.committed == 0 and run.outcome == "ended"
    first = control.pps.loads[0]["first"]
    assert run.best_landing == control.landings[-1] == first + 64
    assert control.plan_active == Plan(True, 77)


def test_block_report_in_load_cycle_stands_unranked():
    print("meter: a window whose report cycle is the load cycle is reported, and the search does not rank it")
    report = 2 * (FIRST + 5 * LENGTH + 23) + 1
    case = load_case(report - 12)
    model = BlockModel(64, case["cycles"], case["accesses"], case["converter"], progress=None, pps=case["pps"]).run()
    assert report in [found.cycle for found in model.crest_reports]
    outcome = model.search_outcomes[0]
    assert [number for number, _ in outcome["ranked"]] == [0] and outcome["best"] is None


def test_search_rejects_while_running():
    print("search: COMMIT, GO, TRACK_MODE and EXCITATION are rejected while the search runs")
    ops = search_ops(extra=[{"cycle": 3010, "write": "COMMIT", "data": 4},
                            {"cycle": 3012, "write": "SEARCH_CONTROL", "data": 1},
                            {"cycle": 3014, "write": "SWEEP_CONTROL", "data": 1},
                            {"cycle": 3016, "write": "TRACK_MODE", "data": 0},
                            {"cycle": 3018, "write": "EXCITATION", "data": 1},
                            {"cycle": 3020, "write": "HEADROOM", "data": 3}])
    control = control_run(ops, windows=4)
    for cycle in (3010, 3012, 3014, 3016, 3018):
        assert error_name(control, cycle) == "SWEEP_REJECTED", cycle
    assert error_name(control, 3020) is None


# Meter arithmetic
def test_power_above_two_to_48():
    print("meter: a window of 65,534 x 8 samples beyond full scale sums to more than 2^48")
    length = 65534
    samples = 8 * length
    yr_re = np.full(samples, 40000, dtype=np.int64)
    yr_im = np.full(samples, -40000, dtype=np.int64)
    report = measure_window(yr_re, yr_im, np.zeros(length, dtype=bool), 0, length)
    assert report.power == samples * (32767 ** 2 + 32768 ** 2) == 1125831188938736
    assert report.power > 1 << 48
    assert report.peak == 40000 and report.dac_sats == samples and report.csum_sats == 0


def test_ranking_ties_keep_earlier_candidate():
    print("meter: saturations rank ahead of the peak, and a tie keeps the earlier candidate")

    class Run:
        count = 4
        ended = None
        last_report = 400
        candidates = [{"time": 8 * c, "report": 100 * (c + 1)} for c in range(4)]

    results = [measure_window(np.array(values), np.zeros(len(values), dtype=np.int64),
                              np.array(clips, dtype=bool), 0, len(clips))
               for values, clips in (([300] * 8, [0]), ([200] * 8, [0]), ([200] * 8, [0]), ([100] * 8, [1]))]
    found = [Report(None, 100 * (c + 1), 8 * c, result) for c, result in enumerate(results)]
    outcome = rank([Run()], found)[0]
    assert [rank_key(result) for result in results] == [(0, 300), (0, 200), (0, 200), (1, 100)]
    assert outcome["best"] == 1 and outcome["last"] == 400

    # End the search in the last report cycle, then in the cycle after it
    Run.ended = 400
    outcome = rank([Run()], found)[0]
    assert len(outcome["ranked"]) == 3 and outcome["best"] is None and outcome["last"] is None
    Run.ended = 401
    assert rank([Run()], found)[0]["best"] == 1


def test_meter_registers_in_the_cycle_of_a_report():
    print("meter: reads, clears, the sticky peak, the limit and OVER in a report cycle and in the cycle after it")

    def result(peak):
        return measure_window(np.array([peak] * 8), np.zeros(8, dtype=np.int64), np.zeros(1, dtype=bool), 0, 1)

    found = [Report(None, 100, 8, result(40000)), Report(None, 200, 16, result(300)),
             Report(None, 300, 24, result(50000)), Report(None, 400, 32, result(40000))]
    writes = [(100, "CREST_WINDOWS", 0), (100, "CREST_MAX_PEAK", 0), (200, "CREST_MAX_PEAK", 0),
              (251, "CREST_STATUS", 1), (300, "CREST_LIMIT", 60000), (300, "CREST_OVERS", 0),
              (400, "CREST_STATUS", 1), (401, "CREST_WINDOWS", 0), (401, "CREST_MAX_PEAK", 0)]
    registers = CrestRegisters(found, writes, [])

    # Check reads in and after a report cycle
    assert registers.read("CREST_PEAK", 100) == 0 and registers.read("CREST_PEAK", 101) == 40000
    assert registers.read("CREST_TIME", 300) == 16 and registers.read("CREST_TIME", 301) == 24
    assert registers.read("CREST_POWER_LO", 301) == (8 * 32767 ** 2) & 0xFFFFFFFF
    assert registers.read("CREST_POWER_HI", 301) == (8 * 32767 ** 2) >> 32
    assert registers.read("CREST_DAC_SATS", 301) == 8 and registers.read("CREST_CSUM_SATS", 301) == 0

    # Check writes in a report cycle take effect with the report
    assert registers.read("CREST_WINDOWS", 101) == 1 and registers.read("CREST_MAX_PEAK", 101) == 40000
    assert registers.read("CREST_MAX_PEAK", 201) == 300
    assert registers.read("CREST_STATUS", 201) == 1 and registers.read("CREST_STATUS", 252) == 0
    assert registers.read("CREST_STATUS", 301) == 1 and registers.read("CREST_OVERS", 301) == 1
    assert registers.read("CREST_STATUS", 401) == 0 and registers.read("CREST_OVERS", 401) == 1

    # Check writes in the cycle after a report cycle come after it
    assert registers.read("CREST_WINDOWS", 401) == 4 and registers.read("CREST_WINDOWS", 402) == 0
    assert registers.read("CREST_MAX_PEAK", 401) == 50000 and registers.read("CREST_MAX_PEAK", 402) == 0


def test_limit_written_in_report_cycle_is_not_yet_in_force():
    print("meter: a limit written in a report cycle is compared from the next report on")

    def result(peak):
        return measure_window(np.array([peak] * 8), np.zeros(8, dtype=np.int64), np.zeros(1, dtype=bool), 0, 1)

    found = [Report(None, 100, 8, result(726)), Report(None, 200, 16, result(726))]
    for written, overs in ((100, 1), (99, 0), (101, 1)):
        registers = CrestRegisters(found, [(50, "CREST_LIMIT", 100), (written, "CREST_LIMIT", 0xFFFFF)], [])
        assert registers.read("CREST_OVERS", 201) == overs, written
        assert registers.read("CREST_STATUS", 201) == int(overs > 0), written


def test_block_search_commits_the_lowest_peak():
    print("search: the block model ranks four square candidates, commits the lowest peak and shows it in the status")
    end = 1300 + 2 * LENGTH * 14
    reads = [{"cycle": end - 40 + 2 * n, "read": name}
             for n, name in enumerate(("SEARCH_STATUS", "SEARCH_BEST_SEED", "SEARCH_BEST_PEAK", "SEARCH_BEST_SATS",
                                       "PLAN_ACTIVE_SEED"))]
    ops = search_ops(extra=[{"cycle": 14, "write": "EXCITATION", "data": 1}] + reads)
    case = prepare_case({"tones": 64, "cycles": end, "ops": ops,
                         "tone_set": {"kind": "random", "bank": 1, "amp": 2, "square_pairs": True, "n": LENGTH}})
    model = BlockModel(64, end, case["accesses"], case["converter"], progress=None).run()
    outcome = model.search_outcomes[0]
    peaks = [report.result.peak for _, report in outcome["ranked"]]
    best = peaks.index(min(peaks))
    values = [by_cycle(model.control, op["cycle"]).read_data for op in reads]
    assert len(peaks) == 4 and outcome["best"] == best
    assert values == [2 | (4 << 8) | (best << 16), 77 + best, min(peaks), 0, 77 + best]
    assert model.control.plan_active == Plan(True, 77 + best)


def test_tracking_pass_and_return_to_off_keep_dither():
    print("plan: a tracking pass and the return to OFF stage every tone with its dither")
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 20, "write": "PLAN_NEXT", "data": 1},
           {"cycle": 22, "write": "PLAN_NEXT_SEED", "data": 31},
           {"cycle": 690, "write": "TRACK_MODE", "data": 1},
           {"cycle": 700, "write": "COMMIT", "data": 3 | COMMIT_PLAN},
           {"cycle": 1200, "write": "CONTROL", "data": 1},
           {"cycle": 8000, "write": "TRACK_MODE", "data": 0}]
    tone_set = {"kind": "fixed", "words": WORDS, "bank": 1, "amp": 2, "random_phase": False}
    cycles = 12000
    case = prepare_case({"tones": 64, "cycles": cycles, "ops": ops, "tone_set": tone_set})
    offsets = np.zeros(64, dtype=np.int64)
    offsets[9] = 2
    control = Control(64, (cycles + 1) // 2 + 64, case["accesses"], (),
                      [{"cycle": 5520, "offsets": offsets, "count": 1}]).run()
    tracked = control.track_changes[0]["params"]
    assert np.array_equal(tracked.offset, dither(31, 64))
    assert np.array_equal(tracked.word, (np.array(WORDS * 8) + offsets) % LENGTH)
    returned = control.params[control.windows[-1].params]
    assert control.windows[-1].land is False and not control.track_on
    assert np.array_equal(returned.offset, dither(31, 64))
    assert np.array_equal(returned.word, np.array(WORDS * 8) % LENGTH)
