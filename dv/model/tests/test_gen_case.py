# Case generator: pulse gate checks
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
