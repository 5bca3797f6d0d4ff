#!/usr/bin/env python3
"""Move the line numbers of the mutant table along with edits made since a revision.

Each row's line is traced through a diff of its file between the revision and the working
tree. A row whose line was changed or deleted is reported as gone and left as it is, so the
mutant run reports it.
"""

import argparse
import difflib
import pathlib
import subprocess
import sys


def old_text(revision, path):
    result = subprocess.run(["git", "show", f"{revision}:{path}"], capture_output=True, text=True)
    if result.returncode != 0:
        return None
    return result.stdout.splitlines()


def line_map(before, after):
    mapping = {}
    matcher = difflib.SequenceMatcher(a=before, b=after, autojunk=False)
    for block in matcher.get_matching_blocks():
        for offset in range(block.size):
            mapping[block.a + offset + 1] = block.b + offset + 1
    return mapping


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("revision", help="revision at which the table's line numbers were right")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--only", nargs="*", help="ids of the rows to move, all by default")
    args = parser.parse_args()

    lines = args.table.read_text().splitlines()
    header = lines[0]
    rows = [line.split("\t") for line in lines[1:] if line.strip()]
    maps = {}
    moved = gone = 0

    for row in rows:
        if args.only and row[0] not in args.only:
            continue
        path, number, old = row[2], int(row[3]), row[5]
        if path not in maps:
            before = old_text(args.revision, path)
            after = pathlib.Path(path).read_text().splitlines() if pathlib.Path(path).exists() else []
            maps[path] = (line_map(before, after) if before is not None else {}, after)
        mapping, after = maps[path]
        target = mapping.get(number)
        if target is None or after[target - 1].strip() != old:
            print(f"{row[0]} gone: {path}:{number} {old}")
            gone += 1
            continue
        if target != number:
            print(f"{row[0]} moved: {path}:{number} -> {target}")
            row[3] = str(target)
            moved += 1

    args.table.write_text(header + "\n" + "".join("\t".join(row) + "\n" for row in rows))
    followed = len([row for row in rows if not args.only or row[0] in args.only])
    print(f"follow: {moved} moved, {gone} gone, {followed - moved - gone} unchanged")
    return 0


if __name__ == "__main__":
    sys.exit(main())
