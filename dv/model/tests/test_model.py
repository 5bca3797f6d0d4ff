# Block model behaviour
import os
import struct
import zlib

import numpy as np
import pytest

import gen_case
from tbx_model import BlockModel
from tbx_model.case import prepare_case
from tbx_model.control import Window
from tbx_model.datapath import converter
from tbx_model.fixed import rnd, sat
from tbx_model.model import frame_bytes, window_flags
from tbx_model.period import joint_period, legal_length

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))), "tests", "cases")


def loopback_case(length, windows, tones=64, seed=1, extra=()):
    start = 1300
    cycles = start + 2 * length * windows + 2 * 200
    ops = [{"cycle": 10, "write": "N_NEXT", "data": length},
           {"cycle": 12, "write": "FE_CONTROL", "data": 1},
           {"cycle": 1000, "write": "COMMIT", "data": 3},
           {"cycle": start, "write": "CONTROL", "data": 1}] + list(extra)
    case = {"tones": tones, "seed": seed, "cycles": cycles, "ops": sorted(ops, key=lambda op: op["cycle"]),
            "tone_set": {"kind": "random", "bank": 1, "amp": 2, "avoid_odd_harmonics": 0, "n": length}}
    return prepare_case(case)


def run(case):
    return BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], seed=case["seed"],
                      progress=None).run()


def test_joint_period_and_lengths():
    print("joint period")
    assert joint_period() == 2
    for length in (65520, 1040, 1024, 1026):
        assert legal_length(length)
    for length in (1023, 1022 + 1, 1000, 65536):
        assert not legal_length(length)


@pytest.mark.parametrize("length", [1024, 1030, 1040])
def test_loopback_frames_repeat(length):
    print(f"loopback at N = {length}")
    model = run(loopback_case(length, 4))
    bodies = [entry["frame"][32:-4] for entry in model.completed]
    assert len(bodies) >= 3
    assert all(body == bodies[1] for body in bodies[2:])
    assert bodies[0] != bodies[1]
    assert model.completed[0]["flags"] == 4 and all(entry["flags"] == 0 for entry in model.completed[1:-1])


def test_window_flag_rules():
    size = 4000
    over = np.zeros(size, dtype=bool)
    clip = np.zeros(size, dtype=bool)
    abort = np.zeros(size, dtype=bool)
    first, end = 1000, 2024
    print("window flags: quiet window")
    assert window_flags(first, end, False, False, over, clip, abort) == 0

    # over-range outputs reach demodulator indices a to e - 1
    for index, expected in ((first - 10, 1), (first - 11, 0), (end - 11, 1), (end - 10, 0)):
        over[:] = False
        over[index] = True
        assert window_flags(first, end, False, False, over, clip, abort) == expected
    over[:] = False

    # clip bits count from a - 40 to e + 35
    for index, expected in ((first - 40, 2), (first - 41, 0), (end + 35, 2), (end + 36, 0)):
        clip[:] = False
        clip[index] = True
        assert window_flags(first, end, False, False, over, clip, abort) == expected
    clip[:] = False

    print("window flags: reconfiguration")
    assert window_flags(first, end, True, False, over, clip, abort) == 4
    assert window_flags(first, end, False, None, over, clip, abort) == 4
    assert window_flags(first, end, False, True, over, clip, abort) == 4
    for index, expected in ((end, 0), (end + 1, 4), (end + 36, 4), (end + 37, 0)):
        abort[:] = False
        abort[index] = True
        assert window_flags(first, end, False, False, over, clip, abort) == expected


