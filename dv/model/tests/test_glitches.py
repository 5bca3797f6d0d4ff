# Converter tone glitches
from types import SimpleNamespace

import numpy as np

from tbx_model.noise import glitch_samples, tone_glitches


def control_with(words, modulus=1024, start=100):
    params = SimpleNamespace(word=np.array(words, dtype=np.int64), modulus=modulus)
    return SimpleNamespace(windows=[SimpleNamespace(start=start, params=0)], params=[params])


def test_rotor_follows_the_tone():
    print("glitches: rotor angle from the tone's channel and word")
    tones = 64
    words = np.zeros(tones, dtype=np.int64)
    words[9] = 100
    words[45] = 900
    converter = {"glitches": [{"tone": 9, "cycle": 400, "amplitude": 1000, "decay": 0.99},
                              {"tone": 45, "cycle": 500, "amplitude": 10, "decay": 0.5, "phase": 0.25,
                               "repeat": 3, "every": 2048}]}
    resolved = tone_glitches(converter, control_with(words), tones)
    assert len(resolved) == 4
    assert [glitch["sample"] for glitch in resolved] == [1600, 2000, 2000 + 4 * 2048, 2000 + 8 * 2048]

    # tone 9 is in channel 2 at +100/1024 of a channel sample, tone 45 in channel 11 at -124/1024
    for glitch, turns, decay in ((resolved[0], 2 / 16 + 100 / 1024 / 8, 0.99), (resolved[1], 11 / 16 - 124 / 1024 / 8, 0.5)):
        angle = np.angle(glitch["rotor_re"] + 1j * glitch["rotor_im"]) / (2 * np.pi)
        assert abs((angle - turns + 0.5) % 1 - 0.5) < 1e-4
        assert abs(np.hypot(glitch["rotor_re"], glitch["rotor_im"]) - 32768 * decay) < 1
    assert resolved[0]["length"] == int(np.ceil(np.log(0.5 / 1000) / np.log(0.99))) + 1
    assert (resolved[1]["start_re"], resolved[1]["start_im"]) == (0, 10)


def test_samples_follow_the_recursion():
    print("glitches: samples are the integer recursion, overlapping glitches add")
    glitches = [{"sample": 5, "length": 40, "start_re": 3000, "start_im": -700, "rotor_re": 20000, "rotor_im": 25000},
                {"sample": 20, "length": 10, "start_re": -5, "start_im": 9, "rotor_re": -32000, "rotor_im": 100}]
    glitch_re, glitch_im = glitch_samples(glitches, 60)
    expected_re = np.zeros(60, dtype=np.int64)
    expected_im = np.zeros(60, dtype=np.int64)
    for glitch in glitches:
        z = (glitch["start_re"], glitch["start_im"])
        for n in range(glitch["sample"], glitch["sample"] + glitch["length"]):
            expected_re[n] += z[0]
            expected_im[n] += z[1]
            z = ((z[0] * glitch["rotor_re"] - z[1] * glitch["rotor_im"] + 16384) // 32768,
                 (z[0] * glitch["rotor_im"] + z[1] * glitch["rotor_re"] + 16384) // 32768)
    assert np.array_equal(glitch_re, expected_re) and np.array_equal(glitch_im, expected_im)
    assert glitch_re[4] == 0 and glitch_re[5] == 3000 and glitch_re[45] == 0
