#!/usr/bin/env python3
"""Run make targets as a test suite and report each result."""

import argparse
import pathlib
import subprocess
import sys
import time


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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", type=pathlib.Path, help="known issues: 'target: reason' per line")
    parser.add_argument("--logs", type=pathlib.Path, default=pathlib.Path("build/logs"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per target")
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    known = load_known(args.known)
    args.logs.mkdir(parents=True, exist_ok=True)
    passed = failed = expected = 0
    failures = []

    for index, target in enumerate(args.targets, 1):
        log = args.logs / f"{target}.log"
        print(f"[{index}/{len(args.targets)}] {target} ...", flush=True)
        start = time.monotonic()
        with log.open("w") as out:
            try:
                result = subprocess.run(["make", "--no-print-directory", target], stdout=out,
                                        stderr=subprocess.STDOUT, timeout=args.timeout)
                ok = result.returncode == 0
                why = f"exit {result.returncode}"
            except subprocess.TimeoutExpired:
                ok = False
                why = f"timed out after {args.timeout} s"
        seconds = time.monotonic() - start

        if ok and target in known:
            print(f"  PASS {target} ({seconds:.0f} s), listed as a known issue: remove it from the list")
            passed += 1
        elif ok:
            print(f"  PASS {target} ({seconds:.0f} s)")
            passed += 1
        elif target in known:
            print(f"  KNOWN {target} ({seconds:.0f} s, {why}): {known[target]}")
            expected += 1
        else:
            print(f"  FAIL {target} ({seconds:.0f} s, {why}), log {log}")
            for line in log.read_text(errors="replace").splitlines()[-15:]:
                print(f"    {line}")
            failed += 1
            failures.append(target)

    print(f"known issues that failed as listed: {expected}")
    if failures:
        print("failed: " + " ".join(failures))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
