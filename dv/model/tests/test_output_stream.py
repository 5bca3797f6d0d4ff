# Output register and queue in the output path bracket
import json
import os

import numpy as np
import pytest

import gen_case
from tbx_model.model import OUTPUT_LATE, OUTPUT_STAGE, OutputStream

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))), "tests", "cases")
TONES = 64
WINDOW_BEATS = 3 + 9 * TONES // 16
TRACKED_BEATS = 3 + 3 * TONES // 4


def ready_cycles(cycles, stalls):
    ready = np.ones(cycles, dtype=bool)
    for first, last in stalls:
        ready[first:last] = False
    return np.nonzero(ready)[0]


def test_empty_event_frame_passes_into_queue():
    print("output stream: a three-beat frame passes whole into the queue behind a waiting last beat")
    stream = OutputStream(ready_cycles(3000, [(WINDOW_BEATS, 1000)]), late=False)

    # Hold the last beat of a window frame in the output register
    done, free = stream.send(0, WINDOW_BEATS, TONES)
    assert done == 1000
    assert free == WINDOW_BEATS + 1

    # Let the next frame start once the three beats are in the queue
    done, free = stream.send(WINDOW_BEATS + 1, 3, 3)
    assert done == 1003
    assert free == WINDOW_BEATS + 5

    # Keep a long frame in the FIFO until only four of its beats wait
    done, free = stream.send(WINDOW_BEATS + 5, WINDOW_BEATS, TONES)
    assert done == 1003 + WINDOW_BEATS
    assert free == done + 1 - OUTPUT_STAGE


def test_two_empty_frames_wait_together():
    print("output stream: four beats of two frames wait, and the next three-beat frame stays in the FIFO")
    stream = OutputStream(ready_cycles(3000, [(3, 2000)]), late=False)
    assert stream.send(0, 3, 3) == (2000, 4)

    # Fill the queue behind the waiting beat
    assert stream.send(4, 3, 3) == (2003, 8)

    # Move the last beat of the third frame when the second beat of the second one is accepted
    assert stream.send(8, 3, 3) == (2006, 2003)


def test_late_timing_waits_longer():
    print("output stream: the late timing allows 96 cycles for the move, and no more than the last acceptance")
    stalls = [(OUTPUT_LATE + TONES - 5, 5000)]
    late = OutputStream(ready_cycles(8000, stalls), late=True)
    done, free = late.send(0, WINDOW_BEATS, TONES)
    assert done == 5003
    assert free == OUTPUT_LATE + TONES + 1 + OUTPUT_LATE

    # Without a stall the next frame starts after the last beat has been accepted
    late = OutputStream(ready_cycles(8000, []), late=True)
    done, free = late.send(0, 3, 3)
    assert (done, free) == (OUTPUT_LATE + 3, OUTPUT_LATE + 4)


