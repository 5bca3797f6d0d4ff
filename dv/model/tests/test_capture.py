# Photon-pulse capture arithmetic
import struct
import zlib

import numpy as np

from tbx_model import capture
from tbx_model.capture import (ACTIVE, HOLDOFF, IDLE, WARMUP, CaptureSettings, CaptureTones, Event, EventHistory,
                               event_frame_bytes, event_max, store_events)
from tbx_model.fixed import crc32_bitwise

POSITIVE = CaptureSettings(negative=False, gain=0, end_shift=1, holdoff=0, max_length=64, warmup=1)


def feed(tones, settings, seq, meas, threshold=50, enable=True, flags=None, retune=None, first=False, on=True):
    """Drain one window through every tone with the same threshold and enable."""
    count = tones.tones
    meas = meas if isinstance(meas, list) else [meas] * count
    flags = flags if flags is not None else [0] * count
    retune = retune if retune is not None else [False] * count
    return tones.window(settings, seq, first, on, [threshold] * count, [enable] * count, meas, flags, retune)


def settled(settings, baseline, tones=1):
    """Tones left in IDLE with the given baseline, seeded by one usable record."""
    capture_tones = CaptureTones(tones)
    feed(capture_tones, CaptureSettings(warmup=1), 0, baseline, threshold=0xFFFF)
    assert capture_tones.state(0) == (baseline << 12, IDLE, 0)
    return capture_tones


def test_settings_from_registers():
    print("capture: register fields and reset values")
    assert CaptureSettings.from_registers() == CaptureSettings()
    assert CaptureSettings() == CaptureSettings(True, False, 4, 1, 4, 64, 16, 16)

    # polarity clear, veto set, G_b 8, R 12; H 7, L 200, W 0; C 0xABC
    settings = CaptureSettings.from_registers(0x0000C802, 0x0000C807, 0x0000FABC)
    assert settings == CaptureSettings(False, True, 8, 12, 7, 200, 0, 0xABC)
    assert settings.polarity == 1 and settings.warmup_length == 1
    assert CaptureSettings().polarity == -1


def test_rejected_writes():
    print("capture: rejected mode, control and timing values")
    assert capture.mode_rejected(0x30) and capture.mode_rejected(0x31)
    assert capture.mode_rejected(0x10) and capture.mode_rejected(0x20)
    assert not capture.mode_rejected(0x00) and not capture.mode_rejected(0x01)
    assert not capture.mode_rejected(0x11) and not capture.mode_rejected(0x21)
    assert capture.control_rejected(0x0D00) and not capture.control_rejected(0x0C00)
    assert capture.timing_rejected(0x0100) and capture.timing_rejected(0x0000)
    assert not capture.timing_rejected(0x0200)


def test_warmup_seeds_and_follows():
    print("capture: warm-up seeds the baseline and follows with the gain shift")
    settings = CaptureSettings(negative=False, gain=1, warmup=3)
    tones = CaptureTones(1)
    assert tones.state(0) == (0, WARMUP, 0)

    # seed: 100 x 4096
    result = feed(tones, settings, 0, 100)
    assert tones.state(0) == (409600, WARMUP, 1) and result.pulse == [False]

    # an over-range record changes nothing
    feed(tones, settings, 1, 5000, flags=[0x1])
    assert tones.state(0) == (409600, WARMUP, 1)

    # 409600 + rnd(819200 - 409600, 1) = 614400
    feed(tones, settings, 2, 200)
    assert tones.state(0) == (614400, WARMUP, 2)

    # 614400 + rnd(1228800 - 614400, 1) = 921600, and the third usable record ends the warm-up
    feed(tones, settings, 3, 300)
    assert tones.state(0) == (921600, IDLE, 0)


def test_warmup_rounds_half_up():
    print("capture: the baseline step rounds half up")
    settings = CaptureSettings(negative=False, gain=3, warmup=2)
    tones = CaptureTones(1)
    feed(tones, settings, 0, 0)

    # rnd(4 x 4096, 3) = 2048, rnd(-3 x 4096 - 2048, 3) = rnd(-14336, 3) = -1792
    feed(tones, settings, 1, 4)
    assert tones.state(0) == (2048, IDLE, 0)
    feed(tones, settings, 2, -3, threshold=0xFFFF)
    assert tones.state(0) == (256, IDLE, 0)


