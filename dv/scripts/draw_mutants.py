#!/usr/bin/env python3
"""Draws mutant lines with shuf and appends them to dv/mutants/mutants.tsv.

Rows already in the table are kept; a later draw only adds rows.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

UNITS = ["fe", "snap", "acq", "cgen", "corr", "trk", "fsync", "ldpc", "msg", "time", "host"]
SUITE = {"fe": "fe", "snap": "snap", "acq": "acq", "cgen": "cgen", "corr": "corr", "trk": "trk",
         "fsync": "fsync", "ldpc": "ldpc", "msg": "msg", "time": "time", "host": "host"}

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"==", "!="),
    (r"!=", "=="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!\(", "("),
    (r"~", ""),
]
CONTROL = re.compile(r"valid|ready|state|busy|full|empty|count|enable|done|start|stop|last|"
                     r"pending|arm|lock|halt|drop|grant|sel|mode|ptr|index", re.I)
SKIP = re.compile(r"^\s*(//|localparam|parameter|typedef|input|output|logic|import|module|"
                  r"assert|assume|cover|a_\w+\s*:|else \$error|`)")


def candidates(units):
    lines = []
    for unit in units:
        for path in sorted(Path("rtl", unit).glob("*.sv")):
            in_checks = False
            source = path.read_text().splitlines()
            # a row is found again by its text when the line moves, so that text must be unique
            counts = {}
            for text in source:
                counts[text.strip()] = counts.get(text.strip(), 0) + 1
            repeated = {text for text, count in counts.items() if count > 1}
            for number, text in enumerate(source, 1):
                if "`ifndef SYNTHESIS" in text:
                    in_checks = True
                if in_checks:
                    if "`endif" in text:
                        in_checks = False
                    continue
                if SKIP.match(text) or "$" in text or text.strip() in repeated:
                    continue
                if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(text) else "data"
                    lines.append((str(path), number, text, unit, kind))
    return lines


def shuffled(rows, seed, count):
    keys = "\n".join(f"{path}:{number}" for path, number, *_ in rows) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1000000"],
                            capture_output=True, check=True).stdout
    Path("build").mkdir(exist_ok=True)
    Path("build/shuf_source").write_bytes(source)
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source=build/shuf_source"],
                            input=keys, capture_output=True, text=True, check=True).stdout.split()
    index = {f"{path}:{number}": row for row in rows for path, number in [row[:2]]}
    return [index[key] for key in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("per_kind", nargs="?", type=int, default=15)
    parser.add_argument("seed", nargs="?", default="20261220")
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--kinds", default="control,data")
    args = parser.parse_args()
    table = Path("dv/mutants/mutants.tsv")
    existing = table.read_text().splitlines() if table.exists() else [
        "# deliberate test bugs: each row is a one-line fault applied to a copy of the RTL",
        "# to check that the named test catches it; the product never contains them",
        "id\tfile\tline\tunit\tkind\tsuite\told\tnew",
    ]
    rows = [row.split("\t") for row in existing if not row.startswith(("#", "id\t"))]
    taken = {tuple(row[1:3]) for row in rows}
    drawn_before = {(row[1], row[6]) for row in rows}
    units = args.units.split(",")
    lines = [row for row in candidates(units)
             if (row[0], str(row[1])) not in taken and (row[0], row[2].strip()) not in drawn_before]
    drawn = []
    for kind in args.kinds.split(","):
        drawn += shuffled([row for row in lines if row[4] == kind], args.seed, args.per_kind)
    # ids keep counting past rows that have left the table
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    for path, number, text, unit, kind in drawn:
        for pattern, replacement in OPERATORS:
            if re.search(pattern, text):
                new = re.sub(pattern, replacement, text, count=1)
                break
        existing.append(f"M{next_id:02d}\t{path}\t{number}\t{unit}\t{kind}\t{SUITE[unit]}\t"
                        f"{text.strip()}\t{new.strip()}")
        next_id += 1
    table.write_text("\n".join(existing) + "\n")


if __name__ == "__main__":
    main()
