# Quality monitor arithmetic
import copy
import struct

import check_monitor_switch as check
import numpy as np

from tbx_model.case import prepare_case
from tbx_model.control import REGISTERS
from tbx_model.model import BlockModel
from tbx_model.monitor import GLITCH, SUBSTITUTED, WARMING_UP, QualityMonitor, Settings

SETTINGS = Settings(enable=True, substitute=True, k=2, mean_shift=1, var_shift=1, warmup=2, restart=0)


def feed(monitor, values, settings, epoch=1, flags=0, q=None):
    """Feed tone 0 of a one-tone monitor with one record a frame."""
    results = []
    for number, value in enumerate(values):
        other = 0 if q is None else q[number]
        out_i, out_q, out_flags, events = monitor.frame(epoch, [value], [other], [flags], settings)
        results.append((out_i[0], out_q[0], out_flags[0], events))
    return results


def test_hand_worked_sequence():
    print("monitor: hand-worked mean, variance and judgement")
    monitor = QualityMonitor(1)
    results = feed(monitor, [100, 104, 106, 120, 104], SETTINGS)
    state = monitor.state[0]
    part = state.parts[0]

    # fresh start, one warm-up update, then judged records
    assert results[0] == (100, 0, WARMING_UP, 0)
    assert results[1] == (104, 0, WARMING_UP, 0)
    assert results[2] == (106, 0, 0, 0)

    # e = 256 exceeds 4 x 12, so the record is flagged and replaced by the mean 26624 >>> 8
    assert results[3] == (104, 0, GLITCH | SUBSTITUTED, 1)
    assert results[4] == (104, 0, 0, 0)
    assert part.mean == 26624 and part.variance == 6 and state.flagged == 0


def test_update_rounds_toward_minus_infinity():
    print("monitor: arithmetic shifts of negative differences")
    monitor = QualityMonitor(1)
    settings = Settings(enable=True, k=15, mean_shift=3, var_shift=2, warmup=3)
    feed(monitor, [-5, -7, 20], settings)
    part = monitor.state[0].parts[0]
    mean = -5 * 256
    variance = 0
    for x in (-7, 20):
        d = x - (mean >> 8)
        variance = variance + ((d * d - variance) >> 2)
        mean = mean + ((x * 256 - mean) >> 3)
    assert (part.mean, part.variance) == (mean, variance)

    # -1344 >>> 8 is -6, so d = 26 for the last record
    assert (part.mean, part.variance) == (-536, 169)


def test_flag_uses_either_part_and_substitutes_both():
    print("monitor: a flag on Q alone replaces I and Q")
    monitor = QualityMonitor(1)
    settings = Settings(enable=True, substitute=True, k=3, mean_shift=2, var_shift=2, warmup=4)
    i_values = [10] * 6
    q_values = [0, 4, 0, 4, 0, 400]
    results = feed(monitor, i_values, settings, q=q_values)
    out_i, out_q, flags, events = results[-1]
    assert flags == GLITCH | SUBSTITUTED and events == 1
    assert out_i == monitor.state[0].parts[0].mean >> 8
    assert out_q == monitor.state[0].parts[1].mean >> 8

    # without substitution the values pass unchanged
    monitor = QualityMonitor(1)
    results = feed(monitor, i_values, Settings(enable=True, k=3, mean_shift=2, var_shift=2, warmup=4), q=q_values)
    assert results[-1] == (10, 400, GLITCH, 1)


def test_zero_variance_flags_any_difference():
    print("monitor: v = 0 flags every d other than 0")
    monitor = QualityMonitor(1)
    settings = Settings(enable=True, k=15, mean_shift=4, var_shift=4, warmup=1)
    results = feed(monitor, [7, 7, 8], settings)
    assert [flags for _, _, flags, _ in results] == [WARMING_UP, 0, GLITCH]


def test_difference_saturates_to_32_bits():
    print("monitor: d is saturated to 32 bits")
    monitor = QualityMonitor(1)
    settings = Settings(enable=True, k=1, mean_shift=15, var_shift=0, warmup=2)
    low, high = -(1 << 31), (1 << 31) - 1
    feed(monitor, [low, high], settings)
    part = monitor.state[0].parts[0]
    assert part.variance == high * high
    assert part.mean == (low << 8) + (((high << 8) - (low << 8)) >> 15)


