#!/usr/bin/env python3
"""Sum the cover point tallies of the top-level runs and check every plan point."""
import re
import sys
from collections import OrderedDict, defaultdict

POINT = re.compile(r"^cover point (\S+) (\d+)$")
END = re.compile(r"^cover points: (\d+) named$")


def read_list(path):
    points = OrderedDict()
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            name, row = text.split()
            points[name] = row
    return points


def main():
    list_path, logs = sys.argv[1], sys.argv[2:]
    points = read_list(list_path)
    if not logs:
        print("cover points: no run logs")
        sys.exit(1)
    counts = defaultdict(int)
    reached_by = defaultdict(list)
    status = 0
    for log in logs:
        parts = log.split("/")
        run = parts[-2] if parts[-1] == "log.txt" else "/".join(parts[-2:]).replace(".log", "")
        found = {}
        named = None
        with open(log, encoding="latin-1") as handle:
            for text in handle:
                match = POINT.match(text.rstrip("\n"))
                if match:
                    found[match.group(1)] = int(match.group(2))
                    continue
                match = END.match(text.rstrip("\n"))
                if match:
                    named = int(match.group(1))
        if named is None or named != len(found):
            print(f"cover points: {log} holds no complete tally")
            status = 1
            continue
        for name, count in found.items():
            if name not in points:
                print(f"cover points: {run} counts {name}, which the list does not name")
                status = 1
                continue
            counts[name] += count
            if count:
                reached_by[name].append(run)

    missed = 0
    row = None
    for name, label in points.items():
        if label != row:
            print(f"-- {label}")
            row = label
        runs = reached_by[name]
        shown = ", ".join(runs[:3]) + (f" and {len(runs) - 3} more" if len(runs) > 3 else "")
        print(f"{name:36s} {counts[name]:12d}  {shown}")
        if counts[name] == 0:
            print(f"cover points: {name} was not reached")
            missed += 1
    reached = len(points) - missed
    print(f"cover points: {reached} of {len(points)} reached over {len(logs)} runs")
    if missed:
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
