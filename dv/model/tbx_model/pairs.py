# Square-mode pair rule
from dataclasses import dataclass

import numpy as np

CHANNELS = 16
HIGHEST_PRODUCT = 15


@dataclass(frozen=True)
class Collision:
    source: int
    victim: int
    excitation: int
    reference: int
    word: int


def square_harmonics(highest=HIGHEST_PRODUCT):
    return [h if h % 4 == 1 else -h for h in range(1, highest + 1, 2)]


def harmonic_pairs(highest=HIGHEST_PRODUCT):
    orders = square_harmonics(highest)
    return [(n, m) for n in orders for m in orders if abs(n * m) <= highest]


def tone_channels(tones):
    if tones % CHANNELS:
        raise ValueError(f"{tones} tones do not fill {CHANNELS} channels evenly")
    return np.arange(tones) // (tones // CHANNELS)


def neighbours(channel):
    return ((channel - 1) % CHANNELS, (channel + 1) % CHANNELS)


def check_length(length):
    if length <= 0 or length % 2:
        raise ValueError(f"window length {length} must be even and positive")


def square_collisions(words, length, enabled=None, highest=HIGHEST_PRODUCT):
    """Every (source A, victim B, n, m) with n w_A = m w_B (mod N), A's word taken plus N/2 when A sits
    in a channel next to B's. A = B counts only for n != m."""
    check_length(length)
    words = np.asarray(words, dtype=np.int64) % length
    channels = tone_channels(len(words))
    active = np.ones(len(words), dtype=bool) if enabled is None else np.asarray(enabled, dtype=bool)
    half = length // 2
    pairs = harmonic_pairs(highest)
    found = []

    for channel in range(CHANNELS):
        victims = [int(t) for t in np.flatnonzero((channels == channel) & active)]
        if not victims:
            continue

        # Gather what the channel sees
        sources = [(int(t), int(words[t])) for t in np.flatnonzero((channels == channel) & active)]
        for neighbour in set(neighbours(channel)):
            sources += [(int(t), int((words[t] + half) % length))
                        for t in np.flatnonzero((channels == neighbour) & active)]

        # Match excitation against reference harmonics
        for n, m in pairs:
            landing = {}
            for victim in victims:
                landing.setdefault((m * int(words[victim])) % length, []).append(victim)
            for source, seen in sources:
                hit = (n * seen) % length
                for victim in landing.get(hit, ()):
                    if source == victim and n == m:
                        continue
                    found.append(Collision(source, victim, n, m, hit))
    return found


def passes_square_rule(words, length, enabled=None, highest=HIGHEST_PRODUCT):
    return not square_collisions(words, length, enabled, highest)


def square_offsets(tones, length, rng, spread=0.5, attempts=20, highest=HIGHEST_PRODUCT):
    """Channel offsets w' (mod N), in tone order, that pass the square-mode pair rule."""
    # Retry from a fresh draw because the greedy fill can run out of room in the last channel.
    failure = None
    for attempt in range(attempts):
        try:
            return fill_square_offsets(tones, length, rng, spread, highest)
        except ValueError as error:
            failure = error
    raise failure


def fill_square_offsets(tones, length, rng, spread, highest):
    check_length(length)
    per_channel = tones // CHANNELS
    half = length // 2
    limit = min(max(int(length * spread), per_channel + 1), half)
    pairs = harmonic_pairs(highest)
    chosen = [[] for _ in range(CHANNELS)]

    def clashes(candidate, channel):
        # Check the candidate against itself
        if any(n != m and (n * candidate - m * candidate) % length == 0 for n, m in pairs):
            return True

        # Check both directions against every tone the two channels share
        seen = [(own, 0) for own in chosen[channel]]
        for neighbour in set(neighbours(channel)):
            seen += [(other, half) for other in chosen[neighbour]]
        for other, shift in seen:
            for n, m in pairs:
                if (n * candidate - m * other - shift) % length == 0:
                    return True
        return False

    for channel in range(CHANNELS):
        for candidate in rng.permutation(np.arange(-limit, limit)) % length:
            if len(chosen[channel]) == per_channel:
                break
            candidate = int(candidate)
            if candidate in chosen[channel] or clashes(candidate, channel):
                continue
            chosen[channel].append(candidate)
        if len(chosen[channel]) < per_channel:
            raise ValueError(f"channel {channel}: only {len(chosen[channel])} of {per_channel} tones "
                             f"pass the square-mode pair rule")
    return np.array([w for channel in chosen for w in channel], dtype=np.int64)
