#!/usr/bin/env python3
"""Merge coverage data files and report RTL line and branch coverage."""
import re
import sys
from collections import defaultdict

TARGET = 90.0


def points(path):
    """Yield (file, line, column, type, kind, count) for each point in a data file."""
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            key, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            yield fields.get("f"), fields.get("l"), fields.get("n"), fields.get("t"), fields.get("o"), int(count)


def main():
    exclusions_path, data_files = sys.argv[1], sys.argv[2:]
    if not data_files:
        print("coverage: no data files")
        sys.exit(1)
    excluded = {}
    with open(exclusions_path) as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            pattern, reason = text.split(None, 1)
            excluded[pattern] = reason

    hits = defaultdict(int)
    for path in data_files:
        for file, line, column, kind, what, count in points(path):
            if not file or not file.startswith("rtl/"):
                continue
            if any(re.fullmatch(pattern, f"{file}:{line}") for pattern in excluded):
                continue
            hits[(file, line, column, kind, what)] += count

    totals = defaultdict(lambda: [0, 0])
    per_file = defaultdict(lambda: [0, 0])
    for (file, line, column, kind, what), count in hits.items():
        totals[kind][1] += 1
        per_file[(file, kind)][1] += 1
        if count:
            totals[kind][0] += 1
            per_file[(file, kind)][0] += 1

    for (file, kind), (covered, total) in sorted(per_file.items()):
        print(f"{file:40s} {kind:7s} {covered:6d}/{total:<6d} {100.0 * covered / total:6.1f}%")
    status = 0
    for kind in ("line", "branch"):
        covered, total = totals[kind]
        if total == 0:
            print(f"coverage: no {kind} points found")
            status = 1
            continue
        share = 100.0 * covered / total
        verdict = "meets" if share >= TARGET else "misses"
        print(f"coverage {kind}: {covered}/{total} = {share:.1f}% ({verdict} the {TARGET:.0f}% target)")
        if share < TARGET:
            status = 2
    sys.exit(status)


if __name__ == "__main__":
    main()
