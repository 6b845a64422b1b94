#!/usr/bin/env python3
"""Result row of one routed unit, and the table of all units."""

import json
import re
import sys
from pathlib import Path

SLACKS = ("wc_setup", "wc_hold", "bc_setup", "bc_hold")


def read_status(path, failures, step):
    """Exit status of a step, or a failure when the step left none."""
    if not path.is_file():
        failures.append(f"{step}: did not run")
        return None
    text = path.read_text().strip()
    if not text.isdigit():
        failures.append(f"{step}: {text}")
        return None
    if int(text) != 0:
        failures.append(f"{step}: exit {text}")
    return int(text)


def read_json(path, failures, what):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        failures.append(f"{what}: {error}")
        return {}


def metric(data, key, failures, what):
    value = data.get(key)
    if not isinstance(value, (int, float)):
        failures.append(f"{what}: no figure {key}")
        return None
    return value


def make_row(unit, folder):
    folder = Path(folder)
    failures = []
    row = {"unit": unit}

    # Read the synthesis figures
    read_status(folder / "synth/status", failures, "synthesis")
    log = folder / "synth/synth.log"
    found = re.search(r"FLOW-040\] (\d+) cells, (\d+) of them registers",
                      log.read_text() if log.is_file() else "")
    if found:
        row["synth_cells"] = int(found.group(1))
        row["registers"] = int(found.group(2))
    else:
        failures.append("synthesis: no cell count")

    # Read the layout figures
    read_status(folder / "flow.status", failures, "layout flow")
    logs = folder / "flow/logs/asap7" / unit / "base"
    finish = read_json(logs / "6_report.json", failures, "finish report")
    route = read_json(logs / "5_2_route.json", failures, "route report")
    stdcells = metric(finish, "finish__design__instance__count__stdcell", failures, "finish report")
    taps = metric(finish, "finish__design__instance__count__class:tap_cell", failures, "finish report")
    if stdcells is not None and taps is not None:
        row["cells"] = stdcells - taps
    row["macros"] = metric(finish, "finish__design__instance__count__macros", failures, "finish report")
    cell_area = metric(finish, "finish__design__instance__area__stdcell", failures, "finish report")
    macro_area = metric(finish, "finish__design__instance__area__macros", failures, "finish report")
    if cell_area is not None and macro_area is not None:
        row["area"] = round(cell_area + macro_area, 1)
    row["die_area"] = metric(finish, "finish__design__die__area", failures, "finish report")
    row["drc"] = metric(route, "detailedroute__route__drc_errors", failures, "route report")
    if row["drc"]:
        failures.append(f"routing: {row['drc']} DRC violations")

    # Read the corner figures
    read_status(folder / "report.status", failures, "corner report")
    figures = {}
    path = folder / "figures.txt"
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2:
                figures[words[0]] = words[1]
    for name in SLACKS + ("unrouted",):
        try:
            row[name] = float(figures[name]) if name in SLACKS else int(figures[name])
        except (KeyError, ValueError):
            row[name] = None
            failures.append(f"corner report: no figure {name}")
    for name in SLACKS:
        if row[name] is not None and row[name] < 0:
            failures.append(f"timing: {name} slack {row[name]} ps")
    if row["unrouted"]:
        failures.append(f"routing: {row['unrouted']} unrouted nets")

    # Read the equivalence verdict
    status = read_status(folder / "eq.status", failures, "equivalence")
    row["equivalence"] = {None: "not run", 0: "equal", 1: "differ", 2: "no answer"}.get(status, f"exit {status}")

    row["failures"] = failures
    row["pass"] = not failures
    return row


def text(value):
    return "-" if value is None else str(value)


def print_table(paths):
    columns = ("unit", "synth_cells", "cells", "macros", "area") + SLACKS + ("drc", "unrouted", "equivalence")
    rows = []
    failed = 0
    for path in paths:
        path = Path(path)
        try:
            row = json.loads(path.read_text())
        except (OSError, ValueError):
            row = {"unit": path.parent.name, "failures": ["no result row"], "pass": False}
        rows.append(row)
        failed += not row.get("pass")
    table = [columns] + [tuple(text(row.get(name)) for name in columns) for row in rows]
    widths = [max(len(line[i]) for line in table) for i in range(len(columns))]
    for line in table:
        print("  ".join(cell.rjust(width) for cell, width in zip(line, widths)))
    for row in rows:
        for failure in row.get("failures", []):
            print(f"FAIL {row['unit']}: {failure}")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 1 if failed or not rows else 0


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "row":
        print(json.dumps(make_row(sys.argv[2], sys.argv[3]), indent=1))
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "table":
        return print_table(sys.argv[2:])
    print("usage: pnr_table.py row UNIT FOLDER | table ROW.json..", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
