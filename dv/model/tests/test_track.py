# Resonance-tracking loop
import struct
import zlib

import numpy as np

from tbx_model import track
from tbx_model.fixed import crc32_bitwise
from tbx_model.track import (MODE_HOLD, MODE_OFF, MODE_RUN, Settings, Tag, TrackingLoop, clamp, decide,
                             error_of, frame_beats_tracked, frame_bytes_tracked, frame_header)

UNIT_ETA = 16384
ON = Tag(track=True)
SETTINGS = Settings(scale=0, gain=0, bound=8, outlier_limit=4000, outlier_runs=3, step=4, hysteresis=0)


def make_loop(tones=2, eta=(UNIT_ETA, 0), enable=True):
    loop = TrackingLoop(tones)
    for tone in range(tones):
        loop.region_write(tone, track.WORD_ETA, (eta[0] & 0xFFFF) | ((eta[1] & 0xFFFF) << 16))
        loop.region_write(tone, track.WORD_ENABLE, int(enable))
    return loop


def run(loop, errors, tag=ON, settings=SETTINGS, mode=MODE_RUN, win_flags=0, saturated=None, after_land=False,
        held_at_drain=False, held_at_request=False):
    """Drain one window in which each tone's Q carries the error it should give with a unit eta."""
    tones = loop.tones
    values_q = list(errors) + [0] * (tones - len(errors))
    saturated = saturated or [False] * tones
    return loop.drain([0] * tones, values_q, saturated, win_flags, tag, after_land, mode, settings,
                      held_at_drain, held_at_request)


def estimates(loop):
    return [loop.state_of(tone)[2] for tone in range(loop.tones)]


def offsets(loop):
    return [loop.state_of(tone)[:2] for tone in range(loop.tones)]


def test_error_rounding_and_saturation():
    print("track: e from the scaled record, rounded and saturated")
    # 12345 x 2000 - 6789 x 1000 = 17,901,000, and 17,909,192 >>> 14 = 1093
    assert error_of(1000, 2000, 12345, -6789, 0) == 1093

    # ties round up, so +0.5 gives 1 and -0.5 gives 0
    assert error_of(0, 8192, 1, 0, 0) == 1
    assert error_of(0, -8192, 1, 0, 0) == 0
    assert error_of(0, -8193, 1, 0, 0) == -1

    # the imaginary part of eta multiplies the real part of zs
    assert error_of(-4000, 0, 0, UNIT_ETA, 0) == -4000

    # the scale shift rounds toward minus infinity before the saturation to 16 bits
    assert error_of(0, -1, UNIT_ETA, 0, 4) == -1
    assert error_of(0, 0x7FFFFFFF, UNIT_ETA, 0, 0) == 32767
    assert error_of(0, -(1 << 31), UNIT_ETA, 0, 31) == -1
    assert error_of(0, 1 << 20, UNIT_ETA, 0, 5) == 32767
    assert error_of(0, 1 << 20, UNIT_ETA, 0, 6) == 16384

    # zs saturates before the product: half of 32767 rounds to 16384, not to 20000
    assert error_of(0, 40000, 8192, 0, 0) == 16384
    assert error_of(-40000, 0, 0, 8192, 0) == -16384

    # -32768 x 32767 rounds to -65534 and saturates
    assert error_of(0, 0x7FFFFFFF, -32768, 0, 0) == -32768
    assert error_of(0x7FFFFFFF, 0x7FFFFFFF, 32767, 32767, 0) == 32767


def test_update_rounds_the_gain_step():
    print("track: f moves by rnd(256 p + e - f, G)")
    loop = make_loop(4)
    gain = Settings(gain=2, bound=8, outlier_limit=4000, outlier_runs=0, step=4, hysteresis=255)

    # rnd(5, 2) = 1, rnd(-6, 2) = -1, rnd(-5, 2) = -1, rnd(-2, 2) = 0
    run(loop, [5, -6, -5, -2], settings=gain)
    assert estimates(loop) == [1, -1, -1, 0]

    # from f = 1, e = 101 steps by rnd(100, 2) = 25
    run(loop, [101, 0, 0, 0], settings=gain)
    assert estimates(loop)[0] == 26