def test_restart_after_consecutive_flags():
    print("monitor: a lasting level shift restarts the tone after R flagged windows")
    monitor = QualityMonitor(1)
    settings = Settings(enable=True, substitute=True, k=5, mean_shift=3, var_shift=3, warmup=16, restart=3)
    noise = np.round(np.random.default_rng(3).normal(0, 20, 120)).astype(int).tolist()
    quiet = noise[:60]
    shifted = [5000 + value for value in noise[60:]]
    results = feed(monitor, quiet + shifted, settings)
    assert all(flags == 0 for _, _, flags, _ in results[16:len(quiet)])
    flags = [flags for _, _, flags, _ in results[len(quiet):]]
    assert flags[:3] == [GLITCH | SUBSTITUTED, GLITCH | SUBSTITUTED, GLITCH | WARMING_UP]
    assert flags[3:18] == [WARMING_UP] * 15
    assert all(value == 0 for value in flags[18:])

    # the restarting record and every later one pass unchanged
    assert [out_i for out_i, _, _, _ in results[len(quiet) + 2:]] == shifted[2:]
    assert sum(events for _, _, _, events in results) == 3


def test_no_restart_when_count_is_zero():
    print("monitor: R = 0 never restarts, and the flag count stops at 255")
    monitor = QualityMonitor(1)
    settings = Settings(enable=True, k=5, mean_shift=2, var_shift=2, warmup=4, restart=0)
    results = feed(monitor, [0, 2] * 4 + [5000] * 300, settings)
    assert all(flags == GLITCH for _, _, flags, _ in results[8:])
    assert monitor.state[0].flagged == 255


def test_epoch_change_and_disable_restart_every_tone():
    print("monitor: a new epoch or a disabled frame makes every tone fresh")
    monitor = QualityMonitor(2)
    settings = Settings(enable=True, k=5, mean_shift=2, var_shift=2, warmup=2)
    for epoch in (3, 3, 3):
        _, _, flags, _ = monitor.frame(epoch, [1, 2], [3, 4], [0, 0], settings)
    assert flags == [0, 0]
    _, _, flags, _ = monitor.frame(5, [1, 2], [3, 4], [0, 0], settings)
    assert flags == [WARMING_UP, WARMING_UP]
    monitor.frame(5, [1, 2], [3, 4], [0, 0], settings)
    _, _, flags, _ = monitor.frame(5, [1, 2], [3, 4], [0, 0], settings)
    assert flags == [0, 0]

    # a disabled frame passes unchanged and clears the epoch memory
    out_i, out_q, flags, events = monitor.frame(5, [1, 2], [3, 4], [0, 8], Settings(enable=False))
    assert (out_i, out_q, flags, events) == ([1, 2], [3, 4], [0, 8], 0)
    _, _, flags, _ = monitor.frame(5, [1, 2], [3, 4], [0, 0], settings)
    assert flags == [WARMING_UP, WARMING_UP]


def test_unusable_records_leave_the_state():
    print("monitor: records with bits 0 to 3 set change nothing")
    settings = Settings(enable=True, substitute=True, k=2, mean_shift=1, var_shift=1, warmup=2)
    monitor = QualityMonitor(1)
    feed(monitor, [100, 104, 106], settings)
    before = (monitor.state[0].parts[0].mean, monitor.state[0].parts[0].variance, monitor.state[0].warmup)
    for bit in range(4):
        out_i, out_q, flags, events = monitor.frame(1, [9999], [0], [1 << bit], settings)
        assert (out_i[0], flags[0], events) == (9999, 1 << bit, 0)
    assert (monitor.state[0].parts[0].mean, monitor.state[0].parts[0].variance, monitor.state[0].warmup) == before

    # a fresh tone stays fresh through an unusable record
    monitor = QualityMonitor(1)
    monitor.frame(1, [5], [5], [4], settings)
    assert monitor.state[0].fresh


