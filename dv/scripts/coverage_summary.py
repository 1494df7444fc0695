#!/usr/bin/env python3
"""Totals line and branch points of rtl/ from a Verilator coverage file."""
import re
import sys
from collections import defaultdict

TARGET = 90.0


def main():
    data, exclusions = sys.argv[1], sys.argv[2]
    excluded = []
    try:
        for line in open(exclusions):
            line = line.strip()
            if line and not line.startswith("#"):
                excluded.append(re.compile(line.split("\t")[0]))
    except FileNotFoundError:
        pass
    points = defaultdict(lambda: [0, 0])
    for line in open(data, errors="replace"):
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = dict(re.findall(r"\x01(\w+)\x02([^\x01]*)", body))
        path = fields.get("f", "")
        kind = fields.get("page", "")
        if not path.startswith("rtl/") or not kind.startswith("v_line"):
            continue
        where = f"{path}:{fields.get('l', '')}"
        if any(pattern.search(where) for pattern in excluded):
            continue
        key = (path, fields.get("l", ""), fields.get("n", ""), fields.get("o", ""))
        points[key][0] += 1
        points[key][1] += int(count) > 0
    total = len(points)
    hit = sum(1 for seen, covered in points.values() if covered)
    per_file = defaultdict(lambda: [0, 0])
    for (path, *_), (_, covered) in points.items():
        per_file[path][0] += 1
        per_file[path][1] += bool(covered)
    for path in sorted(per_file):
        count, covered = per_file[path]
        print(f"{path}: {covered}/{count} ({100.0 * covered / count:.1f} %)")
    percent = 100.0 * hit / total if total else 0.0
    verdict = "coverage met" if percent >= TARGET else "coverage below"
    print(f"{verdict}: {hit}/{total} line and branch points of rtl/ ({percent:.1f} %, target {TARGET:.0f} %)")


if __name__ == "__main__":
    main()