def test_clamp_counts_bound_hits():
    print("track: the estimate stays within 256 B and each limited record is a bound hit")
    assert clamp(300, 1) == (256, True)
    assert clamp(-257, 1) == (-256, True)
    assert clamp(256, 1) == (256, False)
    assert clamp(5, 0) == (0, True)
    loop = make_loop(3)
    bounded = Settings(gain=0, bound=1, outlier_limit=4000, outlier_runs=0, step=1, hysteresis=255)
    result = run(loop, [300, -300, 256], settings=bounded)
    assert estimates(loop) == [256, -256, 256]
    assert result.bound_hits == [True, True, False]


def test_hysteresis_threshold():
    print("track: a tone moves once |f - 256 p| exceeds 128 + H")
    settings = Settings(hysteresis=32, step=4)
    assert decide(160, 0, settings) == 0
    assert decide(161, 0, settings) == 1
    assert decide(-160, 0, settings) == 0
    assert decide(-161, 0, settings) == -1

    # around p = 3 the same distances hold
    assert decide(768 + 160, 3, settings) == 3
    assert decide(768 - 161, 3, settings) == 2

    # H = 0 moves exactly past half a bin, to the nearest bin
    assert decide(129, 0, Settings(hysteresis=0, step=4)) == 1
    assert decide(128, 0, Settings(hysteresis=0, step=4)) == 0


def test_maximum_step():
    print("track: a move is at most M bins")
    settings = Settings(hysteresis=0, step=2)
    assert decide(256 * 7, 0, settings) == 2
    assert decide(-256 * 7, 0, settings) == -2
    assert decide(256 * 7, 6, settings) == 7
    assert decide(256 * 7 + 127, 0, Settings(hysteresis=0, step=255)) == 7
    assert decide(256 * 7 + 128, 0, Settings(hysteresis=0, step=255)) == 8


def test_decision_and_request():
    print("track: a decided window that moves a tone asks for a pass with c* = K + 1")
    loop = make_loop(2)
    result = run(loop, [600, 100], tag=Tag(track=True, count=15))
    assert estimates(loop) == [600, 100]
    assert result.decided and result.request
    assert offsets(loop) == [(0, 2), (0, 0)]
    assert loop.in_flight and loop.target == 0
    assert loop.pass_offset(0) == 2 and loop.region_read(0, track.WORD_OFFSET) == 0x00020000

    # a window that moves nothing asks for nothing
    quiet = make_loop(2)
    result = run(quiet, [100, -100])
    assert result.decided and not result.request and not quiet.in_flight


def test_outlier_run_and_reacquisition():
    print("track: R outliers in a row re-seed f from the record")
    loop = make_loop(1)
    settings = Settings(gain=1, bound=8, outlier_limit=100, outlier_runs=3, step=4, hysteresis=255)
    run(loop, [40], settings=settings)
    assert estimates(loop) == [20]

    # two outliers change only the run
    for count in (1, 2):
        result = run(loop, [300], settings=settings)
        assert result.outliers == [True] and result.reacquires == [False]
        assert loop.state_of(0) == (0, 0, 20, count)

    # the third is taken: f = 256 p + e, r = 0
    result = run(loop, [300], settings=settings)
    assert result.outliers == [True] and result.reacquires == [True]
    assert loop.state_of(0) == (0, 0, 300, 0)

    # |e| = L is still usable: f = 300 + rnd(-200, 1) = 200
    result = run(loop, [100], settings=settings)
    assert result.outliers == [False] and loop.state_of(0) == (0, 0, 200, 0)

    # a re-seed beyond the bound is clamped and counted
    bounded = Settings(gain=1, bound=1, outlier_limit=100, outlier_runs=1, step=4, hysteresis=255)
    result = run(loop, [-4000], settings=bounded)
    assert result.reacquires == [True] and result.bound_hits == [True] and estimates(loop) == [-256]


def test_outlier_run_without_reacquisition():
    print("track: R = 0 never re-acquires and the run stops at 255")
    loop = make_loop(1)
    settings = Settings(gain=0, bound=8, outlier_limit=10, outlier_runs=0, step=4, hysteresis=255)
    for _ in range(300):
        result = run(loop, [11], settings=settings)
        assert result.outliers == [True] and result.reacquires == [False]
    assert loop.state_of(0) == (0, 0, 0, 255)

    # L = 0 leaves only e = 0 usable
    result = run(loop, [0], settings=Settings(outlier_limit=0, outlier_runs=0))
    assert result.outliers == [False] and loop.state_of(0)[3] == 0