def reference_stream(ready, frames, rng):
    """Cycle by cycle output path within the bracket's allowances. Each frame starts up to 96 cycles after it can be
    read, and 0 to 2 cycles after the last beat of the frame before it has left the FIFO but never after the cycle
    that follows that beat's acceptance. A beat takes 1 to 3 cycles from the FIFO into the queue, and is written no
    earlier than one a cycle and in time to be accepted by the late timing's schedule when nothing holds it. Returns
    the start, the last acceptance and the next frame's earliest start of every frame."""
    pass_through = bool(rng.integers(2))
    move = 1 + int(rng.integers(3))
    delays = rng.integers(OUTPUT_LATE + 1, size=len(frames))
    settles = rng.integers(3, size=len(frames))
    fifo, flight, stage = [], [], []
    allowed, frame, results = 0, 0, []
    for cycle in range(len(ready)):
        # Start the next frame and schedule its writes
        if frame < len(frames) and allowed is not None and cycle >= max(frames[frame][0] + delays[frame], allowed):
            _, beats, span = frames[frame]
            late = cycle + OUTPUT_LATE + -(-(np.arange(beats) + 1) * span // beats)
            written = []
            for index in range(beats):
                low, high = max(cycle + 1 + index, written[-1] + 1 if written else 0), late[index] - move
                written.append(int(rng.choice([low, high, rng.integers(low, high + 1)])))
            fifo += [(frame, at, index == beats - 1) for index, at in enumerate(written)]
            results.append([cycle, None, None])
            frame, allowed = frame + 1, None

        # Accept the beat in the output register
        taken = bool(stage) and stage[0][1] <= cycle and bool(ready[cycle])
        if taken:
            owner, _, last = stage.pop(0)
            if last:
                results[owner][1] = cycle
                if owner == frame - 1 and allowed is not None and allowed > cycle + 1:
                    allowed = results[owner][2] = cycle + 1

        # Move one beat from the FIFO, into the room that an acceptance frees only with pass-through
        held = len(stage) + len(flight) + (0 if pass_through else int(taken))
        if fifo and fifo[0][1] <= cycle and held < OUTPUT_STAGE:
            owner, _, last = fifo.pop(0)
            flight.append((owner, cycle + move, last))
            if last:
                allowed = cycle + 1 + int(settles[owner])
                results[owner][2] = allowed
        while flight and flight[0][1] <= cycle + 1:
            stage.append(flight.pop(0))
    return results


def bracket(ready_list, frames, late):
    stream = OutputStream(ready_list, late)
    allowed, results = 0, []
    for first, beats, span in frames:
        start = max(first + (OUTPUT_LATE if late else 0), allowed)
        done, allowed = stream.send(start, beats, span)
        results.append([start, done, allowed])
    return results


@pytest.mark.parametrize("seed", range(40))
def test_bracket_holds_reference(seed):
    rng = np.random.default_rng(seed)
    cycles = 12000
    ready = rng.random(cycles) < rng.choice([0.3, 0.5, 0.7, 1.0])
    for _ in range(int(rng.integers(1, 5))):
        first = int(rng.integers(cycles - 4000))
        ready[first:first + int(rng.integers(1, 400))] = False
    ready[cycles - 3000:] = True

    # Frames of every length, some ready together so that they queue
    frames, first = [], 10
    while first < cycles - 4000:
        kind = rng.integers(3)
        beats = [3 + int(rng.integers(3)), WINDOW_BEATS, TRACKED_BEATS][kind]
        frames.append((first, beats, beats if kind == 0 else TONES))
        first += int(rng.choice([0, 1, 5, 300, 500, 700]))
    print(f"output stream: seed {seed}, {len(frames)} frames, {int(ready.sum())} ready cycles")

    reference = reference_stream(ready, frames, rng)
    early = bracket(np.nonzero(ready)[0], frames, late=False)
    late = bracket(np.nonzero(ready)[0], frames, late=True)
    assert len(reference) == len(frames)
    for number, (low, seen, high) in enumerate(zip(early, reference, late)):
        for name, index in (("start", 0), ("last acceptance", 1), ("next start", 2)):
            assert low[index] <= seen[index] <= high[index], f"frame {number} {name}: {low} {seen} {high}"


# The capture case with empty event frames held in the queue, as the datapath chapter gives its outcome
def test_stall_empty_events_case(tmp_path):
    print("output stream: capture_stall_empty_events sends event frame 3 and drops 4 and 5")
    with open(os.path.join(CASES, "capture_stall_empty_events.json")) as handle:
        case = json.load(handle)
    path = tmp_path / "case.json"
    path.write_text(json.dumps(case))
    out = tmp_path / "out"
    gen_case.generate(str(path), str(out), quiet=True)
    kinds = [line.split() for line in (out / "kinds.txt").read_text().splitlines()]
    assert [words[5] for words in kinds[2:6]] == ["expected", "expected", "dropped", "dropped"]

    # Check CAPTURE_DROPS after the first and the second stall
    reads = [line.split() for line in (out / "apb.txt").read_text().splitlines()
             if line.split()[1:3] == ["R", "02bc"]]
    checked = {int(words[0]): int(words[3], 16) for words in reads if words[5] == "ffffffff"}
    assert checked.get(22904) == 2 and checked.get(32904) == 2
