#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""

import argparse
import math
import pathlib
import re
import sys

POINT = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)\s*$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")
COVER = re.compile(r"\bcover\s+property\b")
LABEL = re.compile(r"^(?P<label>[A-Za-z_]\w*)\s*:\s*cover\s+property\b")
PROCESS = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial)\b")
EXCLUSION = re.compile(r"^(?P<file>\S+)\s+(?P<what>/(?:[^/\\]|\\.)*/|\S+)(?:\s+(?P<reason>.*))?$")


class InputError(Exception):
    pass


def parse_lines(text, where):
    lines = set()
    for part in text.split(","):
        match = RANGE.match(part.strip())
        if not match:
            raise InputError(f"{where}: bad line range '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            raise InputError(f"{where}: bad line range '{text}'")
        lines.update(range(first, last + 1))
    return lines


def read_points(path):
    """Return the points of the file as (fields, count), summed over identical keys."""
    if not path.is_file():
        raise InputError(f"coverage data {path} is missing")
    points = {}
    with path.open(errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise InputError(f"{path}: not a Verilator coverage file")
        for number, line in enumerate(handle, 2):
            if not line.strip() or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise InputError(f"{path}:{number}: unparsable line")
            key = match.group("key")
            points[key] = points.get(key, 0) + int(match.group("count"))
    if not points:
        raise InputError(f"{path}: no coverage points")

    result = []
    for key, count in points.items():
        fields = {}
        for item in key.split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        if "f" not in fields or "l" not in fields:
            raise InputError(f"{path}: point without file or line: {key!r}")
        result.append((fields, count))
    return result


def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)


def point_type(fields):
    kind = fields.get("t")
    if kind:
        return kind
    return fields.get("page", "").split("/")[0].removeprefix("v_")


def function_lines(text, names):
    """Lines from 'function ... NAME(' to its endfunction, for each name."""
    lines = set()
    for name in names:
        start = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
        found = False
        for index, source_line in enumerate(text):
            if start.search(source_line):
                end = index
                while end < len(text) and not re.search(r"\bendfunction\b", text[end]):
                    end += 1
                lines.update(range(index + 1, end + 2))
                found = True
        if not found:
            return None, name
    return lines, None


def read_exclusions(path, root):
    """Return {file: [(lines, reason, text)]} from the exclusion list."""
    if not path.is_file():
        raise InputError(f"exclusion list {path} is missing")
    exclusions = {}
    errors = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        where = f"{path}:{number}"
        match = EXCLUSION.match(line)
        if not match or not (match.group("reason") or "").strip():
            errors.append(f"{where}: an exclusion needs a file, lines and a reason")
            continue
        name, what, reason = match.group("file", "what", "reason")
        source = root / name
        if not source.is_file():
            errors.append(f"{where}: no file {name}")
            continue
        text = source.read_text(errors="replace").splitlines()

        # Take a pattern, named functions or a line range
        if what.startswith("/"):
            try:
                pattern = re.compile(what[1:-1].replace("\\/", "/"))
            except re.error as error:
                errors.append(f"{where}: bad pattern {what}: {error}")
                continue
            lines = {index for index, source_line in enumerate(text, 1) if pattern.search(source_line)}
            if not lines:
                errors.append(f"{where}: pattern {what} matches no line of {name}")
                continue
        elif what.startswith("function:"):
            lines, missing = function_lines(text, what.removeprefix("function:").split(","))
            if missing:
                errors.append(f"{where}: no function {missing} in {name}")
                continue
        else:
            try:
                lines = parse_lines(what, where)
            except InputError as error:
                errors.append(str(error))
                continue
            if max(lines) > len(text):
                errors.append(f"{where}: {name} has only {len(text)} lines")
                continue
        exclusions.setdefault(name, []).append((lines, reason.strip(), f"{name} {what}"))
    if errors:
        raise InputError("\n".join(errors))
    return exclusions


def read_cover_points(path):
    """Return (line, group, text) for every cover property of the testbench file.

    The group is the first line of the last comment block above the point, and a labelled
    point's text begins with its label.
    """
    if not path.is_file():
        raise InputError(f"cover point file {path} is missing")
    lines = path.read_text().splitlines()
    group = ""
    in_comment = False
    found = []
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        if stripped.startswith("//"):
            if number > 1 and not in_comment:
                group = stripped.lstrip("/").strip()
            in_comment = True
            continue
        in_comment = False
        if COVER.search(stripped):
            label = LABEL.match(stripped)
            text = stripped
            follow = number
            while ";" not in text and follow < len(lines):
                text += " " + lines[follow].strip()
                follow += 1
            text = COVER.split(text, 1)[1].strip().rstrip(";").strip()
            if text.startswith("(") and text.endswith(")"):
                text = text[1:-1].strip()
            if label:
                text = f"{label.group('label')}: {text}"
            found.append((number, group, text))
    if not found:
        raise InputError(f"{path}: no cover property found")
    return found


def rtl_files(rtl, root):
    """Hand-written RTL sources, leaving out generated tables."""
    files = []
    for path in sorted(rtl.glob("*.sv")):
        head = path.read_text(errors="replace").splitlines()[:5]
        if any("Generated by" in line for line in head):
            continue
        files.append(path.relative_to(root).as_posix())
    if not files:
        raise InputError(f"no RTL sources in {rtl}")
    return files


def fold(points, files):
    """Merge each file's line and branch points over instances and parameter sets."""
    merged = {name: {} for name in files}
    for fields, count in points:
        name = fields["f"]
        if name not in merged or point_type(fields) not in ("line", "branch"):
            continue
        line = int(fields["l"])
        span = fields.get("S", "")
        key = (line, fields.get("n", ""), fields.get("o", ""), span)
        covered = parse_lines(span, name) if span else set()
        covered.add(line)
        previous = merged[name].get(key, (0, covered))[0]
        merged[name][key] = (previous + count, covered)
    return merged


def measure(merged, exclusions):
    """Return per-file figures and the exclusions that matched nothing."""
    results = {}
    used = set()
    for name, table in merged.items():
        excluded = set()
        for lines, _, text in exclusions.get(name, []):
            excluded |= lines

        # Count a line hit when any point that spans it was hit
        line_counts = {}
        for (line, *_), (count, covered) in table.items():
            for number in covered:
                line_counts[number] = max(line_counts.get(number, 0), count)

        # Take every arm as a branch, whatever page Verilator files it under
        branches = [(line, count) for (line, _, kind, _), (count, _) in table.items() if kind != "block"]

        lines_kept = {n: c for n, c in line_counts.items() if n not in excluded}
        branches_kept = [(n, c) for n, c in branches if n not in excluded]
        for lines, _, text in exclusions.get(name, []):
            if lines & set(line_counts) or any(n in lines for n, _ in branches):
                used.add(text)

        results[name] = {
            "lines": len(lines_kept),
            "lines_hit": sum(1 for c in lines_kept.values() if c > 0),
            "lines_excluded": len(line_counts) - len(lines_kept),
            "branches": len(branches_kept),
            "branches_hit": sum(1 for _, c in branches_kept if c > 0),
            "branches_excluded": len(branches) - len(branches_kept),
            "missed_lines": sorted(n for n, c in lines_kept.items() if c == 0),
            "missed_branches": sorted({n for n, c in branches_kept if c == 0}),
        }
    unused = [text for entries in exclusions.values() for _, _, text in entries if text not in used]
    return results, unused


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(value):
    """Percentage cut to one decimal, so that 100.0 means nothing was missed."""
    return f"{math.floor(value * 10) / 10:.1f}"


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path, help="merged coverage.dat")
    parser.add_argument("--exclusions", type=pathlib.Path, default=pathlib.Path("dv/coverage_exclusions.txt"))
    parser.add_argument("--rtl", type=pathlib.Path, default=pathlib.Path("rtl"))
    parser.add_argument("--cover", type=pathlib.Path, default=pathlib.Path("dv/tb/tb_cover.sv"))
    parser.add_argument("--root", type=pathlib.Path, default=pathlib.Path("."))
    parser.add_argument("--minimum", type=float, default=90.0, help="least line and branch coverage in percent")
    parser.add_argument("--missed", action="store_true", help="list the missed lines and branches of each file")
    args = parser.parse_args()

    root = args.root.resolve()
    try:
        files = rtl_files((root / args.rtl).resolve(), root)
        exclusions = read_exclusions(args.exclusions, root)
        cover_points = read_cover_points(args.cover)
        points = read_points(args.data)
    except InputError as error:
        print(f"coverage: error: {error}")
        print("coverage: FAIL, the check could not run")
        return 1

    failures = []
    stray = sorted(set(exclusions) - set(files))
    for name in stray:
        failures.append(f"exclusion names {name}, which is not a measured RTL source")

    # Measure each file
    results, unused = measure(fold(points, files), exclusions)
    for text in unused:
        failures.append(f"exclusion '{text}' matches no line or branch point")

    row = "{:<24} {:>5}/{:<5} {:>6} {:>5}   {:>5}/{:<5} {:>6} {:>5}"
    print(f"{'file':<24} {'lines':>11} {'%':>6} {'excl':>5}   {'branches':>11} {'%':>6} {'excl':>5}")
    totals = dict.fromkeys(("lines", "lines_hit", "lines_excluded", "branches", "branches_hit", "branches_excluded"), 0)
    for name in files:
        figures = results[name]
        for key in totals:
            totals[key] += figures[key]
        if figures["lines"] == 0 and figures["branches"] == 0 and figures["lines_excluded"] == 0:
            print(f"{name:<24} {'no coverage points':>18}")
            if PROCESS.search(strip_comments((root / name).read_text(errors="replace"))):
                failures.append(f"{name} has processes but no coverage points")
            continue
        print(row.format(name, figures["lines_hit"], figures["lines"],
                         shown(percent(figures["lines_hit"], figures["lines"])), figures["lines_excluded"],
                         figures["branches_hit"], figures["branches"],
                         shown(percent(figures["branches_hit"], figures["branches"])), figures["branches_excluded"]))
    line_percent = percent(totals["lines_hit"], totals["lines"])
    branch_percent = percent(totals["branches_hit"], totals["branches"])
    print(row.format("total", totals["lines_hit"], totals["lines"], shown(line_percent), totals["lines_excluded"],
                     totals["branches_hit"], totals["branches"], shown(branch_percent), totals["branches_excluded"]))

    if totals["lines"] == 0 or totals["branches"] == 0:
        failures.append("no line or branch points of the RTL in the data")
    if line_percent < args.minimum:
        failures.append(f"line coverage {shown(line_percent)}% is below {args.minimum:g}%")
    if branch_percent < args.minimum:
        failures.append(f"branch coverage {shown(branch_percent)}% is below {args.minimum:g}%")

    # List the missed lines and branches
    if args.missed:
        print()
        for name in files:
            figures = results[name]
            if figures["missed_lines"] or figures["missed_branches"]:
                print(f"{name}: missed lines {ranges(figures['missed_lines']) or 'none'}, "
                      f"branches on lines {ranges(figures['missed_branches']) or 'none'}")

    # List the exclusions
    if exclusions:
        print()
        print("exclusions:")
        for name, entries in sorted(exclusions.items()):
            for lines, reason, text in entries:
                print(f"  {text}: {reason}")

    # Count the cover points of the test plan
    cover_path = args.cover.resolve()
    cover_name = cover_path.relative_to(root).as_posix() if cover_path.is_relative_to(root) else args.cover.as_posix()
    user_counts = {}
    for fields, count in points:
        if point_type(fields) == "user" and fields["f"] == cover_name:
            line = int(fields["l"])
            user_counts[line] = user_counts.get(line, 0) + count
    print()
    print(f"{'cover point':<22} {'group':<14} {'property':<60} hits")
    for line, group, text in cover_points:
        if line not in user_counts:
            state = "not in the data"
            failures.append(f"cover point {cover_name}:{line} is missing from the data")
        elif user_counts[line] == 0:
            state = "0, unhit"
            failures.append(f"cover point {cover_name}:{line} ({text}) was never hit")
        else:
            state = str(user_counts[line])
        print(f"{cover_name + ':' + str(line):<22} {group:<14} {text:<60} {state}")
    hit = sum(1 for line, _, _ in cover_points if user_counts.get(line, 0) > 0)

    print()
    print(f"coverage: lines {shown(line_percent)}%, branches {shown(branch_percent)}%, "
          f"cover points {hit} of {len(cover_points)} hit")
    if failures:
        for failure in failures:
            print(f"coverage: error: {failure}")
        print("coverage: FAIL")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