def test_restart_and_stop_flags():
    length = 1024
    # first window starts at 654, restart 10 indices into the third window, stop in the fourth
    extra = [{"cycle": 2 * (654 + 2 * length + 10 - 4), "write": "CONTROL", "data": 1},
             {"cycle": 2 * (654 + 2 * length + 10 + length // 2), "write": "CONTROL", "data": 2}]
    model = run(loopback_case(length, 6, extra=extra))
    windows = model.control.windows
    print("restart and stop: " + ", ".join(f"{w.start}/{w.kind}" for w in windows))
    assert [w.kind for w in windows] == ["finish", "finish", "abort", "finish"]
    assert windows[0].start == 654 and windows[2].end == windows[3].start == 654 + 2 * length + 10
    assert windows[3].end == windows[3].start + length
    flags = [entry["flags"] for entry in model.completed]
    truth = [entry["truth_reconf"] for entry in model.completed]
    # the second window sees the abort 10 indices after its finish, the last one is a stop
    assert flags == [4, 4, 4]
    assert truth == [1, 1, 1]
    assert model.counter_value("ABORTS", model.cycles)[0] == 1


def test_register_rejections():
    ops = [{"cycle": 10, "write": "N_NEXT", "data": 1000},
           {"cycle": 12, "write": "N_NEXT", "data": 1025},
           {"cycle": 14, "write": "DELAY", "data": 256},
           {"cycle": 16, "write": "FE_CONTROL", "data": 3},
           {"cycle": 18, "write": "CONTROL", "data": 3},
           {"cycle": 20, "write": "COMMIT", "data": 0},
           {"cycle": 22, "write": "EPOCH", "data": 1},
           {"cycle": 24, "read": "0x010C"},
           {"cycle": 26, "read": "ERROR"},
           {"cycle": 28, "write": "ERROR", "data": 0x21},
           {"cycle": 30, "read": "ERROR"},
           {"cycle": 100, "table": {"bank": 0, "tone": 1, "w": 7}},
           {"cycle": 200, "table": {"bank": 1, "tone": 1, "w": 7, "o": 9, "a": 3, "en": 1}},
           {"cycle": 208, "table_read": {"bank": 1, "tone": 1, "word": 0}},
           {"cycle": 212, "table_read": {"bank": 1, "tone": 1, "word": 1}},
           {"cycle": 300, "write": "COMMIT", "data": 1},
           {"cycle": 302, "write": "COMMIT", "data": 2},
           {"cycle": 304, "table": {"bank": 1, "tone": 2, "w": 7}},
           {"cycle": 320, "write": "CONTROL", "data": 1},
           {"cycle": 330, "write": "CONTROL", "data": 1},
           {"cycle": 340, "write": "DELAY", "data": 60},
           {"cycle": 342, "write": "CONTROL", "data": 2},
           {"cycle": 344, "write": "CONTROL", "data": 2}]
    case = prepare_case({"tones": 64, "cycles": 2000, "ops": ops})
    model = run(case)
    errors = [access.error for access in model.control.accesses]
    print("register rejections: " + " ".join(map(str, errors)))
    assert errors == [1] * 8 + [0, 0, 0] + [1, 1] + [0, 0, 0, 0] + [0, 1] + [1, 1] + [0, 1, 1, 0, 0]
    reads = [access.read_data for access in model.control.accesses if not access.write]
    assert reads == [0, 0x71, 0x50, 7 | (9 << 16), 3 | (1 << 4)]


def test_first_start_deferred_and_staging_cycle():
    case = prepare_case({"tones": 64, "cycles": 3000, "ops": [
        {"cycle": 2, "write": "N_NEXT", "data": 1024},
        {"cycle": 4, "write": "COMMIT", "data": 2},
        {"cycle": 6, "write": "CONTROL", "data": 1}]})
    model = run(case)
    control = model.control
    # commit completes in cycle 5, staging starts at T = 64 and completes in cycle 64 + 64 + 40
    assert control.windows[0].start == 64 and control.windows[0].length == 65520
    assert control.windows[0].epoch == 1 and control.windows[0].first
    print(f"first start at {control.windows[0].start}, landing pending until {168 // 2 + 4}")
    assert control.pending is not None and control.pending["complete"] == 168


def test_converter_model():
    rng = np.random.default_rng(4)
    samples = 4000
    y_re = rng.integers(-32768, 32768, samples)
    y_im = rng.integers(-32768, 32768, samples)
    noise_re = rng.integers(-3000, 3000, samples)
    noise_im = rng.integers(-3000, 3000, samples)
    noise_ovr = rng.random(samples) < 0.01
    delay, gain_re, gain_im = 7, 20000, 9000
    adc_re, adc_im, over = converter(y_re, y_im, delay, gain_re, gain_im, noise_re, noise_im, noise_ovr)
    print("converter: scalar check of 4,000 samples")
    for n in range(samples):
        source = n - delay - 136
        d_re = int(y_re[source]) if source >= 0 else 0
        d_im = int(y_im[source]) if source >= 0 else 0
        re = ((d_re * gain_re + 8192) >> 14) + int(noise_re[n])
        im = ((d_im * gain_im + 8192) >> 14) + int(noise_im[n])
        assert adc_re[n] == sat(re, 16) and adc_im[n] == sat(im, 16)
        assert over[n] == (noise_ovr[n] or re != sat(re, 16) or im != sat(im, 16))
    assert rnd(-8192, 14) == 0 and rnd(-8193, 14) == -1


def test_frame_layout():
    tones = 64
    window = Window(start=1234, length=1040, delay=44, epoch=0x01020304, first=False, params=0)
    values_i = np.arange(tones) * 1000 - 5
    values_q = -np.arange(tones) * 7
    saturated = np.zeros(tones, dtype=bool)
    saturated[5] = True
    frame = frame_bytes(0xA1B2C3D4, window, tones, 0b101, values_i, values_q, saturated)
    print(f"frame layout: {len(frame)} bytes")
    assert len(frame) == 48 + 9 * tones == 16 * (3 + 9 * tones // 16)
    assert struct.unpack_from("<I", frame, 0)[0] == 0xA1B2C3D4
    assert struct.unpack_from("<I", frame, 4)[0] == 0x01020304
    assert struct.unpack_from("<Q", frame, 8)[0] == 8 * 1234
    assert struct.unpack_from("<HH", frame, 16) == (1040, tones)
    assert frame[20] == 0b101 and frame[21] == 0
    assert struct.unpack_from("<H", frame, 22)[0] == 0
    assert frame[24:32] == bytes(8)
    for tone in (0, 5, 63):
        base = 32 + 9 * tone
        assert struct.unpack_from("<ii", frame, base) == (values_i[tone], values_q[tone])
        assert frame[base + 8] == 0b101 | (8 if tone == 5 else 0)
    assert frame[32 + 9 * tones:44 + 9 * tones] == bytes(12)
    assert struct.unpack_from("<I", frame, 44 + 9 * tones)[0] == zlib.crc32(frame[:44 + 9 * tones])


def test_end_to_end_case(tmp_path):
    print("end to end: loopback_64")
    model = gen_case.generate(os.path.join(CASES, "loopback_64.json"), str(tmp_path), quiet=True)
    expected = (tmp_path / "expected.txt").read_text().split("\n")[:-1]
    windows = (tmp_path / "windows.txt").read_text().split("\n")[:-1]
    assert len(expected) >= 8 and len(windows) >= len(expected)
    for line in expected:
        sequence, text = line.split()
        frame = bytes.fromhex(text)
        assert len(frame) == 624
        assert struct.unpack_from("<I", frame, 620)[0] == zlib.crc32(frame[:620])
        assert struct.unpack_from("<I", frame, 0)[0] == int(sequence)
    noise = (tmp_path / "noise.hex").read_text().split("\n")
    assert len(noise) - 1 == model.cycles and len(noise[0]) == 34
    apb = (tmp_path / "apb.txt").read_text().split("\n")[:-1]
    assert apb[-1].split()[2] == "0098"
    counters = dict(line.split() for line in (tmp_path / "counters.txt").read_text().split("\n")[:-1])
    assert counters == {"CSUM_CLIPS": "0", "SYNTH_CLIPS": "0", "OVERRANGES": "0", "ABORTS": "0", "SATURATIONS": "0"}


def test_noise_file_layout(tmp_path):
    noise_re = np.array([1, 2, 3, 4, -1, -2, -3, -4])
    noise_im = np.array([0x10, 0x20, 0x30, 0x40, -16, -32, -48, -64])
    over = np.array([True, False, False, True, False, False, False, False])
    gen_case.write_noise(str(tmp_path / "noise.hex"), (noise_re, noise_im, over), 2)
    lines = (tmp_path / "noise.hex").read_text().split("\n")
    print("noise file: " + lines[0])
    assert lines[0] == "00400004003000030020000200100001 9"
    assert lines[1] == "ffc0fffcffd0fffdffe0fffefff0ffff 0"


def test_float_chain_agrees():
    from tbx_model.floatmodel import FloatChain
    model = run(loopback_case(1040, 3))
    chain = FloatChain(model).run()
    entry = model.completed[1]
    enabled = model.control.params[entry["window"].params].enable.astype(bool)
    ratio = (entry["i"] + 1j * entry["q"])[enabled] / chain.demodulate(entry["window"])[enabled]
    print(f"float chain: gain ratio {np.abs(ratio).min():.3f} to {np.abs(ratio).max():.3f}")
    assert np.all(np.abs(np.abs(ratio) - 1) < 0.1)
    assert np.all(np.abs(np.angle(ratio)) < np.radians(5))


def test_demodulator_saturation():
    from types import SimpleNamespace

    from tbx_model.control import ToneParams
    from tbx_model.fixed import cordic_lut
    from tbx_model.model import demodulate
    tones, length = 32, 65520
    rng = np.random.default_rng(6)
    words = np.where(np.arange(tones) % 2 == 0, 0, rng.integers(1, length, tones))
    offsets = rng.integers(0, 65536, tones)
    params = ToneParams(words, offsets, np.zeros(tones, dtype=np.int64), np.ones(tones, dtype=np.int64), length)
    control = SimpleNamespace(params=[params], tones=tones)
    window = Window(start=100, length=length, delay=44, epoch=1, first=False, params=0)
    y_re = np.full((length + 200, 16), 30000, dtype=np.int64)
    y_im = np.full((length + 200, 16), 20000, dtype=np.int64)
    values_i, values_q, saturated = demodulate(control, window, y_re, y_im)
    print(f"demodulator: {int(saturated.sum())} of {tones} tones saturate")
    assert saturated[::2].all() and not saturated[1::2].any()

    # check two tones step by step
    lut_i, lut_q = cordic_lut()
    base = window.start + window.delay - 10
    for tone in (0, 1):
        channel = tone // 2
        acc_i = acc_q = 0
        for k in range(length):
            theta = ((k * int(words[tone])) % length * 65536 // length + int(offsets[tone])) & 0xFFFF
            s_c = -1 if lut_i[theta] < 0 else 1
            s_s = -1 if lut_q[theta] < 0 else 1
            re, im = int(y_re[base + k, channel]), int(y_im[base + k, channel])
            acc_i = sat(acc_i + s_c * re + s_s * im, 32)
            acc_q = sat(acc_q + s_c * im - s_s * re, 32)
        assert (acc_i, acc_q) == (values_i[tone], values_q[tone])


def test_datapath_against_scalar_formulas():
    from tbx_model.fixed import cordic_lut, load_prototype, transform16
    model = run(loopback_case(1024, 3))
    control = model.control
    prototype = [int(value) for value in load_prototype()]
    lut_i, lut_q = cordic_lut()
    window = model.completed[1]["window"]
    params = control.params[window.params]
    per_channel = control.tones // 16
    rng = np.random.default_rng(7)
    print("scalar check of lanes, channel sums, both banks and one tone's window")

    # channel sum from the mixed-radix accumulator
    for g in rng.integers(window.start, window.start + window.length, 3):
        k = int(g) - window.start
        for channel in (0, 9):
            total_re = total_im = 0
            for tone in range(channel * per_channel, (channel + 1) * per_channel):
                word, modulus = int(params.word[tone]), params.modulus
                q = (65536 * ((k * word) % modulus)) // modulus
                theta = (q + int(params.offset[tone])) % 65536
                scale = (1 << (7 - int(params.shift[tone]))) * int(params.enable[tone])
                total_re += int(lut_i[theta]) * scale
                total_im += int(lut_q[theta]) * scale
            assert model.x_re[g, channel] == sat(total_re >> 4, 16)
            assert model.x_im[g, channel] == sat(total_im >> 4, 16)

    # synthesis output samples
    def v_of(index):
        if index < 0:
            return [0] * 16, [0] * 16
        signs = np.array([-1 if (c * index) % 2 else 1 for c in range(16)])
        f_re, f_im = transform16(model.x_re[index] * signs, model.x_im[index] * signs)
        return [sat(rnd(int(a), 2), 16) for a in f_re], [sat(rnd(int(a), 2), 16) for a in f_im]

    for m in rng.integers(window.start, window.start + 100, 3):
        v_cache = {i: v_of(int(m) - i) for i in range(16)}
        for r in range(8):
            acc_re = sum(prototype[r + 8 * i] * v_cache[i][0][(r + 8 * i) % 16] for i in range(16))
            acc_im = sum(prototype[r + 8 * i] * v_cache[i][1][(r + 8 * i) % 16] for i in range(16))
            assert model.y_re[8 * m + r] == sat(rnd(acc_re, 14), 16)
            assert model.y_im[8 * m + r] == sat(rnd(acc_im, 14), 16)

    # analysis outputs from the loopback samples
    def x2(n):
        source = n - 144
        return (int(model.y_re[source]), int(model.y_im[source])) if source >= 0 else (0, 0)

    for m in rng.integers(window.start + 30, window.start + 200, 3):
        u_re, u_im = [], []
        for p in range(16):
            terms = [(x2(8 * m - p - 16 * i), prototype[p + 16 * i]) for i in range(8)]
            u_re.append(rnd(sum(sample[0] * tap for sample, tap in terms), 15))
            u_im.append(rnd(sum(sample[1] * tap for sample, tap in terms), 15))
        f_re, f_im = transform16(np.array(u_re), np.array(u_im))
        for channel in range(16):
            sign = -1 if (channel * m) % 2 else 1
            assert model.analysis_re[m, channel] == sat(sign * rnd(int(f_re[channel]), 2), 16)
            assert model.analysis_im[m, channel] == sat(sign * rnd(int(f_im[channel]), 2), 16)

    # one tone over its whole window
    tone = 5
    channel = tone // per_channel
    acc_i = acc_q = 0
    for j in range(window.start + window.delay, window.start + window.length + window.delay):
        k = j - window.delay - window.start
        q = (65536 * ((k * int(params.word[tone])) % params.modulus)) // params.modulus
        theta = (q + int(params.offset[tone])) % 65536
        s_c = -1 if lut_i[theta] < 0 else 1
        s_s = -1 if lut_q[theta] < 0 else 1
        re, im = int(model.analysis_re[j - 10, channel]), int(model.analysis_im[j - 10, channel])
        acc_i = sat(acc_i + s_c * re + s_s * im, 32)
        acc_q = sat(acc_q + s_c * im - s_s * re, 32)
    entry = model.completed[1]
    assert (acc_i, acc_q) == (entry["i"][tone], entry["q"][tone])


def test_front_end_against_scalar_formulas():
    from tbx_model.datapath import front_end
    rng = np.random.default_rng(8)
    count = 96
    samples = 8 * count
    loop_re, loop_im = rng.integers(-30000, 30000, (2, samples))
    adc_re, adc_im = rng.integers(-20000, 20000, (2, samples)) + 3000
    adc_ovr = rng.random(samples) < 0.02
    control = np.zeros(count, dtype=np.int64)
    control[:32] = 0x2 | 0x10 | (3 << 8)
    control[32:48] = 0x0 | 0x10 | 0x20 | (3 << 8) | 0x1000
    control[48:64] = 0x2 | 0x1000
    control[64:] = 0x1 | 0x10 | (0 << 8)
    gain = np.full(count, 17000, dtype=np.int64)
    phase = np.full(count, -900, dtype=np.int64)
    x2_re, x2_im, over, _, _ = front_end(loop_re, loop_im, adc_re, adc_im, adc_ovr, control, gain, phase)
    print("front end: scalar check over 96 channel samples")
    estimate = [0, 0]
    for m in range(count):
        value = int(control[m])
        select = value & 3
        parts = []
        flagged = []
        for n in range(8 * m, 8 * m + 8):
            sample = []
            over_sum = False
            for loop, adc in ((loop_re, adc_re), (loop_im, adc_im)):
                total = int(loop[n]) + int(adc[n])
                over_sum |= total != sat(total, 16)
                sample.append([int(adc[n]), int(loop[n]), sat(total, 16)][select])
            parts.append(sample)
            flagged.append(select != 1 and (bool(adc_ovr[n]) or (select == 2 and over_sum)))
        enabled = value & 0x10
        if not enabled:
            estimate = [0, 0]
        for offset, (re, im) in enumerate(parts):
            n = 8 * m + offset
            x1 = [sat(x - rnd(estimate[part], 16), 16) if enabled else x for part, x in enumerate((re, im))]
            expected_im = sat(rnd(x1[1] * 17000 + x1[0] * -900, 14), 16) if value & 0x1000 else x1[1]
            assert (x2_re[n], x2_im[n], over[n]) == (x1[0], expected_im, flagged[offset])
        if enabled and not value & 0x20:
            shift = (value >> 8) & 15
            for part in range(2):
                total = sum(sample[part] for sample in parts)
                estimate[part] += (total * 8192 - estimate[part]) >> shift


def test_tone_offsets_free_of_harmonics():
    from tbx_model.case import pick_offsets
    length, tones = 1040, 256
    words = pick_offsets(tones, length, np.random.default_rng(9), 15)
    print(f"tone offsets: {tones} tones at N = {length}")
    per_channel = tones // 16
    for channel in range(16):
        own = words[channel * per_channel:(channel + 1) * per_channel]
        seen = set(own.tolist())
        for neighbour in ((channel - 1) % 16, (channel + 1) % 16):
            seen |= {(int(w) + length // 2) % length for w in words[neighbour * per_channel:(neighbour + 1) * per_channel]}
        assert len(set(own.tolist())) == per_channel
        for word in own:
            assert all((h * int(word)) % length not in seen for h in range(3, 16, 2))
