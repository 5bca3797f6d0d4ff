# Photon-pulse capture in the block model
import struct

import numpy as np
import pytest

from tbx_model import BlockModel, track
from tbx_model.case import prepare_case
from tbx_model.control import ERROR_BITS, REGISTERS
from tbx_model.fixed import crc32_bitwise
from tbx_model.monitor import QualityMonitor
from tbx_model.monitor import Settings as MonitorSettings
from tbx_model.track import MODE_RUN, Settings, Tag, TrackingLoop

LENGTH = 1024
FIRST = 604
DELAY = 44
PULSED = 9
QUIET = 40
CYCLES = 30000
BOTH = "0x11"
EVENTS = "0x21"


def drain_cycle(window):
    """c_d of window k in a run that starts at FIRST without changes: first cycle of channel sample e + 36."""
    return 2 * (FIRST + LENGTH * (window + 1) + DELAY + 36)


def capture_ops(mode=BOTH, eta=None, extra=()):
    """Loopback run with capture on tones 9 and 40 (s = +1, G_b 4, R 1, H 1, W 2, threshold 100). With eta as
    (scale, word), tone 9's eta is set between the drains of windows 2 and 3 and cleared between those of
    windows 4 and 5, so m steps away from zero in windows 3 and 4 only."""
    ops = [{"cycle": 10, "write": "N_NEXT", "data": LENGTH},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 600, "write": "CAPTURE_CONTROL", "data": "0x1400"},
           {"cycle": 602, "write": "CAPTURE_TIMING", "data": "0x00024001"},
           {"cycle": 604, "write": "CAPTURE_MODE", "data": mode},
           {"cycle": 606, "write": "MON_CONTROL", "data": 1},
           {"cycle": 700, "write": "COMMIT", "data": 3},
           {"cycle": 1200, "write": "CONTROL", "data": 1}]
    if eta is not None:
        scale, word = eta
        ops += [{"cycle": drain_cycle(2) + 400, "write": "TRACK_SCALE", "data": scale},
                {"cycle": drain_cycle(2) + 410, "write": f"TRACK_ETA:{PULSED}", "data": word},
                {"cycle": drain_cycle(4) + 400, "write": f"TRACK_ETA:{PULSED}", "data": 0}]
    return sorted(ops + list(extra), key=lambda op: op["cycle"])


def run(ops, cycles=CYCLES, ready=None):
    case = prepare_case({"tones": 64, "seed": 3, "cycles": cycles, "ops": ops,
                         "capture": {"cycle": 620, "tones": [PULSED, QUIET], "threshold": 100},
                         "tone_set": {"kind": "random", "bank": 1, "amp": 2, "avoid_odd_harmonics": 0, "n": LENGTH}})
    ready_cycles = None
    if ready is not None:
        ready_cycles = np.ones(cycles, dtype=bool)
        for first, last in ready:
            ready_cycles[first:last] = False
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], ready=ready_cycles,
                      progress=None).run()


def spec_error(value_i, value_q, eta_re, eta_im, scale):
    """e of the datapath chapter, written out again for the check."""
    def sat16(x):
        return max(-32768, min(32767, x))
    zs_re, zs_im = sat16(value_i >> scale), sat16(value_q >> scale)
    return sat16((eta_re * zs_im + eta_im * zs_re + 8192) >> 14)


@pytest.fixture(scope="module")
def pulse_setup():
    """Scale shift and eta word that make tone 9's e a known value of 256 to 511, from a run without them."""
    quiet = run(capture_ops())
    value = int(quiet.completed[3]["i"][PULSED])
    assert value == int(quiet.completed[4]["i"][PULSED]) != 0
    scale = max(abs(value).bit_length() - 9, 0)
    eta_im = 16384 if value > 0 else -16384
    error = spec_error(value, 0, 0, eta_im, scale)
    assert 256 <= error < 512
    return quiet, (scale, (eta_im & 0xFFFF) << 16), error


@pytest.fixture(scope="module")
def pulsed(pulse_setup):
    _, eta, _ = pulse_setup
    return run(capture_ops(eta=eta))


