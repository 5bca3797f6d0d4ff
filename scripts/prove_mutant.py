#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the design with eqy."""

import argparse
import pathlib
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_mutants import apply, load_rows  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/equivalence"))
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("mutant")
    args = parser.parse_args()

    rows = {row["id"]: row for row in load_rows(args.table)}
    row = rows[args.mutant]
    config = pathlib.Path("dv/mutants/equivalence") / f"{args.mutant}.eqy"
    work = args.work / args.mutant
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree("rtl", work / side / "rtl")
        shutil.copytree("dv/macros", work / side / "macros")
    if not apply(work / "gate", row):
        print(f"{args.mutant}: line {row['file']}:{row['line']} no longer holds the mutated text")
        return 1
    shutil.copy2(config, work / config.name)

    print(f"{args.mutant}: proving {row['file']}:{row['line']} equivalent ({row['old']} -> {row['new']})", flush=True)
    try:
        result = subprocess.run(["eqy", "-f", config.name], cwd=work, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"{args.mutant}: no answer within {args.timeout} s, so not proved")
        return 1
    verdict = "proved equivalent" if result.returncode == 0 else f"not proved (exit {result.returncode})"
    print(f"{args.mutant}: {verdict}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