def test_outlier_uses_the_offset_in_force():
    print("track: a re-seed takes 256 p + e with the offset that the lanes used")
    loop = make_loop(1)
    run(loop, [700], tag=Tag(track=True, count=4))
    assert loop.target == 5 and offsets(loop) == [(0, 3)]
    settings = Settings(gain=0, bound=8, outlier_limit=10, outlier_runs=1, step=4, hysteresis=255)
    result = run(loop, [-40], tag=Tag(track=True, count=5, land=True), settings=settings)
    assert result.offsets == [3] and result.retune == [True] and result.outliers == [False]
    assert loop.state_of(0) == (3, 3, 700, 0)
    result = run(loop, [-40], tag=Tag(track=True, count=5), settings=settings)
    assert result.reacquires == [True] and estimates(loop) == [3 * 256 - 40]


def test_lockout_until_the_landing():
    print("track: nothing is decided while a change is in flight")
    loop = make_loop(2)
    run(loop, [600, 0], tag=Tag(track=True, count=3))
    assert loop.in_flight and loop.target == 4

    # the next window measures against p and decides nothing
    result = run(loop, [900, -900], tag=Tag(track=True, count=3))
    assert result.measured and not result.decided and not result.request
    assert estimates(loop) == [900, -900] and offsets(loop) == [(0, 2), (0, 0)]

    # the landing window ends the lockout and is decided itself
    result = run(loop, [900, -900], tag=Tag(track=True, count=4, land=True))
    assert result.landed and result.decided and result.request
    assert offsets(loop) == [(2, 2), (0, -4)] and loop.target == 5


def test_landing_and_retune_records():
    print("track: the windows on both sides of a landing carry the retune bit of moved tones")
    loop = make_loop(2)
    run(loop, [600, 0], tag=Tag(track=True, count=7))

    # the last window before the landing: offset p, retune, record unusable
    result = run(loop, [300, 0], tag=Tag(track=True, count=7), after_land=True)
    assert result.offsets == [0, 0] and result.retune == [True, False]
    assert estimates(loop) == [600, 0] and not result.landed

    # the first window from the landing: offset a, retune, then p = a
    result = run(loop, [0, 0], tag=Tag(track=True, count=8, land=True))
    assert result.offsets == [2, 0] and result.retune == [True, False] and result.landed
    assert estimates(loop) == [600, 0] and offsets(loop) == [(2, 2), (0, 0)] and not loop.in_flight

    # later windows carry p and no retune
    result = run(loop, [0, 0], tag=Tag(track=True, count=8, land=True), after_land=True)
    assert result.offsets == [2, 0] and result.retune == [False, False]

    # a window with count c* lands even without land set
    loop = make_loop(1)
    run(loop, [-600], tag=Tag(track=True, count=0))
    result = run(loop, [0], tag=Tag(track=True, count=1))
    assert result.landed and result.offsets == [-2] and result.retune == [False]


def test_discarded_windows():
    print("track: a discarded window lands the change or clears the loop, and measures nothing")
    loop = make_loop(1)
    run(loop, [600], tag=Tag(track=True, count=2))
    assert loop.discard(Tag(track=True, count=2)) == (False, False) and loop.in_flight
    assert loop.discard(Tag(track=True, count=3, land=True)) == (False, True)
    assert offsets(loop) == [(2, 2)] and not loop.in_flight
    assert loop.discard(Tag(track=False, count=3, clear=True)) == (True, False)
    assert loop.state_of(0) == (0, 0, 0, 0)


def test_clearing_keeps_the_parameters():
    print("track: a clear zeroes the state and ends the lockout, eta and enable stay")
    loop = make_loop(2, eta=(-3, 7))
    loop.region_write(1, track.WORD_ENABLE, 0)
    run(loop, [0, 0], tag=Tag(track=True, count=3))
    loop.state[0].estimate, loop.state[0].run = 300, 4
    loop.state[0].decided, loop.in_flight, loop.target = 1, True, 4

    # the clearing window is then handled with the cleared state
    result = run(loop, [0, 0], tag=Tag(track=True, count=4, clear=True))
    assert result.cleared and not result.landed and result.offsets == [0, 0]
    assert loop.state_of(0) == (0, 0, 0, 0) and result.decided
    assert loop.region_read(0, track.WORD_ETA) == 0x0007FFFD
    assert loop.region_read(0, track.WORD_ENABLE) == 1 and loop.region_read(1, track.WORD_ENABLE) == 0


