#!/usr/bin/env python3
# Deliberate test fault in a case's expected files
import argparse
import os
import re
import shutil
import sys

FAULT_NOTE = "FAULT.txt"
SIM_LOG = "sim.log"
# Files that the testbench writes into a case folder
RUN_OUTPUTS = ("received.txt", "records.txt", "writes.txt", SIM_LOG)


def read_kinds(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def pick_window(kinds):
    """The first window after the last event frame that the model drops whose event frame the model expects,
    which is a frame that the block sends right after the stall."""
    dropped = [int(words[0]) for words in kinds if words[5] == "dropped"]
    if not dropped:
        raise ValueError("the case drops no event frame, so it is not the stall case this fault is made for")
    for words in kinds:
        if int(words[0]) > max(dropped) and words[5] == "expected":
            return int(words[0])
    raise ValueError(f"no event frame is expected after window {max(dropped)}")


# Copy the case and call one event frame that the block sends dropped
def plant(case_json, source, target):
    if os.path.isdir(target):
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=shutil.ignore_patterns(*RUN_OUTPUTS))
    shutil.copyfile(case_json, os.path.join(target, "case.json"))
    kinds_path = os.path.join(target, "kinds.txt")
    kinds = read_kinds(kinds_path)
    window = pick_window(kinds)

    # Mark its event frame dropped
    for words in kinds:
        if int(words[0]) == window:
            words[5] = "dropped"
    with open(kinds_path, "w") as handle:
        handle.write("".join(" ".join(words) + "\n" for words in kinds))

    # Take it off the expected frames
    expected_path = os.path.join(target, "expected.txt")
    with open(expected_path) as handle:
        lines = handle.readlines()
    kept = [line for line in lines if not (int(line.split()[0]) == window and line.split()[1][42:44] == "02")]
    if len(kept) != len(lines) - 1:
        raise ValueError(f"expected.txt lists the event frame of window {window} {len(lines) - len(kept)} times")
    with open(expected_path, "w") as handle:
        handle.writelines(kept)

    with open(os.path.join(target, FAULT_NOTE), "w") as handle:
        handle.write(f"Deliberate test fault, not a model result. Copied from {source}, with the event frame of "
                     f"window {window}, which the model expects, marked dropped in kinds.txt and taken off "
                     f"expected.txt. The frame checker must flag that frame when the block sends it.\n"
                     f"window {window}\n")
    print(f"kinds-fault: copied {source} to {target}, event frame of window {window} marked dropped", flush=True)
    return window


# Pass only when the testbench failed on that frame and on nothing else
def judge(target, status):
    with open(os.path.join(target, FAULT_NOTE)) as handle:
        window = int(re.search(r"^window (\d+)$", handle.read(), re.MULTILINE).group(1))
    with open(os.path.join(target, SIM_LOG)) as handle:
        log = handle.read()
    wanted = re.compile(rf"^ERROR tb_frame_check: event frame {window} \(last beat in cycle \d+\): "
                        rf"unexpected event frame, the model drops it$", re.MULTILINE)
    errors = [line for line in log.splitlines() if line.startswith("ERROR")]
    found = [line for line in errors if wanted.match(line)]
    summary = re.search(r"tb_top: (\d+) faults in case", log)
    print(f"kinds-fault: testbench exit status {status}, {len(errors)} error lines", flush=True)
    for line in errors:
        print(f"  {line}")
    problems = []
    if status == 0:
        problems.append("the testbench passed")
    if len(found) != 1:
        problems.append(f"{len(found)} reports of the unexpected event frame of window {window}, expected 1")
    if len(errors) != len(found):
        problems.append(f"{len(errors) - len(found)} other error lines")
    if summary is None or int(summary.group(1)) != 1:
        problems.append("the testbench does not end on exactly one fault")
    if problems:
        print("FAIL kinds-fault: " + "; ".join(problems), flush=True)
        return 1
    print(f"PASS kinds-fault: the frame checker flagged the event frame of window {window}, which the altered "
          f"files call dropped", flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description="Plant or judge a deliberate fault in a case's expected kinds.")
    commands = parser.add_subparsers(dest="command", required=True)
    planting = commands.add_parser("plant", help="copy a generated case and mark one sent event frame dropped")
    planting.add_argument("case_json")
    planting.add_argument("source")
    planting.add_argument("target")
    judging = commands.add_parser("judge", help="check the testbench's log of the copy")
    judging.add_argument("target")
    judging.add_argument("status", type=int)
    arguments = parser.parse_args()
    try:
        if arguments.command == "plant":
            plant(arguments.case_json, arguments.source, arguments.target)
            return 0
        return judge(arguments.target, arguments.status)
    except (OSError, ValueError, AttributeError) as error:
        print(f"FAIL kinds-fault: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
