#!/usr/bin/env python3
# =============================================================================
# sta_top_summary.py : cells and worst slack of the linked design
# =============================================================================
"""usage: syn/sta_top_summary.py SYN_DIR OUT_DIR UNIT ..."""

import os
import pathlib
import re
import sys


class ReportError(Exception):
    pass


def read_cells(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    cells = None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[-1] == "cells" and fields[0].isdigit():
            cells = int(fields[0])
    if cells is None:
        raise ReportError(f"no cell count in {path}")
    return cells


def read_sta(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = path.read_text().splitlines()
    sections = [line.split()[1] for line in lines if line.startswith("section ")]
    if sections != ["design", "units", "end"]:
        raise ReportError(f"{path.name}: sections {sections}, expected design, units, end")

    design = None
    units = {}
    current = None
    for line in lines:
        fields = line.split()
        if line.startswith("design "):
            try:
                design = float(fields[1])
            except (IndexError, ValueError):
                raise ReportError(f"{path.name}: line does not parse: '{line}'") from None
        elif line.startswith("unit "):
            if len(fields) != 3:
                raise ReportError(f"{path.name}: line does not parse: '{line}'")
            current = fields[1]
            units[current] = {"ref": fields[2], "slack": None}
        elif current and re.match(r"^\S+ \(.*\)\s+\S+ \(.*\)\s+-?[\d.]+$", line.strip()):
            start, end, slack = re.match(r"^(\S+) \(.*?\)\s+(\S+) \(.*?\)\s+(-?[\d.]+)$",
                                         line.strip()).groups()
            units[current].update(slack=float(slack), start=start, end=end)
            current = None
        elif current and re.match(r"^\S+ \(.*\)\s+\S+\s+\(.*\)\s+-?[\d.]+$", line.strip()):
            raise ReportError(f"{path.name}: line does not parse: '{line}'")
    if design is None:
        raise ReportError(f"{path.name}: no design slack")
    for name, unit in units.items():
        if unit["slack"] is None:
            raise ReportError(f"{path.name}: no path to {name}")
    return design, units


def main():
    stat = os.environ.get("SX_STAT", "stat.txt")
    syn = pathlib.Path(sys.argv[1])
    out = pathlib.Path(sys.argv[2])
    names = sys.argv[3:]
    try:
        cells = {name: read_cells(syn / name / stat) for name in names}
        top_cells = read_cells(out / "top_stat.txt")
        design, units = read_sta(out / "sta.log")
        refs = sorted(unit["ref"] for unit in units.values())
        if refs != sorted(names):
            raise ReportError(f"linked units {refs}, expected {sorted(names)}")
    except ReportError as error:
        print(f"sta_top: {error}", file=sys.stderr)
        return 1

    lines = [f"{'instance':<14}{'unit':<11}{'cells':>10}{'worst slack (ps)':>18}  start point",
             "-" * 80]
    for name, unit in sorted(units.items(), key=lambda item: item[1]["slack"]):
        lines.append(f"{name:<14}{unit['ref']:<11}{cells[unit['ref']]:>10}"
                     f"{unit['slack']:>18.1f}  {unit['start']}")
    total = sum(cells.values()) + top_cells
    lines.append(f"{'top glue':<25}{top_cells:>10}")
    lines.append(f"{'total':<25}{total:>10}")
    netlists = "after unit repair_design" if "repair" in stat else "as mapped"
    lines.append(f"design worst slack {design:.1f} ps at 1,875 ps, slow corner, data pins, "
                 f"unit netlists {netlists}")
    text = "\n".join(lines)
    print(text)
    (out / "summary.txt").write_text(text + "\n")

    negative = [f"{name} {unit['slack']:.1f} ps" for name, unit in units.items()
                if unit["slack"] < 0]
    if design < 0:
        negative.insert(0, f"design {design:.1f} ps")
    if negative:
        print(f"sta_top: negative slack: {', '.join(negative)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
