# Case generator: pulse gate checks and window kinds
import json
import os

import pytest

import gen_case

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))), "tests", "cases")


def case_file(tmp_path, name, change=None):
    with open(os.path.join(CASES, f"{name}.json")) as handle:
        case = json.load(handle)
    if change is not None:
        change(case)
    path = tmp_path / f"{name}.json"
    path.write_text(json.dumps(case))
    return str(path)


def without_pulses(case):
    for plant in case["converter"]["plants"]:
        plant.pop("pulses", None)
        plant.pop("pulse_train", None)
    case.pop("capture_expect", None)


def read_lines(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


# The loop's gate holds back outliers, re-acquisitions and landings in the resting case
def test_loop_gate_matters(tmp_path):
    gen_case.generate(case_file(tmp_path, "capture_track_rest"), str(tmp_path / "out"), quiet=True)
    summary = (tmp_path / "out" / "summary.txt").read_text()
    line = [text for text in summary.splitlines() if text.startswith("pulse gate of the loop")][0]
    print(line)
    assert " 0 outliers, 0 re-acquisitions, 0 tracking landings only without it" not in line


# A case with no pulses gives either gate nothing to do, so the generator refuses it
@pytest.mark.parametrize("name, gate", [("capture_track_rest", "loop"), ("capture_both_monitor", "monitor")])
def test_gate_without_pulses_refused(tmp_path, name, gate):
    path = case_file(tmp_path, name, without_pulses)
    with pytest.raises(gen_case.CaseError, match=f"the {gate}'s pulse gate changes nothing"):
        gen_case.generate(path, str(tmp_path / "out"), quiet=True)


def test_unknown_gate_refused(tmp_path):
    path = case_file(tmp_path, "capture_track_rest", lambda case: case.update(pulse_gate_checks=["sweep"]))
    with pytest.raises(gen_case.CaseError, match="unknown pulse gate sweep"):
        gen_case.generate(path, str(tmp_path / "out"), quiet=True)


# kinds.txt agrees with the frame lists and the output select of every window
def test_kinds_match_frame_lists(tmp_path):
    out = tmp_path / "out"
    gen_case.generate(case_file(tmp_path, "capture_output_switch"), str(out), quiet=True)
    kinds = read_lines(out / "kinds.txt")
    listed = {}
    for name, word in (("expected.txt", "expected"), ("maybe.txt", "maybe")):
        for sequence, text in read_lines(out / name):
            listed[(int(sequence), 1 if text[42:44] == "02" else 0)] = word
    windows = [int(words[0]) for words in read_lines(out / "windows.txt")]
    assert [int(words[0]) for words in kinds] == windows
    selects = set()
    for sequence, _, capture, select, window_kind, event_kind in kinds:
        sequence = int(sequence)
        selects.add((capture, select))
        assert (window_kind == "suppressed") == (capture == "on" and select == "EVENTS")
        assert (event_kind == "none") == (capture == "off" or select == "WINDOWS")
        for kind, word in ((0, window_kind), (1, event_kind)):
            assert listed.get((sequence, kind)) == (word if word in ("expected", "maybe") else None)
    assert {("on", "WINDOWS"), ("on", "BOTH"), ("on", "EVENTS")} <= selects


# Every event frame of the stalled epoch is dropped, and the kinds say so
def test_stalled_epoch_drops_every_event_frame(tmp_path):
    out = tmp_path / "out"
    gen_case.generate(case_file(tmp_path, "capture_epoch_events_dropped"), str(out), quiet=True)
    kinds = [words for words in read_lines(out / "kinds.txt") if words[1] == "2"]
    assert len(kinds) >= 3
    assert all(words[5] == "dropped" for words in kinds)
    listed = {int(words[0]) for words in read_lines(out / "expected.txt") + read_lines(out / "maybe.txt")}
    assert not listed & {int(words[0]) for words in kinds}