def test_hold_mode_freezes_the_loop():
    print("track: HOLD measures nothing, yet a change in flight lands and records carry it")
    loop = make_loop(1)
    run(loop, [700], tag=Tag(track=True, count=0))
    result = run(loop, [5000], tag=Tag(track=True, count=0), mode=MODE_HOLD, after_land=True)
    assert not result.measured and result.retune == [True] and result.outliers == [False]
    result = run(loop, [5000], tag=Tag(track=True, count=1, land=True), mode=MODE_HOLD)
    assert result.landed and result.offsets == [3] and result.retune == [True]
    assert loop.state_of(0) == (3, 3, 700, 0)

    # OFF in force with the loop on for the window also measures nothing
    result = run(loop, [5000], tag=Tag(track=True, count=1), mode=MODE_OFF)
    assert not result.measured and result.offsets == [3] and estimates(loop) == [700]


def test_enable_and_flags_gate_the_records():
    print("track: a disabled tone or a flagged record is neither used nor an outlier")
    loop = make_loop(3)
    loop.region_write(0, track.WORD_ENABLE, 0xFFFFFFFE)
    settings = Settings(gain=0, outlier_limit=10, outlier_runs=1)
    result = run(loop, [5, 5, 5000], settings=settings, saturated=[False, True, False])
    assert estimates(loop) == [0, 0, 2048] and result.outliers == [False, False, True]
    assert result.bound_hits == [False, False, True] and result.request
    for bit in range(3):
        result = run(loop, [5000, 5000, 5000], win_flags=1 << bit, settings=settings)
        assert not any(result.outliers) and estimates(loop) == [0, 0, 2048]


def test_loop_off_windows():
    print("track: a window with the loop off has offset zero and no retune, but still lands")
    loop = make_loop(1)
    run(loop, [600], tag=Tag(track=True, count=9))
    result = run(loop, [600], tag=Tag(track=False, count=10, land=True))
    assert result.offsets == [0] and result.retune == [False] and result.landed and not result.measured
    assert offsets(loop) == [(2, 2)]


def test_host_change_pending():
    print("track: a pending host change stops the measurement at c_d, or the pass at t_r")
    loop = make_loop(1)
    result = run(loop, [600], held_at_drain=True)
    assert not result.measured and estimates(loop) == [0]

    result = run(loop, [600], held_at_request=True)
    assert result.decided and not result.request and not loop.in_flight
    assert estimates(loop) == [600] and offsets(loop) == [(0, 0)]

    # the next window decides again from the estimate it keeps
    result = run(loop, [600])
    assert result.request and offsets(loop) == [(0, 2)]


def test_cancel():
    print("track: a cancel makes a_t read as p_t, and a landing before it is still learned")
    loop = make_loop(2)
    run(loop, [600, -300], tag=Tag(track=True, count=5))
    assert loop.region_read(0, track.WORD_OFFSET) == 0x00020000
    assert loop.region_read(1, track.WORD_OFFSET) == 0xFFFF0000
    loop.cancel()
    assert loop.region_read(0, track.WORD_OFFSET) == 0 and loop.region_read(1, track.WORD_OFFSET) == 0

    # the loop stays locked out until the landing or the clear
    result = run(loop, [900, 900], tag=Tag(track=True, count=5))
    assert not result.decided and loop.in_flight

    # a landing at a start before the cancel's reach arrives with count c*
    result = run(loop, [0, 0], tag=Tag(track=True, count=6, land=True))
    assert result.landed and result.offsets == [2, -1] and result.retune == [True, True]
    assert loop.region_read(0, track.WORD_OFFSET) == 0x00020002 and not loop.cancelled

    # a cancel with nothing in flight changes nothing
    loop.cancel()
    assert not loop.cancelled

    # a cancelled change that never lands ends at the commit's clear
    loop = make_loop(1)
    run(loop, [600])
    loop.cancel()
    assert loop.discard(Tag(track=True, count=0, clear=True)) == (True, False)
    assert not loop.in_flight and not loop.cancelled


