#!/usr/bin/env python3
# Stimulus and expected files for two chips on one PPS
import argparse
import copy
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402


def shifted(case, skew):
    """The case as chip B sees it: the same bus program from its own reset, and every PPS pulse skew
    cycles earlier on its cycle count because its reset is released skew cycles later."""
    case = copy.deepcopy(case)
    pps = case.get("pps", {})
    for entry in pps.get("pulses", []):
        if isinstance(entry, dict):
            entry["cycle"] = int(entry["cycle"]) - skew
        else:
            entry[0] = int(entry[0]) - skew
    if "train" in pps:
        pps["train"]["first"] = int(pps["train"]["first"]) - skew
    return case


def main():
    parser = argparse.ArgumentParser(description="Write the files of both chips for each reset skew.")
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("--skews", type=int, nargs="+", default=[1, 2, 3])
    arguments = parser.parse_args()

    with open(arguments.case) as handle:
        case = json.load(handle)

    # Run the model once per chip
    frames = {}
    for skew in [0] + arguments.skews:
        out = os.path.join(arguments.out, f"skew_{skew}")
        os.makedirs(out, exist_ok=True)
        path = os.path.join(out, "case.json")
        with open(path, "w") as handle:
            json.dump(shifted(case, skew), handle, indent=1)
        print(f"gen_two_chips: chip released {skew} cycles after chip A", flush=True)
        try:
            model = gen_case.generate(path, out, quiet=True)
        except gen_case.CaseError as error:
            print(f"gen_two_chips: {error}", file=sys.stderr)
            sys.exit(1)
        frames[skew] = [entry["frame"] for entry in model.completed]
        print(f"  {len(frames[skew])} completed windows", flush=True)

    # Check that the model aligns the chips
    failed = False
    for skew in arguments.skews:
        if not frames[0] or frames[skew] != frames[0]:
            print(f"gen_two_chips: the model's frames with skew {skew} differ from chip A's", file=sys.stderr)
            failed = True
    if failed:
        sys.exit(1)
    print(f"gen_two_chips: the model gives the same {len(frames[0])} frames for every skew")


if __name__ == "__main__":
    main()
