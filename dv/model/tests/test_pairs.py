# Square-mode pair rule
import numpy as np

from tbx_model.pairs import (Collision, harmonic_pairs, passes_square_rule, square_collisions,
                             square_harmonics, square_offsets)


def two_tones(first, second, tones=32, channels=(0, 0)):
    per_channel = tones // 16
    words = np.zeros(tones, dtype=np.int64)
    enabled = np.zeros(tones, dtype=bool)
    slots = [channels[0] * per_channel, channels[1] * per_channel + (channels[0] == channels[1])]
    words[slots] = (first, second)
    enabled[slots] = True
    return words, enabled, slots


def brute_force(words, length, enabled):
    tones = len(words)
    per_channel = tones // 16
    orders = [1, -3, 5, -7, 9, -11, 13, -15]
    found = set()
    for source in range(tones):
        for victim in range(tones):
            if not (enabled[source] and enabled[victim]):
                continue
            distance = (source // per_channel - victim // per_channel) % 16
            if distance == 0:
                seen = words[source]
            elif distance in (1, 15):
                seen = words[source] + length // 2
            else:
                continue
            for n in orders:
                for m in orders:
                    if abs(n * m) > 15 or (source == victim and n == m):
                        continue
                    if (n * seen - m * words[victim]) % length == 0:
                        found.add((source, victim, n, m, (n * seen) % length))
    return found


def as_tuples(collisions):
    return {(c.source, c.victim, c.excitation, c.reference, c.word) for c in collisions}


def test_harmonic_orders_and_pairs():
    print("pairs: harmonic signs and the |n m| <= 15 set")
    assert square_harmonics() == [1, -3, 5, -7, 9, -11, 13, -15]
    pairs = harmonic_pairs()
    assert len(pairs) == 18
    assert (-3, -3) in pairs and (-3, 5) in pairs and (5, -3) in pairs
    assert (-3, -7) not in pairs and (5, 5) not in pairs


def test_review_example_third_harmonics():
    print("pairs: N = 65,520, words 16,016 and 59,696 meet through (-3, -3)")
    # -3 x 16,016 = -48,048 and -3 x 59,696 = -179,088, both 17,472 modulo 65,520.
    words, enabled, (a, b) = two_tones(16016, 59696)
    found = as_tuples(square_collisions(words, 65520, enabled))
    assert found == {(a, b, -3, -3, 17472), (b, a, -3, -3, 17472)}

    # Check the first release's rule misses it
    assert not [c for c in found if 1 in (abs(c[2]), abs(c[3]))]


def test_review_example_third_and_fifth():
    print("pairs: N = 1,040, words 345 and 1 meet through (-3, 5)")
    # -3 x 345 = -1,035, which is 5 modulo 1,040, and 5 x 1 = 5.
    words, enabled, (a, b) = two_tones(345, 1)
    found = as_tuples(square_collisions(words, 1040, enabled))
    assert found == {(a, b, -3, 5, 5), (b, a, 5, -3, 5)}


def test_product_above_fifteen_is_allowed():
    print("pairs: 3 x 349 = 7 (mod 1,040) meets only through |n m| = 21")
    words, enabled, _ = two_tones(349, 1)
    assert passes_square_rule(words, 1040, enabled)


def test_neighbours_see_half_a_window_over():
    print("pairs: neighbour channels at w + N/2, with channel 15 next to channel 0")
    for far_channel, expected in ((1, True), (15, True), (2, False), (8, False)):
        words, enabled, (a, b) = two_tones(10, 530, channels=(0, far_channel))
        found = as_tuples(square_collisions(words, 1040, enabled))
        assert ((b, a, 1, 1, 10) in found) == expected
        assert ((a, b, 1, 1, 530) in found) == expected


def test_tone_against_itself():
    print("pairs: a tone meets itself only for n != m")
    # (1 - (-3)) x 260 = 1,040, so the third harmonic of 260 lands on its own fundamental.
    words, enabled, (a, b) = two_tones(260, 7)
    found = as_tuples(square_collisions(words, 1040, enabled))
    assert (a, a, 1, -3, 260) in found and (a, a, -3, 1, 260) in found
    assert not [c for c in found if c[0] == c[1] and c[2] == c[3]]

    # Check that equal words in one channel meet through (1, 1)
    words, enabled, (a, b) = two_tones(100, 100)
    assert (a, b, 1, 1, 100) in as_tuples(square_collisions(words, 1040, enabled))


def test_disabled_tones_are_ignored():
    print("pairs: disabled tones neither excite nor see")
    words, enabled, (a, b) = two_tones(345, 1)
    enabled[b] = False
    assert passes_square_rule(words, 1040, enabled)


def test_random_words_match_brute_force():
    rng = np.random.default_rng(11)
    for length in (1040, 1024, 2000):
        print(f"pairs: 64 random words at N = {length} against a direct search")
        words = rng.integers(0, length, 64)
        enabled = rng.random(64) < 0.9
        found = square_collisions(words, length, enabled)
        assert all(isinstance(c, Collision) for c in found)
        assert len(found) == len(as_tuples(found))
        assert as_tuples(found) == brute_force(words, length, enabled)
        assert found


def test_picker_product_set():
    print("pairs: 1,024 square-mode offsets at N = 1,040")
    words = square_offsets(1024, 1040, np.random.default_rng(3))
    assert len(words) == 1024
    assert np.all((words >= 0) & (words < 1040))
    assert not np.any((words == 0) | (words == 520))
    assert passes_square_rule(words, 1040)
    again = square_offsets(1024, 1040, np.random.default_rng(3))
    assert np.array_equal(words, again)


def test_picker_small_sets_against_brute_force():
    for seed in (1, 2):
        for length in (1024, 1040):
            print(f"pairs: 64 offsets at N = {length}, seed {seed}")
            words = square_offsets(64, length, np.random.default_rng(seed))
            assert len(set(words[:4].tolist())) == 4
            assert brute_force(words, length, np.ones(64, dtype=bool)) == set()
