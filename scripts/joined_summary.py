#!/usr/bin/env python3
"""Worst slack of the joined units, across unit borders and over all paths."""

import argparse
import re
import sys
from pathlib import Path

from pnr_summary import CHECKS, CORNERS, ReportError, read_paths

DRIVERS = re.compile(r"^Found (\d+) unannotated drivers\.?$")
PARTIAL = re.compile(r"^Found (\d+) partially unannotated drivers\.?$")


def read_annotation(report):
    """Unannotated and partly annotated drivers of the joined design."""
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    counts = {}
    for number, line in enumerate(report.read_text().splitlines(), 1):
        text = line.strip()
        for key, pattern in (("unannotated", DRIVERS), ("partial", PARTIAL)):
            match = pattern.match(text)
            if match:
                counts[key] = int(match.group(1))
                break
        else:
            if text.startswith("Found"):
                raise ReportError(f"{report}:{number}: unparsed line: {text}")
    for key in ("unannotated", "partial"):
        if key not in counts:
            raise ReportError(f"{report}: no count of {key} drivers")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="reports of the joined timing run")
    args = parser.parse_args()

    problems = []
    rows = []
    for scope in ("border", "units", "all"):
        for corner in CORNERS:
            for check in CHECKS:
                report = args.folder / f"{scope}_{check}_{corner}.rpt"
                try:
                    (slack, start, end), paths = read_paths(report)
                except ReportError as error:
                    problems.append(str(error))
                    continue
                rows.append((scope, corner, check, slack, paths, start, end))
                if slack < 0:
                    problems.append(f"{scope} {check} {corner} slack {slack:.2f} ps from {start} to {end}")

    print(f"{'paths':>7} {'corner':>6} {'check':>6} {'slack':>10} {'shown':>6}  worst path")
    for scope, corner, check, slack, paths, start, end in rows:
        print(f"{scope:>7} {corner:>6} {check:>6} {slack:>10.2f} {paths:>6}  {start} -> {end}")

    try:
        counts = read_annotation(args.folder / "annotation.rpt")
        print(f"drivers without parasitics: {counts['unannotated']}, "
              f"with parasitics in part: {counts['partial']}")
    except ReportError as error:
        problems.append(str(error))

    if problems:
        for problem in problems:
            print(f"pnr-joined: FAIL {problem}")
        sys.exit(1)
    print("pnr-joined: no negative setup or hold slack at WC or BC, across unit borders or anywhere else")


if __name__ == "__main__":
    main()