def test_warmup_zero_counts_as_one():
    print("capture: W = 0 ends the warm-up after one usable record")
    tones = CaptureTones(2)
    feed(tones, CaptureSettings(warmup=0), 0, [7, 9], enable=True)
    assert tones.state(0) == (7 << 12, IDLE, 0) and tones.state(1) == (9 << 12, IDLE, 0)


def test_no_trigger_in_warmup():
    print("capture: a record far from the baseline does not trigger during warm-up")
    settings = CaptureSettings(negative=False, gain=12, warmup=3)
    tones = CaptureTones(1)
    results = [feed(tones, settings, seq, value, threshold=0) for seq, value in enumerate((0, 100000, 100000))]
    assert sum(result.triggers for result in results) == 0
    assert not any(result.pulse[0] for result in results)

    # the baseline crept up by rnd(409,600,000, 12) = 100,000 and then rnd(409,500,000, 12) = 99,976 units
    assert tones.state(0) == (199976, IDLE, 0)


def test_trigger_and_baseline_in_idle():
    print("capture: IDLE triggers above the threshold and otherwise follows the input")
    settings = CaptureSettings(negative=True, gain=2, warmup=1)
    tones = settled(settings, 1000)

    # d = -(960 - 1000) = 40 is not above 50, so 4,096,000 + rnd(3,932,160 - 4,096,000, 2) = 4,055,040
    result = feed(tones, settings, 5, 960)
    assert result.triggers == 0 and result.pulse == [False]
    assert tones.state(0) == (4055040, IDLE, 0)

    # a record above the baseline gives d < 0 with negative polarity
    feed(tones, settings, 6, 1200)
    assert tones.state(0)[1] == IDLE

    # bi = rnd(4,055,040 + rnd(4,915,200 - 4,055,040, 2), 12) = rnd(4,270,080, 12) = 1043, d = 1043 - 980 = 63
    result = feed(tones, settings, 0x12345, 980)
    assert result.triggers == 1 and result.pulse == [True] and result.events == []
    assert tones.state(0) == (4270080, ACTIVE, 1)
    assert tones.tone[0].trigger_seq == 0x2345
    assert (tones.tone[0].peak, tones.tone[0].peak_pos, tones.tone[0].area) == (63, 0, 63)


def test_threshold_is_strict():
    print("capture: d equal to the threshold does not trigger")
    settings = CaptureSettings(negative=False, warmup=1)
    tones = settled(settings, 0)
    assert feed(tones, settings, 1, 50, threshold=50).triggers == 0
    tones = settled(settings, 0)
    assert feed(tones, settings, 1, 51, threshold=50).triggers == 1


def test_pulse_fields_and_end():
    print("capture: a pulse adds its area, finds its peak, notes flags and retunes, and ends below T >> R")
    settings = CaptureSettings(negative=False, end_shift=1, holdoff=2, warmup=1, gain=0)
    tones = settled(settings, 1000)
    pulses = []

    # T = 50 and R = 1 give the end level 25
    pulses.append(feed(tones, settings, 7, 1060).pulse[0])
    pulses.append(feed(tones, settings, 8, 1090).pulse[0])
    pulses.append(feed(tones, settings, 9, 3000, flags=[0x2]).pulse[0])
    pulses.append(feed(tones, settings, 10, 3000, retune=[True]).pulse[0])
    pulses.append(feed(tones, settings, 11, 1030).pulse[0])
    assert tones.state(0) == (1000 << 12, ACTIVE, 5)
    result = feed(tones, settings, 12, 1025)
    pulses.append(result.pulse[0])

    # area 60 + 90 + 30, peak 90 at record 1, ended by the sixth record
    assert result.events == [Event(tone=0, trigger_seq=7, length=6, peak_pos=1, truncated=False, flagged=True,
                                   retuned=True, coincident=False, peak=90, area=180, baseline=1000)]
    assert result.truncated == 0
    assert tones.state(0) == (1000 << 12, HOLDOFF, 2)

    # two hold-off records, then an ordinary record that moves the baseline again (G_b = 0)
    pulses.append(feed(tones, settings, 13, 5000).pulse[0])
    assert tones.state(0) == (1000 << 12, HOLDOFF, 1)
    pulses.append(feed(tones, settings, 14, 5000).pulse[0])
    assert tones.state(0) == (1000 << 12, IDLE, 0)
    pulses.append(feed(tones, settings, 15, 1010).pulse[0])
    assert tones.state(0) == (1010 << 12, IDLE, 0)
    assert pulses == [True] * 8 + [False]


