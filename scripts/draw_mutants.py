#!/usr/bin/env python3
"""Mutant row drawing."""
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
UNITS = ["sync", "cfo", "fft", "chest", "sqrd", "trk", "det", "ctl"]
CONTROL = re.compile(r"\b(state|valid|ready|busy|drop|credit|arm|lock|last|first|cnt|count|en|req|ack|done|full|empty|start|pend\w*)\w*\b", re.I)

# Try the operators in this order. "<=" is left out because it is also the assignment.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"(?<![<>=!])<(?![<=])", ">="),
    (r"(?<![<>=-])>(?![>=])", "<="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![+])\+(?![+:=])", "-"),
    (r"(?<![-])-(?![-:>=])", "+"),
    (r">>>", ">>"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"if \(!", "if ("),
    (r"if \((?!!)", "if (!"),
    (r"~", ""),
]


def masked(text):
    """Blank out bit selects and ranges, so operators inside them are never mutated."""
    out = []
    depth = 0
    for char in text:
        if char == "[":
            depth += 1
        out.append("#" if depth else char)
        if char == "]" and depth:
            depth -= 1
    return "".join(out)


def candidates(unit):
    lines = []
    folder = f"rtl/{unit}"
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv"):
            continue
        path = f"{folder}/{name}"
        in_assert = False
        for number, text in enumerate(open(path), 1):
            code = text.split("//")[0].strip()
            if code.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                if code.startswith("`endif"):
                    in_assert = False
                continue
            if not code or code.startswith(("logic", "input", "output", "localparam", "parameter", "typedef", "module", "import", ".")):
                continue
            if code.startswith(("function", "for ", "for(", "end")) and "if (" not in code:
                continue
            if any(re.search(pattern, masked(code)) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                lines.append(f"{kind}\t{path}\t{number}")
    return lines


def mutate(text):
    hidden = masked(text)
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, hidden)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def main():
    """Usage: draw_mutants.py COUNT [--kind KIND] [UNIT ...]

    Run it once. Later draws only append rows, so the rows already in the table keep their
    numbers."""
    # read the arguments
    count = int(sys.argv[1])
    args = sys.argv[2:]
    kinds = ("control", "data")
    if args[:1] == ["--kind"]:
        kinds = (args[1],)
        args = args[2:]
    units = args or UNITS

    # collect the candidate lines
    pool = {"control": [], "data": []}
    for unit in units:
        for row in candidates(unit):
            pool[row.split("\t")[0]].append(row)

    # read the rows already drawn
    existing = set()
    next_id = 1
    if os.path.exists(TABLE):
        for row in open(TABLE).read().splitlines()[1:]:
            fields = row.split("\t")
            existing.add((fields[2], fields[3]))
            next_id = max(next_id, int(fields[0]) + 1)
    else:
        with open(TABLE, "w") as table:
            table.write("id\tunit\tfile\tline\tclass\told\tnew\ttest\n")

    # draw new rows per class and mutate their lines
    rows = []
    for kind in kinds:
        picks = subprocess.run(["shuf", "-n", str(count // len(kinds))], input="\n".join(pool[kind]),
                               capture_output=True, text=True, check=True).stdout.splitlines()
        for pick in picks:
            _, path, number = pick.split("\t")
            if (path, number) in existing:
                continue
            old = open(path).read().splitlines()[int(number) - 1]
            new = mutate(old)
            if new is None:
                continue
            unit = path.split("/")[1]
            rows.append([str(next_id), unit, path, number, kind, old.strip(), new.strip(), "-"])
            next_id += 1

    # append the rows to the table
    with open(TABLE, "a") as table:
        for row in rows:
            table.write("\t".join(row) + "\n")
            print("drew", row[0], row[2] + ":" + row[3], row[4])


if __name__ == "__main__":
    main()
