#!/usr/bin/env python3
"""Run make targets as a test suite and report each result."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

from scheduling import JobSlots, default_jobs, load_durations, save_durations, slowest_first


def load_known(path):
    known = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            target, _, reason = line.partition(":")
            known[target.strip()] = reason.strip()
    return known


def inherited(known, targets):
    """Random-start runs of a listed case, which fail for the listed reason too."""
    reasons = {}
    for target in targets:
        match = re.fullmatch(r"case-random-(.+?)(\.\d+)?", target)
        plain = f"case-{match.group(1)}" if match else None
        if plain in known and target not in known:
            reasons[target] = f"as {plain}: {known[plain]}"
    return reasons


def run_target(target, logs, timeout):
    log = logs / f"{target}.log"
    start = time.monotonic()
    with log.open("w") as out:
        try:
            result = subprocess.run(["make", "--no-print-directory", target], stdout=out,
                                    stderr=subprocess.STDOUT, timeout=timeout)
            ok = result.returncode == 0
            why = f"exit {result.returncode}"
        except subprocess.TimeoutExpired:
            ok = False
            why = f"timed out after {timeout} s"
    return ok, why, time.monotonic() - start, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", type=pathlib.Path, help="known issues: 'target: reason' per line")
    parser.add_argument("--logs", type=pathlib.Path, default=pathlib.Path("build/logs"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per target")
    parser.add_argument("--jobs", type=int, default=default_jobs(),
                        help="most targets run at once")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    known = load_known(args.known)
    also_known = inherited(known, args.targets)
    args.logs.mkdir(parents=True, exist_ok=True)
    passed = failed = expected = 0
    failures = []

    # Start the slowest targets first
    record = args.logs / "durations.tsv"
    order = slowest_first(args.targets, load_durations(record))
    slots = JobSlots(args.jobs)
    seconds_taken = {}

    # Run the targets side by side and report each as it ends
    print(f"running {len(args.targets)} targets, at most {args.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {pool.submit(slots.run, run_target, target, args.logs, args.timeout): target for target in order}
        for index, done in enumerate(concurrent.futures.as_completed(runs), 1):
            target = runs[done]
            ok, why, seconds, log = done.result()
            seconds_taken[target] = seconds
            print(f"[{index}/{len(args.targets)}] {target}", flush=True)

            if ok and target in known:
                print(f"  PASS {target} ({seconds:.0f} s), listed as a known issue: remove it from the list")
                passed += 1
            elif ok:
                print(f"  PASS {target} ({seconds:.0f} s)")
                passed += 1
            elif target in known or target in also_known:
                print(f"  KNOWN {target} ({seconds:.0f} s, {why}): {known.get(target) or also_known[target]}")
                expected += 1
            else:
                print(f"  FAIL {target} ({seconds:.0f} s, {why}), log {log}")
                for line in log.read_text(errors="replace").splitlines()[-15:]:
                    print(f"    {line}")
                failed += 1
                failures.append(target)
            sys.stdout.flush()

    save_durations(record, seconds_taken)
    print(f"known issues that failed as listed: {expected}")
    if failures:
        print("failed: " + " ".join(failures))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