def test_unusable_by_enable_sets_no_bit():
    print("capture: a record left out by the tone's enable counts in the length but sets no bit")
    settings = CaptureSettings(negative=False, holdoff=0, warmup=1)
    tones = settled(settings, 0)
    feed(tones, settings, 1, 100)
    feed(tones, settings, 2, 100, enable=False)
    result = feed(tones, settings, 3, 0)
    assert [(e.length, e.flagged, e.retuned, e.area) for e in result.events] == [(3, False, False, 100)]
    assert tones.state(0) == (0, IDLE, 0)


def test_peak_saturates_and_moves():
    print("capture: the peak saturates at 65,535, and a later larger record moves its position")
    settings = CaptureSettings(negative=False, warmup=1, holdoff=0)
    tones = settled(settings, 0)
    feed(tones, settings, 1, 70000)
    feed(tones, settings, 2, 65535)
    feed(tones, settings, 3, 80000)
    result = feed(tones, settings, 4, 0)
    (event,) = result.events
    assert (event.peak, event.peak_pos, event.area, event.length) == (65535, 2, 215535, 4)


def test_truncation():
    print("capture: a pulse that reaches L is truncated and the tone warms up again")
    settings = CaptureSettings(negative=False, warmup=2, max_length=3, holdoff=5, gain=0)
    tones = CaptureTones(1)
    feed(tones, settings, 0, 0)
    feed(tones, settings, 1, 0)
    assert tones.state(0) == (0, IDLE, 0)
    feed(tones, settings, 2, 80)
    feed(tones, settings, 3, 80)
    result = feed(tones, settings, 4, 80)
    assert result.truncated == 1
    assert result.events == [Event(0, 2, 3, 0, True, False, False, False, 80, 240, 0)]
    assert tones.state(0) == (0, WARMUP, 0)

    # the step gets a new baseline: seed, then IDLE at 80 without a trigger
    assert feed(tones, settings, 5, 80).pulse == [False]
    feed(tones, settings, 6, 80)
    assert tones.state(0) == (80 << 12, IDLE, 0)


def test_end_at_the_maximum_length_is_not_truncated():
    print("capture: a pulse that falls below T >> R in its L-th record ends normally")
    settings = CaptureSettings(negative=False, warmup=1, max_length=2, holdoff=3)
    tones = settled(settings, 0)
    feed(tones, settings, 1, 60)
    result = feed(tones, settings, 2, 10)
    assert result.truncated == 0 and [event.truncated for event in result.events] == [False]
    assert tones.state(0) == (0, HOLDOFF, 3)


def test_lowered_limits_apply_at_once():
    print("capture: a lowered L ends a longer pulse and a lowered W ends a longer warm-up")
    settings = CaptureSettings(negative=False, warmup=1, max_length=10, holdoff=0)
    tones = settled(settings, 0)
    for seq in range(1, 5):
        feed(tones, settings, seq, 60)
    assert tones.state(0) == (0, ACTIVE, 4)
    result = feed(tones, CaptureSettings(negative=False, warmup=1, max_length=3, holdoff=0), 5, 60)
    assert [(event.length, event.truncated) for event in result.events] == [(5, True)]

    tones = CaptureTones(1)
    for seq in range(4):
        feed(tones, CaptureSettings(warmup=10), seq, 0)
    assert tones.state(0) == (0, WARMUP, 4)
    feed(tones, CaptureSettings(warmup=2), 4, 0)
    assert tones.state(0) == (0, IDLE, 0)