def test_quiet_windows_send_empty_event_frames(pulse_setup):
    print("capture block: with eta zero every window sends a header-only event frame behind its window frame")
    quiet, _, _ = pulse_setup
    assert len(quiet.completed) >= 10
    for entry in quiet.completed:
        window_frame, event_frame = entry["frame"], entry["event_frame"]
        assert len(event_frame) == 48
        assert event_frame[:21] == window_frame[:21] and event_frame[22:24] == window_frame[22:24]
        assert event_frame[21] == 2 and event_frame[24:44] == bytes(20)
        assert event_frame[44:] == struct.pack("<I", crc32_bitwise(event_frame[:44]))
        assert entry["measurements"][PULSED] == 0 and not entry["pulse"].any()


def test_measurement_is_offset_and_error(pulse_setup, pulsed):
    print("capture block: m = 256 p + e from the record, eta and TRACK_SCALE, with the loop off")
    _, (scale, word), error = pulse_setup
    eta_im = track.signed(word >> 16, 16)
    for number, entry in enumerate(pulsed.completed):
        expected = spec_error(int(entry["i"][PULSED]), int(entry["q"][PULSED]), 0, eta_im, scale)
        assert entry["measurements"][PULSED] == (expected if number in (3, 4) else 0)
        assert entry["measurements"][QUIET] == 0
    assert pulsed.completed[3]["measurements"][PULSED] == error


def test_pulse_event_and_frame(pulse_setup, pulsed):
    print("capture block: a two-window step of e gives one event of length 3 in window 5's event frame")
    _, _, error = pulse_setup
    pulses = [bool(entry["pulse"][PULSED]) for entry in pulsed.completed[:9]]
    assert pulses == [False, False, False, True, True, True, True, False, False]

    # trigger in window 3 (d = e > 100), e again in window 4 (above 100 >> 1), m = 0 ends it in window 5
    events = [(number, event) for number, entry in enumerate(pulsed.completed)
              for event in entry["capture"]["events"]]
    assert len(events) == 1
    number, event = events[0]
    assert number == 5
    assert (event.tone, event.trigger_seq, event.length, event.peak_pos) == (PULSED, 3, 3, 0)
    assert (event.peak, event.area, event.baseline) == (error, 2 * error, 0)
    assert not (event.truncated or event.flagged or event.retuned or event.coincident)

    frame = pulsed.completed[5]["event_frame"]
    assert len(frame) == 64 and frame[24:32] == bytes([1, 0, 0, 0, 0, 0, 0, 0])
    assert frame[32:34] == bytes([PULSED, 0]) and frame[34:36] == bytes([3, 0]) and frame[36:38] == bytes([3, 0])
    assert frame[38:40] == struct.pack("<H", error) and frame[40:44] == struct.pack("<I", 2 * error)
    assert frame[44:48] == bytes(4)
    assert pulsed.completed[3]["event_frame"][30:32] == bytes([1, 0])
    assert pulsed.counter_value("CAPTURE_TRIGGERS", CYCLES) == (1, True)
    assert pulsed.counter_value("CAPTURE_EVENTS", CYCLES) == (1, True)
    assert pulsed.counter_value("CAPTURE_TRUNCATED", CYCLES) == (0, True)


def test_pulse_records_reseed_the_monitor(pulsed):
    print("capture block: the monitor leaves pulse records alone and re-seeds the tone after them")
    warm = 0x40

    def monitor_bits(entry, tone):
        return int(entry["frame"][32 + 9 * tone + 8]) & 0x70

    pulsed_bits = [monitor_bits(entry, PULSED) for entry in pulsed.completed[:9]]
    quiet_bits = [monitor_bits(entry, QUIET) for entry in pulsed.completed[:9]]

    # window 0 carries the reconfiguration flag, windows 3 to 6 are pulse records, window 7 re-seeds
    assert pulsed_bits == [0, warm, warm, 0, 0, 0, 0, 0, warm]
    assert quiet_bits == [0] + [warm] * 8


def test_output_order_and_suppression(pulse_setup):
    print("capture block: EVENTS suppresses every window frame without a drop, and event frames still leave")
    _, eta, _ = pulse_setup
    model = run(capture_ops(mode=EVENTS, eta=eta))
    assert all(entry["output"] == "suppressed" for entry in model.completed)
    sent = [entry for entry in model.completed if entry["event_output"] == "sent"]
    assert len(sent) >= 8
    assert model.counter_value("DROPS", CYCLES) == (0, True)
    assert model.counter_value("CAPTURE_DROPS", CYCLES) == (0, True)
    assert model.completed[5]["event_frame"][24] == 1