def test_registers_and_rejections():
    print("monitor: register reset values, rejected settings and the glitch counter")
    ops = [{"cycle": 0, "read": "MON_CONTROL"},
           {"cycle": 2, "read": "MON_SETTINGS"},
           {"cycle": 4, "write": "MON_SETTINGS", "data": 0x08400440},
           {"cycle": 6, "write": "MON_SETTINGS", "data": 0x08000445},
           {"cycle": 8, "write": "MON_SETTINGS", "data": "0xFF3FF2A7"},
           {"cycle": 10, "read": "MON_SETTINGS"},
           {"cycle": 12, "write": "MON_CONTROL", "data": "0xFFFFFFFF"},
           {"cycle": 14, "read": "MON_CONTROL"},
           {"cycle": 16, "read": "GLITCHES"},
           {"cycle": 18, "read": "0x010C"},
           {"cycle": 20, "read": "0x017C"},
           {"cycle": 22, "read": "ERROR"}]
    case = prepare_case({"tones": 64, "cycles": 400, "ops": ops})
    model = BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], progress=None).run()
    accesses = model.control.accesses
    assert [access.error for access in accesses] == [0, 0, 1, 1, 0, 0, 0, 0, 0, 1, 1, 0]
    reads = [access.read_data for access in accesses if not access.write]
    assert reads == [0, 0x08400445, 0xFF3F02A7, 3, 0, 0, 0, 0x60]
    assert REGISTERS["GLITCHES"] == 0x108


def loopback_monitor_ops(length):
    """Loopback run with the monitor enabled, started at cycle 1300."""
    return [{"cycle": 10, "write": "N_NEXT", "data": length},
            {"cycle": 12, "write": "FE_CONTROL", "data": 1},
            {"cycle": 14, "write": "MON_SETTINGS", "data": "0x08020445"},
            {"cycle": 16, "write": "MON_CONTROL", "data": 3},
            {"cycle": 1000, "write": "COMMIT", "data": 3},
            {"cycle": 1300, "write": "CONTROL", "data": 1}]


def test_frames_in_the_block_model():
    print("monitor: frames of a loopback run carry the warm-up bits, then none")
    length = 1024
    ops = loopback_monitor_ops(length)
    case = prepare_case({"tones": 64, "cycles": 1300 + 2 * length * 7 + 400, "ops": ops,
                         "tone_set": {"kind": "random", "bank": 1, "amp": 2, "n": length}})
    model = BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], progress=None).run()
    flags = [np.unique(entry["monitor_flags"]).tolist() if "monitor_flags" in entry else None
             for entry in model.completed]
    print(f"  monitor flags by frame: {flags}")

    # the first frame is unusable (reconfiguration), then W = 2 warm-up frames, then clean frames
    assert flags[0] == [0] and flags[1] == [WARMING_UP] and flags[2] == [WARMING_UP]
    assert all(value == [0] for value in flags[3:])


# Settings switch checker on frame streams made here
SWITCH_TONES = 8
SWITCH_FRAMES = 10
SPACING = 200


def switch_setup():
    """Raw records, probe passages and two writes: the settings before the run, and a change that completes
    in the fourth cycle of frame 4's records, so the rule puts it at frame 5."""
    rng = np.random.default_rng(11)
    means = rng.integers(-5000, 5000, (SWITCH_TONES, 2))
    raw, passages = {}, []
    for sequence in range(SWITCH_FRAMES):
        noise = np.round(rng.normal(0, 40, (SWITCH_TONES, 2))).astype(int)
        values = means + noise
        header = struct.pack("<IIQHHBBH8x", sequence, 1, 512 * sequence, 1024, SWITCH_TONES, 0, 0, 0)
        raw[sequence] = check.RawFrame(1, header, values[:, 0].tolist(), values[:, 1].tolist(), [0] * SWITCH_TONES)
        first = 1000 + SPACING * sequence
        passages.append(check.Passage(sequence, 1, first, first + SWITCH_TONES - 1, SWITCH_TONES))
    writes = [check.Write(11, check.CONTROL_ADDRESS, 3, 0),
              check.Write(13, check.SETTINGS_ADDRESS, 0x03020222, 0),
              check.Write(passages[4].first + 3, check.SETTINGS_ADDRESS, 0x02020131, 0),
              check.Write(passages[4].first + 5, check.CONTROL_ADDRESS, 1, 0)]
    changes, _ = check.settings_changes(writes)
    return raw, passages, changes


