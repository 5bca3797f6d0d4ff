#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Lines are drawn with shuf from the units named on the command line, half from
control logic and half from datapath logic. Each drawn line gets the first
operator of a fixed list that applies to it. Rows already in the table are
kept; a later draw only adds rows. Lines whose fault the compiler refused are
listed in the refused table and are not drawn again.

With --operators second, the draw takes only lines that no operator of the fixed list
reaches, and gives each the first operator of a second list that applies: a constant
raised by one, an instance input swapped for the nearest other net of the same declared
type or tied to zero, or a plain operand inverted.
"""

import argparse
import difflib
import pathlib
import re
import subprocess
import sys

TABLE_HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Fixed operator list: pattern, replacement, description
OPERATORS = [
    (r"==", "!=", "equality inverted"),
    (r"!=", "==", "inequality inverted"),
    (r"&&", "||", "and to or"),
    (r"\|\|", "&&", "or to and"),
    (r">=", ">", "bound tightened"),
    (r"(?<![<>=!])<(?![<=])", "<=", "bound loosened"),
    (r"(?<![<>=!])>(?![>=])", ">=", "bound loosened"),
    (r">>>", ">>", "arithmetic shift to logical"),
    (r"(?<![+])\+(?![+:=])", "-", "add to subtract"),
    (r"(?<![-:])-(?![-:>=])", "+", "subtract to add"),
    (r"\^", "|", "xor to or"),
    (r"(?<![&])&(?![&])", "|", "and to or"),
    (r"(?<![|])\|(?![|])", "&", "or to and"),
    (r"1'b1", "1'b0", "constant one to zero"),
    (r"1'b0", "1'b1", "constant zero to one"),
    (r"!\s*(?=[A-Za-z_(])", "", "negation removed"),
    (r"~\s*(?=[A-Za-z_(])", "", "inversion removed"),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|enable|start|stop|finish|abort|land|pending|"
                           r"count|pointer|full|empty|take|drop|first|last|busy|error|run|fill)\w*", re.I)
# Second operator list, for lines with no operator of the first
PLAIN_OPERAND = (r"(?!(?:begin|end|default)\b)(?![A-Z][A-Z0-9_]*\b)"
                 r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.[\w.]+(?:\[[^\]]*\])*)*")
CONSTANT = re.compile(r"^(\s*localparam\b[^=]*=\s*)(\d+)(\s*;.*)$")
CONNECTION = re.compile(r"^(\s*\.(\w+)\s*\(\s*)(\w+)(\s*\)\s*,?\s*)$")
ASSIGNMENT = re.compile(rf"^(\s*(?:assign\s+)?[\w.\[\]:]+\s*<?=\s*)({PLAIN_OPERAND})(\s*;\s*)$")
PATTERN_MEMBER = re.compile(rf"^(\s*\w+\s*:\s*)({PLAIN_OPERAND})(\s*,?\s*)$")
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()")
DECLARATION = re.compile(r"^\s*([A-Za-z_]\w*(?:\s+[A-Za-z_]\w*)?(?:\s*\[[^\]]*\])*)\s+([A-Za-z_]\w*)\s*;")

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|logic\b|"
                  r"assert|assume|cover|a_\w+\s*:|else \$error|\$)")


def added_lines(path, revision):
    """Numbers of the lines of path that are not in it at revision."""
    before = subprocess.run(["git", "show", f"{revision}:{path}"], capture_output=True, text=True)
    after = path.read_text().splitlines()
    if before.returncode != 0:
        return set(range(1, len(after) + 1))
    matcher = difflib.SequenceMatcher(a=before.stdout.splitlines(), b=after, autojunk=False)
    kept = set()
    for block in matcher.get_matching_blocks():
        kept.update(range(block.b + 1, block.b + block.size + 1))
    return set(range(1, len(after) + 1)) - kept


def first_operator(code):
    for pattern, replacement, _ in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            if new != code:
                return new
            return None
    return None


def declared_nets(lines):
    """Type text of each net declared on its own line in the module body."""
    nets = []
    for number, text in enumerate(lines, 1):
        match = DECLARATION.match(text.split("//")[0])
        if match and match.group(1).split()[0] not in ("return", "assign", "localparam", "typedef"):
            nets.append((number, " ".join(match.group(1).split()), match.group(2)))
    return nets


def instance_input(lines, number, port):
    """Whether the connection on line number drives an input port of its instance."""
    for text in reversed(lines[:number - 1]):
        match = INSTANCE.match(text)
        if match and match.group(1) not in ("assign", "always_ff", "always_comb", "if", "for"):
            source = pathlib.Path("rtl") / f"{match.group(1)}.sv"
            if not source.exists():
                return False
            return re.search(rf"^\s*input\b[^,;]*\b{port}\s*,?\s*$", source.read_text(), re.M) is not None
    return False


def second_operator(lines, number, code):
    """The first fault of the second list that applies to the line, or None."""
    match = CONSTANT.match(code)
    if match:
        return match.group(1) + str(int(match.group(2)) + 1) + match.group(3)
    match = CONNECTION.match(code)
    if match and instance_input(lines, number, match.group(2)):
        nets = declared_nets(lines)
        own = [(line, kind) for line, kind, name in nets if name == match.group(3)]
        if not own:
            return None
        line, kind = own[0]
        same = [(abs(other_line - line), name) for other_line, other, name in nets
                if other == kind and name != match.group(3)]
        swapped = min(same)[1] if same else "'0"
        return match.group(1) + swapped + match.group(4)
    if re.match(r"^\s*localparam\b", code):
        return None
    for form in (ASSIGNMENT, PATTERN_MEMBER):
        match = form.match(code)
        if match:
            return match.group(1) + "~" + match.group(2) + match.group(3)
    return None


def candidate_lines(path, second=False):
    lines = path.read_text().splitlines()
    in_assertions = False
    for number, text in enumerate(lines, 1):
        if "`ifndef SYNTHESIS" in text:
            in_assertions = True
        if in_assertions:
            if "`endif" in text:
                in_assertions = False
            continue
        if not text.strip():
            continue
        code = text.split("//")[0].rstrip()
        if second:
            if SKIP.match(text) and not re.match(r"^\s*localparam\b", text):
                continue
            if first_operator(code) is not None and not SKIP.match(text):
                continue
            new = second_operator(lines, number, code)
        else:
            if SKIP.match(text):
                continue
            new = first_operator(code)
        if new is not None and new != code:
            kind = "control" if CONTROL_WORDS.search(code) else "datapath"
            yield number, kind, text, new + text[len(code):]


def shuffled(items, seed, work):
    joined = "\n".join(items) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = work / "seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={seed_file}"], input=joined, capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--refused", type=pathlib.Path, default=pathlib.Path("dv/mutants/refused.tsv"),
                        help="lines whose fault did not compile, never drawn again")
    parser.add_argument("--seed", default="tabuaeran")
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("build/mutants"),
                        help="folder for the random source of shuf")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--kind", choices=["control", "datapath"], help="draw only this kind")
    parser.add_argument("--since", help="draw only lines added since this revision")
    parser.add_argument("--operators", choices=["first", "second"], default="first",
                        help="second: only lines that the first list misses, with the second list")
    parser.add_argument("units", nargs="+", help="unit=test:file,file,...")
    args = parser.parse_args()

    rows = []
    if args.table.exists():
        rows = [line for line in args.table.read_text().splitlines()[1:] if line.strip()]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in rows}
    used = {int(row.split("\t")[0][1:]) for row in rows}
    if args.refused.exists():
        refused = args.refused.read_text().splitlines()
        column = {name: index for index, name in enumerate(refused[0].split("\t"))}
        for line in refused[1:]:
            if line.strip():
                fields = line.split("\t")
                taken.add((fields[column["file"]], fields[column["line"]]))
                used.update(int(number) for number in re.findall(r"drawn as M(\d+)", line))

    pools = {"control": [], "datapath": []}
    for spec in args.units:
        unit, _, rest = spec.partition("=")
        test, _, files = rest.partition(":")
        for name in files.split(","):
            path = pathlib.Path(name)
            fresh = added_lines(path, args.since) if args.since else None
            for number, kind, old, new in candidate_lines(path, args.operators == "second"):
                if (str(path), str(number)) in taken:
                    continue
                if fresh is not None and number not in fresh:
                    continue
                pools[kind].append("\t".join([unit, str(path), str(number), kind, old.strip(), new.strip(), test]))

    print(f"candidates: {len(pools['control'])} control, {len(pools['datapath'])} datapath")
    control_share = (args.count + 1) // 2
    if args.kind:
        control_share = args.count if args.kind == "control" else 0
    picked = shuffled(pools["control"], args.seed, args.work)[:control_share]
    picked += shuffled(pools["datapath"], args.seed, args.work)[:args.count - len(picked)]
    if len(picked) < args.count:
        print(f"only {len(picked)} lines could be drawn")
        return 1

    # Number past every row ever drawn, refused ones too, so that no id names two faults
    first = max(used, default=0) + 1
    new_rows = [f"M{first + index:02d}\t{row}" for index, row in enumerate(picked)]
    args.table.parent.mkdir(parents=True, exist_ok=True)
    args.table.write_text(TABLE_HEADER + "".join(row + "\n" for row in rows + new_rows))
    for row in new_rows:
        print(row.replace("\t", " | "))
    print(f"added {len(new_rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