def test_clearing_aborts_active_pulses():
    print("capture: the first window of an epoch clears every tone and counts active pulses as aborted")
    settings = CaptureSettings(negative=False, warmup=1, holdoff=3)
    tones = CaptureTones(3)
    feed(tones, settings, 0, 0)
    feed(tones, settings, 1, [100, 100, 0])
    feed(tones, settings, 2, [0, 100, 0])
    assert [tones.state(t)[1] for t in range(3)] == [HOLDOFF, ACTIVE, IDLE]

    # capture off for the clearing window: nothing else happens
    result = feed(tones, settings, 3, 500, first=True, on=False)
    assert (result.aborted, result.events, result.triggers, result.pulse) == (1, [], 0, [False] * 3)
    assert [tones.state(t) for t in range(3)] == [(0, WARMUP, 0)] * 3

    # capture on for the clearing window: its records warm the tones up
    feed(tones, settings, 4, 0)
    feed(tones, settings, 5, [100, 0, 0])
    result = feed(tones, settings, 6, 20, first=True)
    assert result.aborted == 1 and result.events == [] and result.pulse == [False] * 3
    assert [tones.state(t) for t in range(3)] == [(20 << 12, IDLE, 0)] * 3


def test_capture_off_changes_nothing():
    print("capture: a window with capture off changes no state and marks no pulse record")
    settings = CaptureSettings(negative=False, warmup=1, holdoff=2)
    tones = settled(settings, 0)
    feed(tones, settings, 1, 100)
    before = tones.state(0)
    result = feed(tones, settings, 2, 0, on=False)
    assert tones.state(0) == before and result.pulse == [False] and result.events == []


def test_tracking_offset_enters_m():
    print("capture: a retuned tone keeps its baseline because m includes 256 p")
    settings = CaptureSettings(negative=False, warmup=1, gain=0)
    tones = CaptureTones(1)

    # offset 2 bins with e = -12 is the same resonance as offset 0 with e = 500
    feed(tones, settings, 0, 256 * 2 - 12)
    result = feed(tones, settings, 1, 500, threshold=0)
    assert result.triggers == 0 and tones.state(0) == (500 << 12, IDLE, 0)


def test_event_layout():
    print("capture: the 16 bytes of an event")
    event = Event(tone=0x3A5, trigger_seq=0xBEEF, length=200, peak_pos=17, truncated=True, flagged=False,
                  retuned=True, coincident=True, peak=0x1234, area=0x89ABCDEF, baseline=-2)
    data = event.to_bytes()

    # bits 9:0 tone, 12 truncated, 14 retuned, 15 coincident: 0x3A5 | 0x1000 | 0x4000 | 0x8000 = 0xD3A5
    assert data == bytes([0xA5, 0xD3, 0xEF, 0xBE, 200, 17, 0x34, 0x12, 0xEF, 0xCD, 0xAB, 0x89,
                          0xFE, 0xFF, 0xFF, 0xFF])
    assert Event(1, 0, 2, 0, False, True, False, False, 0, 0, 0).to_bytes()[:2] == bytes([0x01, 0x20])


def test_event_frame_bytes():
    print("capture: header, events, trailer and CRC of an event frame")
    header = {"sequence": 0x01020304, "epoch": 5, "timestamp": 0x1122334455667788, "length": 1024, "flags": 6,
              "sweep": 0xFFFE}
    events = [Event(3, 1, 2, 0, False, False, False, False, 60, 100, 7),
              Event(9, 1, 4, 1, False, False, False, True, 70, 200, -7)]
    frame = event_frame_bytes(header, events, lost=2, vetoed=1, triggers=0x1F, tones=64)
    assert len(frame) == 16 * (3 + 2)
    assert frame[0:4] == bytes([4, 3, 2, 1]) and frame[4:8] == bytes([5, 0, 0, 0])
    assert frame[8:16] == bytes([0x88, 0x77, 0x66, 0x55, 0x44, 0x33, 0x22, 0x11])
    assert frame[16:24] == bytes([0x00, 0x04, 64, 0, 6, 2, 0xFE, 0xFF])
    assert frame[24:32] == bytes([2, 0, 2, 0, 1, 0, 0x1F, 0])
    assert frame[32:48] == events[0].to_bytes() and frame[48:64] == events[1].to_bytes()
    assert frame[64:76] == bytes(12)
    assert frame[76:80] == struct.pack("<I", crc32_bitwise(frame[:76]))

    # a quiet window: header and trailer only
    quiet = event_frame_bytes(header, [], 0, 0, 0, 1024)
    assert len(quiet) == 48 and quiet[18:20] == bytes([0, 4]) and quiet[24:32] == bytes(8)
    assert quiet[44:48] == struct.pack("<I", zlib.crc32(quiet[:44]))