def switched_stream(raw, changes, switches, mixed_frame=None, revert_frame=None):
    """Frames as a monitor would send them when change n takes effect at frame switches[n]. A mixed frame
    takes its even tones from the settings before the last change, and from revert_frame on the monitor goes
    back to those settings."""
    monitor = QualityMonitor(SWITCH_TONES)
    received = {}
    for sequence, frame in sorted(raw.items()):
        applied = sum(1 for first in switches if first <= sequence)
        if revert_frame is not None and sequence >= revert_frame:
            applied -= 1
        settings = check.settings_after(changes, applied)
        if sequence == mixed_frame:
            before = copy.deepcopy(monitor)
            old = before.frame(frame.epoch, frame.i, frame.q, frame.flags, check.settings_after(changes, applied - 1))
        out = monitor.frame(frame.epoch, frame.i, frame.q, frame.flags, settings)
        if sequence == mixed_frame:
            out = tuple([o if tone % 2 else b for tone, (o, b) in enumerate(zip(new, old_values))]
                        for new, old_values in zip(out[:3], old[:3])) + (out[3],)
        received[sequence] = check.frame_from_records(frame.header, *out[:3])
    return received


def judged(raw, passages, changes, received):
    return check.judge(raw, passages, changes, received, SWITCH_TONES, say=lambda text: None)


def test_switch_checker_accepts_the_rule():
    print("switch checker: a stream that switches at the first frame after each write passes")
    raw, passages, changes = switch_setup()
    assert [change.number for change in changes] == [1, 2, 3, 4]
    assert check.spec_frames(changes, passages) == [0, 0, 5, 5]
    assert judged(raw, passages, changes, switched_stream(raw, changes, [0, 0, 5, 5])) == []


def test_switch_checker_refuses_a_late_switch():
    print("switch checker: a stream that switches one frame late is refused")
    raw, passages, changes = switch_setup()
    for switches in ([0, 0, 6, 6], [0, 0, 5, 6], [0, 0, 6, 7]):
        problems = judged(raw, passages, changes, switched_stream(raw, changes, switches))
        print(f"  switches {switches}: {problems}")
        assert any("later than frame 5" in problem for problem in problems)


def test_switch_checker_refuses_an_early_switch():
    print("switch checker: a stream that switches the frame in progress is refused")
    raw, passages, changes = switch_setup()
    problems = judged(raw, passages, changes, switched_stream(raw, changes, [0, 0, 4, 4]))
    print(f"  {problems}")
    assert any("earlier than frame 5" in problem for problem in problems)


def test_switch_checker_refuses_mixed_and_reverted_frames():
    print("switch checker: a frame that mixes both settings, or a return to the old ones, is refused")
    raw, passages, changes = switch_setup()
    problems = judged(raw, passages, changes, switched_stream(raw, changes, [0, 0, 5, 5], mixed_frame=5))
    print(f"  mixed: {problems}")
    assert any("frame 5 " in problem and "matches no single setting" in problem for problem in problems)
    assert any("mixes two settings" in problem and "write 4" in problem for problem in problems)
    problems = judged(raw, passages, changes, switched_stream(raw, changes, [0, 0, 5, 5], revert_frame=7))
    print(f"  reverted: {problems[:1]}")
    assert problems and "frame 7 " in problems[0]


def test_switch_checker_needs_the_probe_and_frames():
    print("switch checker: no probe lines, no frames or a frame outside the probe is refused")
    raw, passages, changes = switch_setup()
    received = switched_stream(raw, changes, [0, 0, 5, 5])
    assert "never fired" in judged(raw, [], changes, received)[0]
    assert "no frame" in judged(raw, passages, changes, {})[0]
    problems = judged(raw, passages[:3] + passages[4:], changes, received)
    assert any("frame 3 was received but never entered the monitor" in problem for problem in problems)

    # a frame that entered the monitor must arrive unless it is the last
    del received[6]
    assert any("frame 6 entered the monitor but was not received" in problem
               for problem in judged(raw, passages, changes, received))


