#!/usr/bin/env python3
"""Move the line numbers of the mutant table along with edits made since a revision.

Each row's line is traced through a diff of its file between the revision and the working
tree. A row whose line was changed or deleted is reported as gone and left as it is, so the
mutant run reports it. The refused table moves the same way, and a refused line that is gone
leaves it, since its text no longer stands there and a later draw may take the new line.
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


class Follower:
    """Trace line numbers of files from a revision to the working tree."""

    def __init__(self, revision):
        self.revision = revision
        self.maps = {}

    def target(self, path, number, old):
        """New line number of the line, or None when its text changed or it is gone."""
        if path not in self.maps:
            before = old_text(self.revision, path)
            after = pathlib.Path(path).read_text().splitlines() if pathlib.Path(path).exists() else []
            self.maps[path] = (line_map(before, after) if before is not None else {}, after)
        mapping, after = self.maps[path]
        target = mapping.get(number)
        if target is None or after[target - 1].strip() != old:
            return None
        return target


def read_table(path):
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    return header, [line.split("\t") for line in lines[1:] if line.strip()]


def write_table(path, header, rows):
    path.write_text("\t".join(header) + "\n" + "".join("\t".join(row) + "\n" for row in rows))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("revision", help="revision at which the table's line numbers were right")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--refused", type=pathlib.Path, default=pathlib.Path("dv/mutants/refused.tsv"))
    parser.add_argument("--only", nargs="*", help="ids of the rows to move, all by default")
    args = parser.parse_args()

    follower = Follower(args.revision)
    header, rows = read_table(args.table)
    moved = gone = 0

    for row in rows:
        if args.only and row[0] not in args.only:
            continue
        path, number, old = row[2], int(row[3]), row[5]
        target = follower.target(path, number, old)
        if target is None:
            print(f"{row[0]} gone: {path}:{number} {old}")
            gone += 1
            continue
        if target != number:
            print(f"{row[0]} moved: {path}:{number} -> {target}")
            row[3] = str(target)
            moved += 1

    write_table(args.table, header, rows)
    followed = len([row for row in rows if not args.only or row[0] in args.only])
    print(f"follow: {moved} moved, {gone} gone, {followed - moved - gone} unchanged")

    # Move the refused lines, and drop those whose text is gone
    if args.refused.exists() and not args.only:
        header, rows = read_table(args.refused)
        column = {name: index for index, name in enumerate(header)}
        kept = []
        for row in rows:
            path, number = row[column["file"]], int(row[column["line"]])
            target = follower.target(path, number, row[column["old"]])
            if target is None:
                print(f"refused line gone: {path}:{number} {row[column['old']]}")
                continue
            if target != number:
                print(f"refused line moved: {path}:{number} -> {target}")
                row[column["line"]] = str(target)
            kept.append(row)
        write_table(args.refused, header, kept)
        print(f"follow: {len(kept)} refused lines kept, {len(rows) - len(kept)} dropped")
    return 0


if __name__ == "__main__":
    sys.exit(main())
