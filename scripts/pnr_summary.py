#!/usr/bin/env python3
"""Layout results of every unit, one line each."""

import argparse
import json
import re
from pathlib import Path

SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")


def first_path(report):
    """Slack, start and end of the worst path in a path report."""
    if not report.exists():
        return None, "", ""
    start = end = ""
    for line in report.read_text().splitlines():
        if line.startswith("Startpoint:") and not start:
            start = line.split()[1]
        elif line.startswith("Endpoint:") and not end:
            end = line.split()[1]
        match = SLACK.match(line)
        if match:
            return float(match.group(1)), start, end
    return None, start, end


def read_json(path):
    return json.loads(path.read_text()) if path.exists() else {}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "cells", "macros", "nets", "routed", "drc",
              "setup_WC", "hold_WC", "setup_BC", "hold_BC")
    print(" ".join(f"{word:>14}" for word in header))
    failures = []
    for unit in args.units:
        logs = args.work / "logs/asap7/tbx" / unit
        reports = args.work / "reports/asap7/tbx" / unit
        route = read_json(logs / "5_2_route.json")
        final = read_json(logs / "6_report.json")
        nets = {}
        if (reports / "6_nets.rpt").exists():
            for line in (reports / "6_nets.rpt").read_text().splitlines():
                key, value = line.split()
                nets[key] = int(value)
        row = [unit,
               final.get("finish__design__instance__count__stdcell", "-"),
               final.get("finish__design__instance__count__macros", "-"),
               nets.get("signal_nets", "-"),
               nets.get("routed_nets", "-"),
               route.get("detailedroute__route__drc_errors", "-")]
        for corner in ("WC", "BC"):
            for check in ("setup", "hold"):
                slack, start, end = first_path(reports / f"6_{check}_{corner}.rpt")
                row.append("-" if slack is None else f"{slack:.1f}")
                if slack is not None and slack < 0:
                    failures.append(f"{unit} {check} {corner} {slack:.1f} ps from {start} to {end}")
        print(" ".join(f"{str(word):>14}" for word in row))
    for failure in failures:
        print("failing:", failure)


if __name__ == "__main__":
    main()
