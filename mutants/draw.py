#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines with shuf and append table rows
# =============================================================================
"""Append new rows to mutants/table.tsv. Existing rows are never changed."""

import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("mutants/table.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r">=", ">"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ 1", " + 2"),
    (r" - 1", " - 2"),
    (r"~", ""),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|cnt|count|credit|grant|gnt|hold|mode|pick|free|full|"
    r"empty|done|age|stall|hit|ack|req|en\b|_en_|lock|timer|rst_ni|ok|ready|cnt|state"
)


def candidates(path):
    lines = Path(path).read_text().splitlines()
    out = []
    skip = False
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        if "`ifndef SYNTHESIS" in code:
            skip = True
        if "`endif" in code:
            skip = False
            continue
        if skip or not code.strip():
            continue
        if re.search(r"^\s*(localparam|parameter|typedef|import|module|input|output)", code):
            continue
        if "assert" in code or "$" in code:
            continue
        # Loop headers only change elaboration bounds
        if re.search(r"^\s*for\s*\(", code):
            continue
        for pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                new = re.sub(pattern, replacement, text, count=1)
                kind = "control" if CONTROL.search(code) else "data"
                out.append((number, kind, text, new))
                break
    return out


def shuf(items, seed):
    if not items:
        return []
    joined = "\n".join(items) + "\n"
    source = f"<(yes {seed})"
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source={source}"],
        input=joined, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    units = {}
    for line in Path("mutants/units.tsv").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        unit, count, test, *files = line.split()
        units[unit] = (int(count), test, files)

    seed = sys.argv[1] if len(sys.argv) > 1 else "opd"
    only = set(sys.argv[2:])
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    drawn_units = {row.split("\t")[1] for row in existing}
    next_id = len(existing) + 1
    rows = []

    for unit, (count, test, files) in units.items():
        if unit in drawn_units or (only and unit not in only):
            continue
        pool = {"control": [], "data": []}
        for path in files:
            for number, kind, old, new in candidates(path):
                if (path, str(number)) not in taken:
                    pool[kind].append(f"{path}\t{number}\t{kind}\t{old.strip()}\t{new.strip()}")
        half = (count + 1) // 2
        control = shuf(pool["control"], seed)
        data = shuf(pool["data"], seed)
        # A short class is filled from the other one
        take_control = min(len(control), max(half, count - len(data)))
        picks = control[:take_control] + data[:count - take_control]
        for pick in picks:
            rows.append(f"M{next_id:02d}\t{unit}\t{pick}\t{test}")
            next_id += 1

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as table:
        for row in rows:
            table.write(row + "\n")
    print(f"{len(rows)} rows added")


if __name__ == "__main__":
    main()
