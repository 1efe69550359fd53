#!/usr/bin/env python3
# =============================================================================
# check.py : layout sign-off table from the flow reports
# =============================================================================
"""usage: syn/pnr/check.py UNIT ...   (lif stands for the line interface units)

Fails when a report is missing, a line does not parse, a net is unrouted,
the router left a violation, or a slack is negative at WC or BC.
"""

import json
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def stage_dirs(unit):
    work = ROOT / "build" / "pnr" / unit
    return {
        "work": work,
        "logs": work / "logs" / "asap7" / unit / "base",
        "reports": work / "reports" / "asap7" / unit / "base",
    }


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path.relative_to(ROOT)}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name} does not parse: {error}") from None


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path.name} has no {key}")
    return metrics[key]


# -----------------------------------------------------------------------------
# Corner slacks and routed nets
# -----------------------------------------------------------------------------
def read_corners(path):
    slacks = {}
    counts = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] in CORNERS and fields[1] in CHECKS:
            try:
                slacks[(fields[0], fields[1])] = float(fields[2])
            except ValueError:
                raise ReportError(f"{path.name}: no slack in '{line}'") from None
        elif len(fields) == 2 and fields[0] in ("nets", "routed") and fields[1].isdigit():
            counts[fields[0]] = int(fields[1])
        else:
            raise ReportError(f"{path.name}: line does not parse: '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path.name}: no {corner} {check} slack")
    for key in ("nets", "routed"):
        if key not in counts:
            raise ReportError(f"{path.name}: no {key} count")
    return slacks, counts


# -----------------------------------------------------------------------------
# Run time and memory
# -----------------------------------------------------------------------------
def read_usage(path):
    text = read_text(path)
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    status = re.search(r"Exit status: (\d+)", text)
    if not wall or not memory:
        raise ReportError(f"{path.name}: no wall time or memory line")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(memory.group(1)) / 1e6, int(status.group(1)) if status else 0


def check_unit(unit):
    dirs = stage_dirs(unit)
    seconds, memory_gb, status = read_usage(dirs["work"] / "time.txt")
    if status != 0:
        raise ReportError(f"flow exit status {status} (see build/pnr/{unit}/flow.log)")

    route_json = dirs["logs"] / "5_2_route.json"
    final_json = dirs["logs"] / "6_report.json"
    route = read_metrics(route_json)
    final = read_metrics(final_json)
    drc = metric(route, "detailedroute__route__drc_errors", route_json)
    cells = metric(final, "finish__design__instance__count__stdcell", final_json)
    macros = metric(final, "finish__design__instance__count__macros", final_json)
    area = metric(final, "finish__design__instance__area", final_json)
    utilization = metric(final, "finish__design__instance__utilization", final_json)
    slacks, counts = read_corners(dirs["reports"] / "6_corners.rpt")

    failures = []
    if counts["routed"] != counts["nets"]:
        failures.append(f"{counts['nets'] - counts['routed']} unrouted nets")
    if drc != 0:
        failures.append(f"{drc} router violations")
    for (corner, check), slack in slacks.items():
        if slack < 0:
            failures.append(f"{corner} {check} slack {slack:.1f} ps")

    row = {
        "unit": unit,
        "cells": cells,
        "macros": macros,
        "area": area,
        "utilization": utilization * 100,
        "slacks": slacks,
        "nets": counts["nets"],
        "routed": counts["routed"],
        "drc": drc,
        "minutes": seconds / 60,
        "memory": memory_gb,
    }
    return row, failures


def expand(names):
    units = []
    for name in names:
        if name != "lif":
            units.append(name)
            continue
        listing = read_text(ROOT / "syn" / "pnr" / "units.mk")
        found = re.search(r"^SX_LIF_UNITS\s*:=\s*(.+)$", listing, re.MULTILINE)
        if not found:
            raise ReportError("units.mk has no SX_LIF_UNITS")
        units.extend(found.group(1).split())
    return units


def main(names):
    try:
        units = expand(names)
    except ReportError as error:
        print(f"check: {error}", file=sys.stderr)
        return 1
    if not units:
        print("check: no unit given", file=sys.stderr)
        return 1

    header = (f"{'unit':<14}{'cells':>9}{'macros':>7}{'area um2':>11}{'util %':>8}"
              f"{'WC setup':>10}{'WC hold':>9}{'BC setup':>10}{'BC hold':>9}"
              f"{'nets':>8}{'routed':>8}{'DRC':>5}{'min':>6}{'GB':>6}  result")
    lines = [header]
    failed = 0
    for unit in units:
        try:
            row, failures = check_unit(unit)
        except ReportError as error:
            lines.append(f"{unit:<14}FAIL: {error}")
            (ROOT / "build" / "pnr" / unit).mkdir(parents=True, exist_ok=True)
            (ROOT / "build" / "pnr" / unit / "check.txt").write_text(header + "\n" + lines[-1] + "\n")
            failed += 1
            continue
        slacks = row["slacks"]
        result = "pass" if not failures else "FAIL: " + ", ".join(failures)
        failed += bool(failures)
        lines.append(
            f"{unit:<14}{row['cells']:>9}{row['macros']:>7}{row['area']:>11.1f}"
            f"{row['utilization']:>8.1f}"
            f"{slacks[('WC', 'setup')]:>10.1f}{slacks[('WC', 'hold')]:>9.1f}"
            f"{slacks[('BC', 'setup')]:>10.1f}{slacks[('BC', 'hold')]:>9.1f}"
            f"{row['nets']:>8}{row['routed']:>8}{row['drc']:>5}"
            f"{row['minutes']:>6.1f}{row['memory']:>6.1f}  {result}")
        (ROOT / "build" / "pnr" / unit / "check.txt").write_text(header + "\n" + lines[-1] + "\n")

    text = "\n".join(lines)
    print(text)
    summary = ROOT / "build" / "pnr" / "summary.txt"
    summary.parent.mkdir(parents=True, exist_ok=True)
    summary.write_text(text + "\n")
    if failed:
        print(f"pnr: {failed} of {len(units)} units failed", file=sys.stderr)
        return 1
    print(f"pnr: {len(units)} units passed")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
