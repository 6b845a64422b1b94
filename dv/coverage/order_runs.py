#!/usr/bin/env python3
"""Order top-level runs (TEST-SEED) by the seconds each took last, longest first."""
import os
import sys

seconds_path, runs = sys.argv[1], sys.argv[2:]
seconds = {}
if os.path.exists(seconds_path):
    with open(seconds_path) as handle:
        for text in handle:
            if text.strip() and not text.startswith("#"):
                name, value = text.split()
                seconds[name] = float(value)


def last(run):
    test, seed = run.rsplit("-", 1)
    # A run not timed yet may be long, so it starts first
    return seconds.get(f"top_{test}_{seed}", float("inf"))


print(" ".join(sorted(runs, key=last, reverse=True)))
