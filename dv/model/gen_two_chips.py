#!/usr/bin/env python3
# Stimulus and expected files for two chips on one PPS
import argparse
import copy
import json
import os
import sys

import numpy as np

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
    models = {}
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
        models[skew] = model
        loads = ", ".join(str(load["cycle"]) for load in model.control.pps.loads) or "none"
        print(f"  {len(frames[skew])} completed windows, counter load in cycle {loads}, "
              f"{model.transient_samples} old DAC samples held at zero", flush=True)

    # Check that the model aligns the chips from the load on
    failed = False
    reference = models[0]
    if not reference.control.pps.loads or reference.transient_samples == 0:
        print("gen_two_chips: chip A needs a counter load with old samples in the pipeline", file=sys.stderr)
        failed = True
    for skew in arguments.skews:
        if not frames[0] or frames[skew] != frames[0]:
            print(f"gen_two_chips: the model's frames with skew {skew} differ from chip A's", file=sys.stderr)
            failed = True
        if failed:
            continue
        load = reference.control.pps.loads[0]["cycle"]
        other = models[skew]
        if [entry["cycle"] for entry in other.control.pps.loads][:1] != [load - skew]:
            print(f"gen_two_chips: the model does not load the chip with skew {skew} in the same cycle", file=sys.stderr)
            failed = True
            continue
        span = min(len(reference.dac_re), len(other.dac_re) + 4 * skew) - 4 * load
        for ours, theirs in ((reference.dac_re, other.dac_re), (reference.dac_im, other.dac_im)):
            if not np.array_equal(ours[4 * load:4 * load + span], theirs[4 * (load - skew):4 * (load - skew) + span]):
                print(f"gen_two_chips: the model's DAC words with skew {skew} differ from chip A's after the load",
                      file=sys.stderr)
                failed = True
    if failed:
        sys.exit(1)
    print(f"gen_two_chips: the model gives the same {len(frames[0])} frames and the same DAC words from the load on "
          f"for every skew")


if __name__ == "__main__":
    main()