def test_stall_drops_frames_of_both_kinds():
    print("capture block: a long stall drops window frames by the finish rule and event frames by the bank rule")
    stall = (drain_cycle(0) + 500, drain_cycle(5) + 1300)
    model = run(capture_ops(), ready=[stall])

    # window frame 1 starts before the stall and holds the FIFO until it ends, so window frames 2 to 4 miss
    # the finish of the window after them. Event frames 1, 2 and 3 wait in the three banks, so the drains of
    # windows 4 and 5 drop event frames 1 and 2. Window frame 5 and event frames 3 and 4 fit after the stall.
    outputs = [entry["output"] for entry in model.completed[:7]]
    events = [entry["event_output"] for entry in model.completed[:7]]
    assert outputs == ["sent", "sent", "dropped", "dropped", "dropped", "sent", "sent"]
    assert events == ["sent", "dropped", "dropped", "sent", "sent", "sent", "sent"]
    read = drain_cycle(8)
    assert model.counter_value("DROPS", read) == (3, True)
    assert model.counter_value("CAPTURE_DROPS", read) == (2, True)
    assert model.counter_value("CAPTURE_EVENTS", read) == (0, True)
    drops = model.counter_spans["CAPTURE_DROPS"][:, 0].tolist()
    assert drops == [drain_cycle(4), drain_cycle(5)]


def test_capture_registers_and_rejections():
    print("capture block: register read-back, status, and the rejected writes")
    transfers = [("write", "CAPTURE_MODE", "0x30"), ("write", "CAPTURE_MODE", "0x20"),
                 ("write", "CAPTURE_CONTROL", "0x0D00"), ("write", "CAPTURE_TIMING", "0x00000100"),
                 ("write", "CAPTURE_STATUS", 0), ("write", "0x2C0", 0), ("write", "CAPTURE_BASELINE:3", 0),
                 ("write", "0x4400", 0), ("read", "CAPTURE_MODE", None), ("read", "CAPTURE_CONTROL", None),
                 ("read", "CAPTURE_TIMING", None), ("read", "CAPTURE_COINCIDENCE", None),
                 ("read", f"CAPTURE_THRESHOLD:{PULSED}", None), ("read", f"CAPTURE_ENABLE:{QUIET}", None),
                 ("read", "CAPTURE_STATUS", None)]
    extra = [{"cycle": 1000 + 8 * number, kind: target, "data": data} if kind == "write" else
             {"cycle": 1000 + 8 * number, kind: target} for number, (kind, target, data) in enumerate(transfers)]
    extra += [{"cycle": 3000, "read": "CAPTURE_STATUS"},
              {"cycle": 3004, "write": "CAPTURE_MODE", "data": "0x21"},
              {"cycle": 3008, "read": "STATUS"}]
    model = run(capture_ops(extra=extra), cycles=8000)
    accesses = {access.cycle: access for access in model.control.accesses}
    value = ERROR_BITS["VALUE_REJECTED"]
    address = ERROR_BITS["ADDRESS"]
    assert [accesses[cycle].error for cycle in range(1000, 1064, 8)] == [1] * 8
    assert [accesses[cycle].reason for cycle in range(1000, 1032, 8)] == ["VALUE_REJECTED"] * 4
    assert [accesses[cycle].reason for cycle in range(1032, 1064, 8)] == ["ADDRESS"] * 4
    assert model.control.error & (1 << value) and model.control.error & (1 << address)

    # read-back of the values written last, the per-tone words, and the setting in force
    reads = [accesses[cycle].read_data for cycle in range(1064, 1120, 8)]
    assert reads == [0x11, 0x1400, 0x00024001, 0x10, 100, 1, 0]
    assert accesses[3000].read_data == 0x11 and accesses[3000].mask == 0xFFFFFFFF

    # a mode write while running is held as pending settings
    assert accesses[3008].read_data & (1 << 9)
    assert REGISTERS["CAPTURE_DROPS"] == 0x2BC