def test_switch_checker_refuses_what_it_cannot_decide():
    print("switch checker: a write that no frame can show is undecided, not passed")
    raw, passages, changes = switch_setup()
    writes = [check.Write(11, check.CONTROL_ADDRESS, 3, 0),
              check.Write(passages[4].first + 3, check.SETTINGS_ADDRESS, 0x08400446, 0)]
    changes, _ = check.settings_changes(writes)
    received = switched_stream(raw, changes, [0, 5])
    problems = judged(raw, passages, changes, received)
    print(f"  {problems}")
    assert any("cannot show that it reaches exactly frame 5" in problem for problem in problems)


def test_open_frames_in_the_block_model():
    print("monitor: a write marked observed may fall while a frame enters the monitor, and leaves its records open")
    length = 1024
    ops = loopback_monitor_ops(length)
    cycles = 1300 + 2 * length * 7 + 400

    def run(extra):
        case = prepare_case({"tones": 64, "cycles": cycles, "ops": ops + extra,
                             "tone_set": {"kind": "random", "bank": 1, "amp": 2, "n": length}})
        return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], progress=None).run()

    entry = run([]).completed[3]
    inside = entry["request"] + 10
    write = {"cycle": inside, "write": "MON_CONTROL", "data": 1}
    try:
        run([write])
        raise AssertionError("a write inside the entry span was accepted without the mark")
    except ValueError as error:
        assert "while frame 3 may enter the monitor" in str(error)

    model = run([dict(write, from_frame="observed")])
    texts = [entry.get("frame_text") for entry in model.completed]
    assert texts[:3] == [None, None, None]
    assert all(text is not None and "x" in text for text in texts[3:])
    assert texts[3][:64] == model.completed[3]["frame"][:32].hex()
    assert texts[3][-8:] == "xxxxxxxx"


def test_switch_checker_refuses_unparsed_logs(tmp_path):
    print("switch checker: a log line it cannot parse stops the check")
    records = tmp_path / "records.txt"
    records.write_text("100 first 0 1\n163 last 0 64\n2100 middle 1 1\n")
    writes = tmp_path / "writes.txt"
    writes.write_text("11 0100 00000003 f 0\n13 0104\n")
    for reader, path in ((check.read_records, records), (check.read_writes, writes)):
        try:
            reader(str(path))
            raise AssertionError(f"{path.name} was accepted")
        except check.CheckError as error:
            print(f"  {error}")
    records.write_text("163 last 0 64\n")
    try:
        check.read_records(str(records))
        raise AssertionError("a last record without its first was accepted")
    except check.CheckError as error:
        print(f"  {error}")


# Re-seed after a retune
RETUNE = 1 << 7
RESEED_SETTINGS = Settings(enable=True, substitute=True, k=2, mean_shift=1, var_shift=1, warmup=2, restart=0)


def settled_monitor():
    """One tone past its warm-up with m = 26624 and v = 6 (the hand-worked sequence)."""
    monitor = QualityMonitor(1)
    feed(monitor, [100, 104, 106, 120, 104], RESEED_SETTINGS)
    state = monitor.state[0]
    assert (state.parts[0].mean, state.parts[0].variance, state.warmup, state.flagged) == (26624, 6, 0, 0)
    return monitor


def test_retune_record_is_unusable_and_marks_the_tone():
    print("monitor: a record with bit 7 passes unchanged and sets the re-seed bit")
    monitor = settled_monitor()
    out_i, out_q, flags, events = monitor.frame(1, [9999], [-5], [RETUNE | 0x70], RESEED_SETTINGS)
    assert (out_i, out_q, flags, events) == ([9999], [-5], [RETUNE], 0)
    state = monitor.state[0]
    assert state.reseed and not state.fresh
    assert (state.parts[0].mean, state.parts[0].variance) == (26624, 6)

    # bit 7 with other unusable bits also marks the tone
    monitor = settled_monitor()
    monitor.frame(1, [0], [0], [RETUNE | 4], RESEED_SETTINGS)
    assert monitor.state[0].reseed


