#!/usr/bin/env python3
"""Layout results of every unit, one line each."""

import argparse
import json
import re
import sys
from pathlib import Path

SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$")
POINT = re.compile(r"^(Startpoint|Endpoint): (\S+)")
NETS = re.compile(r"^(signal_nets|routed_nets) (\d+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")
INSTANCE = re.compile(r"^\s+(\w+) (\S+) \($")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    """A report that is missing, short of a section or not understood."""


def read_paths(report):
    """Worst slack of a path report, with the start and end of that path."""
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    worst = None
    start = end = None
    paths = 0
    for number, line in enumerate(report.read_text().splitlines(), 1):
        if "No paths found" in line:
            raise ReportError(f"{report}: no paths found")
        point = POINT.match(line)
        if point:
            if point.group(1) == "Startpoint":
                if start is not None:
                    raise ReportError(f"{report}:{number}: path without a slack line")
                start, end = point.group(2), None
            else:
                end = point.group(2)
            continue
        if line.lstrip().startswith(("Startpoint", "Endpoint")):
            raise ReportError(f"{report}:{number}: unparsed line: {line.strip()}")
        if "slack" in line and "(" in line:
            match = SLACK.match(line)
            if not match:
                raise ReportError(f"{report}:{number}: unparsed line: {line.strip()}")
            if start is None or end is None:
                raise ReportError(f"{report}:{number}: slack without a start and end point")
            paths += 1
            slack = float(match.group(1))
            if (match.group(2) == "VIOLATED") != (slack < 0):
                raise ReportError(f"{report}:{number}: slack {slack} marked {match.group(2)}")
            if worst is None or slack < worst[0]:
                worst = (slack, start, end)
            start = end = None
    if start is not None:
        raise ReportError(f"{report}: last path has no slack line")
    if worst is None:
        raise ReportError(f"{report}: no slack line")
    return worst, paths


def read_nets(report):
    """Signal nets and routed signal nets of a unit."""
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    nets = {}
    for number, line in enumerate(report.read_text().splitlines(), 1):
        match = NETS.match(line.strip())
        if not match:
            raise ReportError(f"{report}:{number}: unparsed line: {line.strip()}")
        nets[match.group(1)] = int(match.group(2))
    for key in ("signal_nets", "routed_nets"):
        if key not in nets:
            raise ReportError(f"{report}: no {key} line")
    return nets


def read_metric(path, key):
    """One integer metric of the flow's JSON metrics."""
    if not path.is_file():
        raise ReportError(f"missing metrics {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from error
    if key not in metrics:
        raise ReportError(f"{path}: no metric {key}")
    value = metrics[key]
    if not isinstance(value, int):
        raise ReportError(f"{path}: metric {key} is {value!r}, not a count")
    return value


def run_time(logs):
    """Wall time in seconds and peak memory in MB over the stage logs of a unit."""
    seconds = 0.0
    peak = 0
    stages = 0
    for log in sorted(logs.glob("[0-9]_*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = ELAPSED.match(line)
            if not match:
                raise ReportError(f"{log}: unparsed line: {line}")
            hours, minutes, rest, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
            peak = max(peak, int(memory) // 1024)
            stages += 1
    if stages == 0:
        raise ReportError(f"{logs}: no stage times")
    return seconds, peak


def top_units(netlist):
    """Modules that tbx_top instantiates in a gate netlist."""
    if not netlist.is_file():
        raise ReportError(f"missing netlist {netlist}")
    units = set()
    inside = False
    for line in netlist.read_text().splitlines():
        if line.startswith("module tbx_top("):
            inside = True
        elif inside and line.startswith("endmodule"):
            return units
        elif inside:
            match = INSTANCE.match(line)
            if match:
                units.add(match.group(1))
    raise ReportError(f"{netlist}: no complete module tbx_top")


def summarize(work, unit):
    """Row of figures and the list of targets missed by one unit."""
    logs = work / "logs/asap7/tbx" / unit
    reports = work / "reports/asap7/tbx" / unit
    row = {
        "unit": unit,
        "cells": read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell"),
        "macros": read_metric(logs / "6_report.json", "finish__design__instance__count__macros"),
        "drc": read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"),
    }
    nets = read_nets(reports / "6_nets.rpt")
    row["nets"] = nets["signal_nets"]
    row["routed"] = nets["routed_nets"]

    misses = []
    if row["routed"] != row["nets"]:
        misses.append(f"{row['nets'] - row['routed']} of {row['nets']} signal nets unrouted")
    if row["drc"] != 0:
        misses.append(f"{row['drc']} router DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            (slack, start, end), _ = read_paths(reports / f"6_{check}_{corner}.rpt")
            row[f"{check}_{corner}"] = slack
            if slack < 0:
                misses.append(f"{check} {corner} slack {slack:.2f} ps from {start} to {end}")
    return row, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="work folder of the layout runs")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--netlist", type=Path, help="gate netlist whose tbx_top the units must cover")
    parser.add_argument("--times", action="store_true", help="print the wall time and peak memory of each unit")
    args = parser.parse_args()

    if args.times:
        for unit in args.units:
            try:
                seconds, peak = run_time(args.work / "logs/asap7/tbx" / unit)
            except ReportError as error:
                print(f"pnr-summary: FAIL {unit}: {error}")
                sys.exit(1)
            print(f"{unit:>14} {seconds / 60:8.1f} min {peak:8d} MB peak")
        return

    problems = []
    if args.netlist:
        try:
            used = top_units(args.netlist)
        except ReportError as error:
            problems.append(str(error))
        else:
            for unit in sorted(used - set(args.units)):
                problems.append(f"{unit}: instantiated by tbx_top but not in the unit list")
            for unit in sorted(set(args.units) - used):
                problems.append(f"{unit}: in the unit list but not instantiated by tbx_top")

    columns = ("unit", "cells", "macros", "nets", "routed", "drc",
               "setup_WC", "hold_WC", "setup_BC", "hold_BC")
    print(" ".join(f"{name:>14}" for name in columns))
    for unit in args.units:
        try:
            row, misses = summarize(args.work, unit)
        except ReportError as error:
            problems.append(f"{unit}: {error}")
            print(f"{unit:>14} " + "-- reports unreadable, see below")
            continue
        cells = []
        for name in columns:
            value = row[name]
            cells.append(f"{value:.2f}" if isinstance(value, float) else str(value))
        print(" ".join(f"{cell:>14}" for cell in cells))
        problems.extend(f"{unit}: {miss}" for miss in misses)

    if problems:
        for problem in problems:
            print(f"pnr-summary: FAIL {problem}")
        print(f"pnr-summary: {len(problems)} problems in {len(args.units)} units")
        sys.exit(1)
    print(f"pnr-summary: all {len(args.units)} units routed, DRC clean and timed without negative slack")


if __name__ == "__main__":
    main()
