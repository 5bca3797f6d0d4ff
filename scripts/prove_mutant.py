#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the design with eqy, or with a SymbiYosys miter."""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_mutants import apply, load_rows, load_waivers  # noqa: E402

CONFIGS = pathlib.Path("dv/mutants/equivalence")
LOG_TAIL = 15
KILL_GRACE = 30

# Lines that a prover prints only when every part of the proof holds
PROVED = {"eqy": ("Successfully proved designs equivalent", "DONE (PASS, rc=0)"),
          "sby": ("DONE (PASS, rc=0)",)}


def run_tool(command, cwd, log, timeout):
    """Run a prover in its own process group, so that a time-out ends its children too."""
    with log.open("w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=KILL_GRACE)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return None


def show_tail(log):
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    for line in lines[-LOG_TAIL:]:
        print(f"    {line}")


def prove(mutant, rows, work_root, timeout):
    """Prove one mutant and return whether it held and the verdict."""
    row = rows.get(mutant)
    if row is None:
        return False, "not in the mutant table"
    if row["old"] == row["new"]:
        return False, "mutated text equals the original"

    # Pick the configuration, a miter when the mutant has one
    config = CONFIGS / f"{mutant}.eqy"
    miter = (CONFIGS / f"{mutant}.sby").exists()
    if miter:
        config = CONFIGS / f"{mutant}.sby"
        if not (CONFIGS / f"{mutant}_miter.sv").exists():
            return False, f"no miter {CONFIGS / f'{mutant}_miter.sv'}"
    if not config.exists():
        return False, f"no configuration {CONFIGS / mutant}.eqy or .sby"
    tool = "sby" if miter else "eqy"
    if shutil.which(tool) is None:
        return False, f"{tool} not found"

    # Copy the design twice and mutate one copy
    work = work_root / mutant
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        shutil.copytree("rtl", work / side / "rtl")
        shutil.copytree("dv/macros", work / side / "macros")
    if not apply(work / "gate", row):
        return False, f"line gone, {row['file']}:{row['line']} no longer holds the mutated text"
    shutil.copy2(config, work / config.name)
    for extra in sorted(CONFIGS.glob(f"{mutant}_*.sv")):
        if extra.name != f"{mutant}_miter.sv":
            shutil.copy2(extra, work / extra.name)
    if miter:
        # Rename the mutated module so that both copies can sit in one design
        mutated = work / "gate" / row["file"]
        module = pathlib.Path(row["file"]).stem
        mutated.write_text(mutated.read_text().replace(f"module {module}", f"module {module}_gate", 1))
        shutil.copy2(CONFIGS / f"{mutant}_miter.sv", work / f"{mutant}_miter.sv")

    # Run the prover and read its verdict
    print(f"{mutant}: proving {row['file']}:{row['line']} equivalent ({row['old']} -> {row['new']}) with {tool}",
          flush=True)
    log = work / f"{tool}.log"
    code = run_tool([tool, "-f", config.name], work, log, timeout)
    if code is None:
        show_tail(log)
        return False, f"no answer within {timeout} s, log {log}"
    if code != 0:
        show_tail(log)
        return False, f"not proved, {tool} exit {code}, log {log}"
    text = log.read_text(errors="replace")
    if not all(line in text for line in PROVED[tool]):
        show_tail(log)
        return False, f"{tool} gave no verdict, log {log}"
    return True, f"proved equivalent by {tool}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--equivalent", type=pathlib.Path, default=pathlib.Path("dv/mutants/equivalent.txt"),
                        help="list of proved mutants, used when no mutant is named")
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/equivalence"))
    parser.add_argument("--timeout", type=int, default=3600, help="seconds allowed for each proof")
    parser.add_argument("--jobs", type=int, default=1, help="proofs run at once")
    parser.add_argument("mutants", nargs="*", help="mutant ids, every one of the list when none is named")
    args = parser.parse_args()

    rows = {row["id"]: row for row in load_rows(args.table)}
    mutants = args.mutants
    if not mutants:
        if not args.equivalent.exists():
            print(f"mutant proofs: no list {args.equivalent}")
            return 1
        mutants = list(load_waivers(args.equivalent))
        if not mutants:
            print(f"mutant proofs: {args.equivalent} lists no proof")
            return 1
        print(f"mutant proofs: {len(mutants)} listed in {args.equivalent} ({' '.join(mutants)}), "
              f"{args.timeout} s each", flush=True)

    # Prove up to --jobs at once, each prover in its own process group and work folder
    if args.jobs < 1:
        print(f"mutant proofs: --jobs {args.jobs} is not a count of proofs")
        return 1

    def timed(mutant):
        start = time.monotonic()
        held, verdict = prove(mutant, rows, args.work, args.timeout)
        return mutant, held, verdict, time.monotonic() - start

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for mutant, held, verdict, seconds in pool.map(timed, mutants):
            print(f"{mutant} {'PASS' if held else 'FAIL'} ({seconds:.0f} s): {verdict}", flush=True)
            if held:
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