def test_event_frame_from_descriptor():
    print("capture: the header of an event frame from a window's start and counter offset")

    class Descriptor:
        sequence, epoch, start, offset, length, sweep, flags = 9, 2, 1000, 24, 2048, 3, 4

    frame = event_frame_bytes(Descriptor(), [], 0, 0, 0, 64)
    assert frame[8:16] == struct.pack("<Q", 8 * 1024)
    assert frame[16:24] == bytes([0, 8, 64, 0, 4, 2, 3, 0])


def test_event_max_cut():
    print("capture: events beyond E_max are lost in tone order")
    assert event_max(1024) == 256 and event_max(64) == 16
    history = EventHistory()
    events = [Event(tone, 0, 2, 0, False, False, False, False, 1, 1, 0) for tone in range(20)]
    sent, lost, vetoed = store_events(events, 64, history, veto=False)
    assert [event.tone for event in sent] == list(range(16)) and (lost, vetoed) == (4, 0)


def test_coincidence_marks():
    print("capture: a window is coincident when its triggers and a neighbour's exceed C")
    history = EventHistory()

    # n = 2, 2, 0, 0, 4 with C = 3
    assert history.drained(0, 2, 3) is False
    assert history.drained(1, 2, 3) is True
    assert history.drained(2, 0, 3) is True
    assert history.drained(3, 0, 3) is False
    assert history.drained(4, 4, 3) is True
    assert [history.coincident(seq) for seq in range(4)] == [True, True, False, True]

    # C is that of the drain that marks: with C = 4 window 4 is not marked by n_4 + n_5 = 4
    assert history.drained(5, 0, 4) is False
    assert history.coincident(4) is False


def test_coincidence_by_low_bits():
    print("capture: marks are found by the low 16 bits of the trigger window's sequence number")
    history = EventHistory()
    for seq in range(0x10000 - 2, 0x10000 + 3):
        history.drained(seq, 10 if seq == 0x10000 else 0, 5)
    assert history.coincident(0xFFFF) and history.coincident(0x0000) and history.coincident(0x0001)
    assert not history.coincident(0xFFFE)


def test_veto():
    print("capture: coincident events carry the bit, and the veto takes them out but not out of E_max")
    history = EventHistory()
    history.drained(0, 1, 0)
    history.drained(1, 0, 0)
    assert history.coincident(0) and history.coincident(1) is False

    events = [Event(tone, tone % 2, 2, 0, False, False, False, False, 1, 1, 0) for tone in range(18)]
    sent, lost, vetoed = store_events(events, 64, history, veto=False)
    assert (lost, vetoed) == (2, 0)
    assert [event.coincident for event in sent] == [True, False] * 8
    assert not any(event.coincident for event in events)

    sent, lost, vetoed = store_events(events, 64, history, veto=True)
    assert (lost, vetoed) == (2, 8)
    assert [event.tone for event in sent] == list(range(1, 16, 2))


