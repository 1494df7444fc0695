#!/usr/bin/env python3
"""Totals line and branch points of rtl/ from a Verilator coverage file."""
import argparse
import re
import sys
from collections import defaultdict

TARGET = 90.0
KINDS = ("line", "branch")


def read_exclusions(name):
    patterns = []
    problems = []
    try:
        lines = open(name).read().splitlines()
    except FileNotFoundError:
        return patterns, problems
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#"):
            continue
        pattern, _, reason = line.partition("\t")
        if not reason.strip():
            problems.append(f"{name}:{number}: exclusion without a reason")
            continue
        patterns.append(re.compile(pattern.strip()))
    return patterns, problems


def percent(covered, count):
    return 100.0 * covered / count if count else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("--uncovered", action="store_true", help="list every point never hit")
    args = parser.parse_args()

    excluded, problems = read_exclusions(args.exclusions)

    # instances of one module share a point, which counts as hit when any instance hit it
    points = defaultdict(int)
    for number, line in enumerate(open(args.data, errors="replace"), 1):
        if not line.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\s*", line)
        if not match:
            problems.append(f"{args.data}:{number}: unparsed coverage line")
            continue
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", match.group(1)))
        path = fields.get("f", "")
        kind = fields.get("page", "").split("/")[0].removeprefix("v_")
        if not path.startswith("rtl/") or kind not in KINDS:
            continue
        where = f"{path}:{fields.get('l', '')}"
        if any(pattern.search(where) for pattern in excluded):
            continue
        key = (path, kind, int(fields.get("l", 0)), fields.get("o", ""), fields.get("n", ""))
        points[key] = max(points[key], int(match.group(2)))

    per_file = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    totals = {kind: [0, 0] for kind in KINDS}
    for (path, kind, *_), count in points.items():
        for tally in (per_file[path][kind], totals[kind]):
            tally[0] += 1
            tally[1] += count > 0

    print(f"{'file':44} {'lines':>16} {'branches':>16}")
    for path in sorted(per_file):
        cells = []
        for kind in KINDS:
            count, covered = per_file[path][kind]
            cells.append(f"{covered}/{count} {percent(covered, count):5.1f} %" if count else "-")
        print(f"{path:44} {cells[0]:>16} {cells[1]:>16}")

    if args.uncovered:
        for path, kind, line, kind_detail, _ in sorted(key for key, count in points.items() if count == 0):
            print(f"uncovered {path}:{line} {kind} {kind_detail}")

    for problem in problems:
        print(f"error: {problem}")
    met = not problems
    for kind in KINDS:
        count, covered = totals[kind]
        met = met and count > 0 and percent(covered, count) >= TARGET
        print(f"{kind} points of rtl/: {covered}/{count} ({percent(covered, count):.1f} %, target {TARGET:.0f} %)")
    print("coverage met" if met else "coverage below target")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