def test_reseed_moves_the_mean_and_keeps_the_variance():
    print("monitor: the next usable record moves m to x x 2^8, keeps v and w, and is not judged")
    monitor = settled_monitor()
    state = monitor.state[0]
    state.flagged = 3
    monitor.frame(1, [0], [0], [RETUNE], RESEED_SETTINGS)

    # 5000 is far outside k sigma, yet it is neither flagged nor substituted
    out_i, out_q, flags, events = monitor.frame(1, [5000], [-700], [0], RESEED_SETTINGS)
    assert (out_i, out_q, flags, events) == ([5000], [-700], [0], 0)
    assert (state.parts[0].mean, state.parts[0].variance) == (5000 * 256, 6)
    assert (state.parts[1].mean, state.parts[1].variance) == (-700 * 256, 0)
    assert (state.warmup, state.flagged, state.reseed, state.fresh) == (0, 0, False, False)

    # the record after it is judged against the moved mean
    _, _, flags, _ = monitor.frame(1, [5001], [-700], [0], RESEED_SETTINGS)
    assert flags == [0]
    _, _, flags, _ = monitor.frame(1, [5100], [-700], [0], RESEED_SETTINGS)
    assert flags == [GLITCH | SUBSTITUTED]


def test_reseed_during_warm_up_keeps_the_count():
    print("monitor: a re-seed in warm-up leaves w, so the warm-up goes on after it")
    settings = Settings(enable=True, k=5, mean_shift=2, var_shift=2, warmup=4)
    monitor = QualityMonitor(1)
    feed(monitor, [10, 12], settings)
    assert monitor.state[0].warmup == 2
    monitor.frame(1, [0], [0], [RETUNE], settings)
    _, _, flags, _ = monitor.frame(1, [400], [0], [0], settings)
    assert flags == [0] and monitor.state[0].warmup == 2 and monitor.state[0].parts[0].mean == 400 * 256
    _, _, flags, _ = monitor.frame(1, [401], [0], [0], settings)
    assert flags == [WARMING_UP] and monitor.state[0].warmup == 1


def test_fresh_wins_over_reseed():
    print("monitor: a fresh tone starts from its next usable record and its re-seed bit is cleared")
    monitor = QualityMonitor(1)
    monitor.frame(1, [0], [0], [RETUNE], RESEED_SETTINGS)
    assert monitor.state[0].fresh and monitor.state[0].reseed
    _, _, flags, _ = monitor.frame(1, [50], [0], [0], RESEED_SETTINGS)
    assert flags == [WARMING_UP] and not monitor.state[0].reseed and not monitor.state[0].fresh
    assert monitor.state[0].warmup == RESEED_SETTINGS.warmup - 1


def test_epoch_restart_clears_reseed():
    print("monitor: a new epoch clears every re-seed bit, and a disabled frame sets none")
    monitor = QualityMonitor(2)
    for _ in range(5):
        monitor.frame(1, [10, 20], [0, 0], [0, 0], RESEED_SETTINGS)
    monitor.frame(1, [0, 0], [0, 0], [RETUNE, RETUNE], RESEED_SETTINGS)
    assert all(state.reseed for state in monitor.state)
    _, _, flags, _ = monitor.frame(2, [0, 0], [0, 0], [4, 4], RESEED_SETTINGS)
    assert flags == [4, 4] and not any(state.reseed for state in monitor.state)
    _, _, flags, _ = monitor.frame(2, [7, 7], [0, 0], [0, 0], RESEED_SETTINGS)
    assert flags == [WARMING_UP, WARMING_UP]

    # records of a disabled frame leave the state alone, bit 7 included
    monitor = settled_monitor()
    out_i, _, flags, _ = monitor.frame(1, [3], [0], [RETUNE | 0x70], Settings(enable=False))
    assert out_i == [3] and flags == [RETUNE] and not monitor.state[0].reseed
