#!/usr/bin/env python3
"""Draws mutant lines with shuf and appends them to dv/mutants/mutants.tsv.

Rows already in the table are kept; a later draw only adds rows.
"""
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


def candidates():
    lines = []
    for unit in UNITS:
        for path in sorted(Path("rtl", unit).glob("*.sv")):
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if "`ifndef SYNTHESIS" in text:
                    in_checks = True
                if in_checks:
                    if "`endif" in text:
                        in_checks = False
                    continue
                if SKIP.match(text) or "$" in text:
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
    table = Path("dv/mutants/mutants.tsv")
    existing = table.read_text().splitlines() if table.exists() else [
        "# deliberate test bugs: each row is a one-line fault applied to a copy of the RTL",
        "# to check that the named test catches it; the product never contains them",
        "id\tfile\tline\tunit\tkind\tsuite\told\tnew",
    ]
    taken = {tuple(row.split("\t")[1:3]) for row in existing if not row.startswith(("#", "id\t"))}
    rows = [row for row in candidates() if (row[0], str(row[1])) not in taken]
    per_kind = int(sys.argv[1]) if len(sys.argv) > 1 else 15
    seed = sys.argv[2] if len(sys.argv) > 2 else "20261220"
    drawn = []
    for kind in ("control", "data"):
        drawn += shuffled([row for row in rows if row[4] == kind], seed, per_kind)
    next_id = sum(1 for row in existing if not row.startswith(("#", "id\t"))) + 1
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
