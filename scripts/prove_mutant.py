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
    folder = pathlib.Path("dv/mutants/equivalence")
    config = folder / f"{args.mutant}.eqy"
    # A unit too small for partitions is proved as a miter of both copies instead
    miter = (folder / f"{args.mutant}.sby").exists()
    if miter:
        config = folder / f"{args.mutant}.sby"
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
    if miter:
        # Rename the mutated module so that both copies can sit in one design
        mutated = work / "gate" / row["file"]
        module = pathlib.Path(row["file"]).stem
        mutated.write_text(mutated.read_text().replace(f"module {module}", f"module {module}_gate", 1))
        shutil.copy2(folder / f"{args.mutant}_miter.sv", work / f"{args.mutant}_miter.sv")

    print(f"{args.mutant}: proving {row['file']}:{row['line']} equivalent ({row['old']} -> {row['new']})", flush=True)
    try:
        command = ["sby", "-f", config.name] if miter else ["eqy", "-f", config.name]
        result = subprocess.run(command, cwd=work, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"{args.mutant}: no answer within {args.timeout} s, so not proved")
        return 1
    verdict = "proved equivalent" if result.returncode == 0 else f"not proved (exit {result.returncode})"
    print(f"{args.mutant}: {verdict}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