def test_region_words():
    print("track: words 2 and 3 sign-extend p, a and f")
    loop = make_loop(1)
    loop.state[0].applied, loop.state[0].decided, loop.state[0].estimate = -5, 1023, -261888
    assert loop.region_read(0, track.WORD_OFFSET) == 0x03FFFFFB
    assert loop.region_read(0, track.WORD_ESTIMATE) == (-261888) & 0xFFFFFFFF
    loop.region_write(0, track.WORD_ETA, 0x80007FFF)
    assert (loop.parameters[0].eta_re, loop.parameters[0].eta_im) == (32767, -32768)
    try:
        loop.region_write(0, track.WORD_OFFSET, 0)
        raise AssertionError("word 2 was written")
    except ValueError:
        pass
    loop.reset()
    assert [loop.region_read(0, word) for word in range(4)] == [0, 0, 0, 0]


def test_settings_from_registers():
    print("track: register fields and reset values")
    assert Settings() == Settings.from_registers(track.SCALE_RESET, track.GAIN_RESET, track.BOUND_RESET,
                                                 track.OUTLIER_RESET, track.STEP_RESET)
    assert Settings() == Settings(scale=0, gain=2, bound=8, outlier_limit=1024, outlier_runs=8, step=1, hysteresis=32)
    assert Settings.from_registers(0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF) == \
        Settings(scale=31, gain=15, bound=1023, outlier_limit=0xFFFF, outlier_runs=255, step=255, hysteresis=255)


def test_tracking_follows_a_drifting_resonance():
    print("track: a tone follows a resonance that drifts by 5 bins, one bin per landing")
    loop = make_loop(1)
    settings = Settings(gain=1, bound=16, outlier_limit=2000, outlier_runs=4, step=1, hysteresis=32)
    resonance = 5 * 256 + 40
    count, pending = 0, None
    for _ in range(40):
        applied = loop.state_of(0)[0]
        land = pending is not None and pending == 0
        if land:
            count = (count + 1) % 16
        tag = Tag(track=True, count=count, land=land)
        result = run(loop, [resonance - 256 * result_offset(loop, count)], tag=tag, settings=settings)
        pending = None if land else (pending - 1 if pending else pending)
        if result.request:
            pending = 1
        assert abs(loop.state_of(0)[0] - applied) <= 1
    assert loop.state_of(0)[:2] == (5, 5) and abs(loop.state_of(0)[2] - resonance) <= 2


def result_offset(loop, count):
    """Offset that the lanes use for a window with this count."""
    if loop.in_flight and count == loop.target:
        return loop.state_of(0)[1]
    return loop.state_of(0)[0]


def test_frame_of_record_format_1():
    print("track: frames of record format 1 carry 12-byte records and byte 21 = 1")
    rng = np.random.default_rng(5)
    for tones in (64, 1024):
        values_i = rng.integers(-(1 << 31), 1 << 31, tones)
        values_q = rng.integers(-(1 << 31), 1 << 31, tones)
        flags = rng.integers(0, 256, tones)
        offsets_in_force = rng.integers(-1023, 1024, tones)
        frame = frame_bytes_tracked(7, 3, 0x0123456789ABCDEF, 1040, 5, 9, values_i, values_q, flags, offsets_in_force)
        assert len(frame) == 16 * frame_beats_tracked(tones) == 48 + 12 * tones
        assert frame_beats_tracked(tones) == {64: 51, 1024: 771}[tones]
        assert frame[:32] == struct.pack("<IIQHHBBH8x", 7, 3, 0x0123456789ABCDEF, 1040, tones, 5, 1, 9)
        assert frame[21] == 1 and frame[24:32] == bytes(8)
        tone = 37
        record = frame[32 + 12 * tone:44 + 12 * tone]
        assert struct.unpack("<iiBBh", record) == (values_i[tone], values_q[tone], flags[tone], 0,
                                                   offsets_in_force[tone])
        assert frame[32 + 12 * tones:44 + 12 * tones] == bytes(12)
        crc = struct.unpack("<I", frame[-4:])[0]
        assert crc == zlib.crc32(frame[:-4]) == crc32_bitwise(frame[:-4])

    # the header of format 0 differs only in byte 21
    plain = frame_header(7, 3, 11, 1040, 64, 0x0F, 9, 0)
    tracked = frame_header(7, 3, 11, 1040, 64, 0x0F, 9, 1)
    assert plain[20] == 7 and plain[21] == 0 and plain[:21] == tracked[:21] and plain[22:] == tracked[22:]
