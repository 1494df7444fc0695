#!/usr/bin/env python3
"""Totals line and branch points of rtl/ and reports the cover points from a Verilator coverage file."""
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


def read_cover_points(name):
    names = []
    module = ""
    for line in open(name):
        match = re.match(r"\s*module\s+(\w+)", line)
        if match:
            module = match.group(1)
        match = re.match(r"\s*(\w+)\s*:\s*cover\s+property\b", line)
        if match:
            names.append((module, match.group(1)))
    return names


def percent(covered, count):
    return 100.0 * covered / count if count else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("exclusions")
    parser.add_argument("cover_points", help="file of the test plan's cover properties")
    parser.add_argument("--uncovered", action="store_true", help="list every point never hit")
    args = parser.parse_args()

    excluded, problems = read_exclusions(args.exclusions)

    # instances of one module share a point, which counts as hit when any instance hit it
    points = defaultdict(int)
    covers = {}
    for number, line in enumerate(open(args.data, errors="replace"), 1):
        if not line.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\s*", line)
        if not match:
            problems.append(f"{args.data}:{number}: unparsed coverage line")
            continue
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", match.group(1)))
        path = fields.get("f", "")
        page = fields.get("page", "")
        kind = page.split("/")[0].removeprefix("v_")
        # a cover property counts as hit when any instance of its module hit it
        if kind == "user":
            key = (page.partition("/")[2], fields.get("o", ""))
            covers[key] = max(covers.get(key, 0), int(match.group(2)))
            continue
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

    # verdicts, counted by the caller against the list of known failures
    for module, label in read_cover_points(args.cover_points):
        if (module, label) not in covers:
            print(f"FAIL cover/{label}: not in the coverage data ({module} not built)")
        elif covers[(module, label)] == 0:
            print(f"FAIL cover/{label}: missed")
        else:
            print(f"PASS cover/{label}: hit {covers[(module, label)]} times")
    if problems:
        for problem in problems:
            print(f"error: {problem}")
        print("FAIL coverage/exclusions: see the errors above")
    for kind in KINDS:
        count, covered = totals[kind]
        figure = f"{covered}/{count} {kind} points of rtl/ ({percent(covered, count):.1f} %, target {TARGET:.0f} %)"
        verdict = "PASS" if count > 0 and percent(covered, count) >= TARGET else "FAIL"
        print(f"{verdict} coverage/{kind}: {figure}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
