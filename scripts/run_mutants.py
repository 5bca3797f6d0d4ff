#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys
import time

from scheduling import JobSlots, default_jobs, load_durations, slowest_first

COPIED = ["rtl", "dv", "scripts", "tools", "Makefile"]
LOG_LIMIT = 4 << 20
TIMED_OUT = 124


def load_rows(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_waivers(path):
    waivers = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(":")
                waivers[key.strip()] = reason.strip()
    return waivers


def make_copy(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target / name)


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(command, cwd, log, timeout):
    """Run a command, keeping at most LOG_LIMIT bytes of its output."""
    with log.open("a") as out:
        out.write(f"$ {' '.join(command)}\n")
        out.flush()
        process = subprocess.Popen(["timeout", str(timeout)] + command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT)
        kept = 0
        while True:
            chunk = process.stdout.read(65536)
            if not chunk:
                break
            if kept < LOG_LIMIT:
                out.write(chunk[:LOG_LIMIT - kept].decode(errors="replace"))
                kept += len(chunk)
        if kept >= LOG_LIMIT:
            out.write("\noutput cut at the log limit\n")
        code = process.wait()
        if code == TIMED_OUT:
            out.write("timed out\n")
            return None
        return code


def make_vectors(root, unit, folder):
    """Generate one unit's vectors once for every mutant that runs its testbench."""
    out = folder / unit
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    with (folder / f"{unit}.log").open("w") as log:
        result = subprocess.run([sys.executable, f"dv/unit/{unit}/gen_vectors.py", "--out", str(out.resolve())],
                                cwd=root, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode == 0:
        (folder / f"{unit}.done").touch()


def shared_vectors(root, row):
    """The unit whose vectors a mutant can share, if any.

    Every generator lies in dv/, so the vectors of a mutant of the RTL are those of the tree.
    """
    unit = row["test"][len("unit-"):] if row["test"].startswith("unit-") else None
    if unit and row["file"].startswith("rtl/") and (root / "dv" / "unit" / unit / "gen_vectors.py").is_file():
        return unit
    return None


def try_mutant(root, row, work, timeout, variables=()):
    """Apply one mutant to its own copy, build it and run its test."""
    copy = work / row["id"]
    log = work / f"{row['id']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(f"{row['id']} {row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
    make_copy(root, copy)
    start = time.monotonic()
    if not apply(copy, row):
        return "gone", 0.0, log
    built = run(["make", "--no-print-directory", f"build-{row['test']}"], copy, log, timeout)
    if built != 0:
        return "unbuilt", time.monotonic() - start, log
    result = run(["make", "--no-print-directory", row["test"], *variables], copy, log, timeout)
    shutil.rmtree(copy)
    if result is None:
        return "timeout", time.monotonic() - start, log
    return ("killed" if result != 0 else "survived"), time.monotonic() - start, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--waivers", type=pathlib.Path, default=pathlib.Path("dv/mutants/waivers.txt"))
    parser.add_argument("--equivalent", type=pathlib.Path, default=pathlib.Path("dv/mutants/equivalent.txt"))
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/mutants"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--jobs", type=int, default=default_jobs(), help="most mutants run at once")
    parser.add_argument("--durations", type=pathlib.Path, default=pathlib.Path("build/logs/durations.tsv"),
                        help="seconds per test target from an earlier test run, to start the slowest first")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    rows = load_rows(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    waivers = load_waivers(args.waivers)
    proofs = load_waivers(args.equivalent)
    killed = survived = unbuilt = waived = equivalent = 0
    problems = []

    # Start the mutants of the slowest tests first
    durations = load_durations(args.durations)
    for target in {row["test"] for row in rows if row["test"].startswith("cases-")}:
        group = [seconds for name, seconds in durations.items() if name.startswith(f"case-{target[6:]}_")]
        if group:
            durations[target] = sum(group)
    rows = slowest_first(rows, durations, key=lambda row: row["test"])
    slots = JobSlots(args.jobs)
    vectors = args.work / "vectors"
    units = sorted({unit for unit in (shared_vectors(root, row) for row in rows) if unit})

    def mutant_job(row, ready):
        """Wait for the unit's shared vectors, then run the mutant in a job slot of its own."""
        variables = ()
        if ready is not None:
            ready.result()
            if (vectors / f"{shared_vectors(root, row)}.done").is_file():
                variables = (f"UNIT_VECTORS={vectors.resolve()}",)
        return slots.run(try_mutant, root, row, args.work, args.timeout, variables)

    # Generate the shared vectors first, then run the mutants side by side and report each as it ends
    print(f"running {len(rows)} mutants, at most {args.jobs} at a time, with shared vectors of "
          f"{' '.join(units) or 'no unit'}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs + len(units)) as pool:
        made = {unit: pool.submit(slots.run, make_vectors, root, unit, vectors) for unit in units}
        runs = {pool.submit(mutant_job, row, made.get(shared_vectors(root, row))): row for row in rows}
        for done in concurrent.futures.as_completed(runs):
            row = runs[done]
            outcome, seconds, log = done.result()
            if outcome == "gone":
                print(f"{row['id']} LINE GONE {row['file']}:{row['line']}", flush=True)
                problems.append(row["id"])
                continue
            if outcome == "unbuilt":
                print(f"{row['id']} DOES NOT BUILD ({row['file']}:{row['line']}), log {log}", flush=True)
                unbuilt += 1
                problems.append(row["id"])
                continue

            verdict = {"killed": "KILLED", "survived": "SURVIVED",
                       "timeout": "SURVIVED (wall-clock time-out, no kill)"}[outcome]
            note = ""
            if outcome == "killed":
                killed += 1
            elif row["id"] in proofs:
                equivalent += 1
                note = f", proved equivalent: {proofs[row['id']]}"
            elif row["id"] in waivers:
                waived += 1
                note = f", waived: {waivers[row['id']]}"
            else:
                survived += 1
                problems.append(row["id"])
            print(f"{row['id']} {verdict} by {row['test']} ({seconds:.0f} s) {row['file']}:{row['line']}{note}",
                  flush=True)

    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {waived} waived, {survived} survived, "
          f"{unbuilt} did not build")
    print(f"{killed + equivalent + waived} passed, {len(problems)} failed")
    return 1 if problems or len(waivers) > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