# Properties over random inputs
def test_baseline_converges_for_every_gain():
    print("capture: the baseline comes within 1/256 bin of a constant input for every G_b")
    rng = np.random.default_rng(11)
    for gain in range(13):
        settings = CaptureSettings(negative=bool(gain % 2), gain=gain, warmup=1)
        start, level = (int(value) for value in rng.integers(-30000, 30000, 2))
        tones = settled(settings, start)
        records = 24 << gain
        for seq in range(records):
            feed(tones, settings, seq + 1, level, threshold=0xFFFF, enable=True)
        baseline, phase, _ = tones.state(0)
        assert phase == IDLE
        assert abs(baseline - (level << 12)) <= 1 << 11, (gain, baseline, level)
        print(f"  G_b {gain:2d}: {records} records from {start} to {level}, baseline off by "
              f"{baseline - (level << 12)} / 4096")


def reference_pulses(deviations, usable, threshold, settings):
    """Expected pulse windows of one tone in IDLE from the start: each trigger with the windows up to its end
    and hold-off, from a plain walk over the deviations."""
    pulses = []
    window = 0
    level = threshold >> settings.end_shift
    while window < len(deviations):
        if not (usable[window] and deviations[window] > threshold):
            window += 1
            continue
        trigger = window
        end = None
        for later in range(trigger + 1, len(deviations)):
            length = later - trigger + 1
            if (usable[later] and deviations[later] <= level) or length >= settings.max_length:
                end = later
                break
        if end is None:
            pulses.append((trigger, len(deviations) - 1, None))
            break
        truncated = not (usable[end] and deviations[end] <= level)
        last = end if truncated else end + settings.holdoff
        pulses.append((trigger, min(last, len(deviations) - 1), end - trigger + 1))
        window = last + 1
        if truncated:
            break
    return pulses


def test_pulse_records_run_from_trigger_to_hold_off():
    print("capture: pulse records run from the trigger to the last hold-off record")
    rng = np.random.default_rng(5)
    checked = 0
    for trial in range(60):
        settings = CaptureSettings(negative=bool(trial % 2), gain=int(rng.integers(0, 13)),
                                   end_shift=int(rng.integers(0, 4)), holdoff=int(rng.integers(0, 6)),
                                   max_length=int(rng.integers(2, 12)), warmup=1)
        threshold = int(rng.integers(0, 200))
        windows = 80
        deviations = [int(value) for value in rng.choice([-50, 0, threshold // 3, threshold, threshold + 1, 400],
                                                         windows)]
        usable = [bool(value) for value in rng.random(windows) > 0.15]
        tones = settled(settings, 0)

        # Drive m against the baseline in force, so that each record's d is the drawn deviation
        pulse = []
        events = []
        for window in range(windows):
            bi = (tones.tone[0].baseline + 2048) >> 12
            measurement = bi + settings.polarity * deviations[window]
            result = feed(tones, settings, window, measurement, threshold=threshold,
                          flags=[0 if usable[window] else 0x4])
            pulse.append(result.pulse[0])
            events += [(event.trigger_seq, event.length) for event in result.events]
            if tones.state(0)[1] == WARMUP:
                break
        expected = reference_pulses(deviations[:len(pulse)], usable[:len(pulse)], threshold, settings)
        marked = [False] * len(pulse)
        for first, last, _ in expected:
            marked[first:last + 1] = [True] * (last + 1 - first)
        assert pulse == marked, (trial, expected)
        assert events == [(first, length) for first, _, length in expected if length is not None]
        checked += len(expected)
    print(f"  {checked} pulses over 60 random runs")


def test_no_trigger_in_random_warmup():
    print("capture: no trigger during warm-up, however far the records are from the baseline")
    rng = np.random.default_rng(9)
    for trial in range(40):
        warmup = int(rng.integers(0, 20))
        settings = CaptureSettings(negative=bool(trial % 2), gain=int(rng.integers(0, 13)), warmup=warmup)
        tones = CaptureTones(4)
        usable_seen = 0
        seq = 0
        while usable_seen < max(warmup, 1):
            flags = [int(value) for value in rng.choice([0, 0, 0, 1, 8], 4)]
            meas = [int(value) for value in rng.integers(-500000, 500000, 4)]
            result = feed(tones, settings, seq, meas, threshold=0, flags=[flags[0]] * 4)
            assert result.triggers == 0 and not any(result.pulse)
            usable_seen += flags[0] == 0
            seq += 1
        assert all(tones.state(tone)[1] == IDLE for tone in range(4))