def test_loop_ignores_pulse_records():
    print("capture block: a pulse record is neither usable nor an outlier for the loop")
    loop = TrackingLoop(2)
    for tone in range(2):
        loop.region_write(tone, track.WORD_ETA, 16384)
        loop.region_write(tone, track.WORD_ENABLE, 1)
    settings = Settings(scale=0, gain=0, bound=8, outlier_limit=100, outlier_runs=1, step=4, hysteresis=0)

    # tone 0 is an outlier (|e| = 500 > 100) and tone 1 usable, but both are pulse records
    result = loop.drain([0, 0], [500, 50], [False, False], 0, Tag(track=True), False, MODE_RUN, settings,
                        False, False, pulse=[True, True])
    assert result.outliers == [False, False] and result.reacquires == [False, False]
    assert [loop.state_of(tone) for tone in range(2)] == [(0, 0, 0, 0), (0, 0, 0, 0)]

    # without the pulse bits the same records move both estimates
    result = loop.drain([0, 0], [500, 50], [False, False], 0, Tag(track=True), False, MODE_RUN, settings,
                        False, False)
    assert result.reacquires == [True, False]
    assert [loop.state_of(tone)[2] for tone in range(2)] == [500, 50]


def test_monitor_takes_pulse_records_as_retuned():
    print("capture block: the monitor neither judges nor learns from a pulse record, and re-seeds after it")
    settings = MonitorSettings(enable=True, substitute=True, k=1, warmup=1, restart=0)
    monitor = QualityMonitor(1)
    monitor.frame(1, [100], [100], [0], settings)
    monitor.frame(1, [100], [100], [0], settings)

    # a far record inside a pulse leaves unjudged and unsubstituted
    out_i, out_q, flags, events = monitor.frame(1, [9000], [-9000], [0], settings, pulse=[True])
    assert (out_i, out_q, flags, events) == ([9000], [-9000], [0], 0)

    # the next usable record moves the mean to itself, and the one after is judged against it
    out_i, _, flags, events = monitor.frame(1, [500], [500], [0], settings)
    assert (out_i, flags, events) == ([500], [0], 0)
    _, _, flags, events = monitor.frame(1, [500], [500], [0], settings)
    assert (flags, events) == ([0], 0)


def test_mode_landing_clears_and_aborts(pulse_setup):
    print("capture block: a mode write while running lands with a new epoch, and the clearing aborts the pulse")
    _, eta, _ = pulse_setup
    landing = FIRST + 5 * LENGTH
    extra = [{"cycle": 2 * landing - 100, "write": "CAPTURE_MODE", "data": EVENTS},
             {"cycle": 2 * landing - 60, "read": "CAPTURE_STATUS"},
             {"cycle": 2 * landing + 40, "read": "CAPTURE_STATUS"},
             {"cycle": 2 * landing + 60, "read": "CAPTURE_MODE"}]
    model = run(capture_ops(eta=eta, extra=extra))
    entries = model.completed

    # the write is held and lands at window 5's start, whose window is the first of the new epoch
    assert [entry["window"].first for entry in entries[:7]] == [True, False, False, False, False, True, False]
    assert [entry["window"].capture for entry in entries[:7]] == [0x11] * 5 + [0x21] * 2
    assert [entry["output"] for entry in entries[4:7]] == ["sent", "suppressed", "suppressed"]
    reads = {access.cycle: access.read_data for access in model.control.accesses if not access.write}
    assert [reads[2 * landing - 60], reads[2 * landing + 40], reads[2 * landing + 60]] == [0x11, 0x21, 0x21]

    # window 4 is the last of its epoch, so the pulse goes on flagged, and window 5 clears it unsent
    assert entries[4]["flags"] & 4 and entries[4]["pulse"][PULSED]
    assert entries[5]["capture"]["aborted"] == 1 and not entries[5]["pulse"][PULSED]
    assert sum(len(entry["capture"]["events"]) for entry in entries) == 0
    assert model.counter_value("CAPTURE_ABORTED", drain_cycle(8)) == (1, True)
    assert model.counter_value("CAPTURE_TRIGGERS", drain_cycle(8)) == (1, True)
