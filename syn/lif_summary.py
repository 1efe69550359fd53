#!/usr/bin/env python3
# =============================================================================
# lif_summary.py : line interface cell and slack summary
# =============================================================================
"""usage: lif_summary.py OUT_DIR UNITS_DIR

Reads the flat statistics, the hierarchical statistics and the two timing
logs written by syn/lif.sh. Exits with status 1 when a section or a figure
is missing or does not parse, and when any slack is negative.
"""

import re
import sys
from pathlib import Path

CLOCKS = ["clk", "rx_lane_clk0", "rx_lane_clk1", "rx_lane_clk2", "rx_lane_clk3", "tx_lane_clk"]
UNITS = [
    "sx_lif_rxq",
    "sx_lif_afifo",
    "sx_lif_lane",
    "sx_lif_lane_srch",
    "sx_lif_dsk",
    "sx_lif_rxm",
    "sx_lif_tx",
    "sx_lif_tx_req",
    "sx_lif_tx_frm",
    "sx_lif_tx_lane",
    "sx_lif_csr",
    "sx_csr_cnt",
    "sx_sync",
    "sx_rst_sync",
    "sx_ram_2p",
]
CELL_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)\s*$")


def fail(message):
    print(f"lif: {message}", file=sys.stderr)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Statistics
# -----------------------------------------------------------------------------
def read_stat(path):
    """Cell types and counts of every module in a Yosys stat report."""
    if not path.is_file():
        fail(f"{path} is missing")
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (\S+) ===", line)
        if header:
            current = modules.setdefault(header.group(1).lstrip("\\"), {})
            continue
        if line.startswith("=== design hierarchy"):
            current = None
            continue
        match = CELL_LINE.match(line)
        if current is not None and match and match.group(3) not in ("cells", "wires", "ports", "submodules"):
            current[match.group(3).lstrip("\\")] = int(match.group(1))
    if not modules:
        fail(f"{path} holds no module")
    return modules


def totals(modules):
    """Leaf cells of each module, submodules included."""
    memo = {}

    def total(name):
        if name not in memo:
            memo[name] = sum(
                count * total(kind) if kind in modules else count
                for kind, count in modules[name].items()
            )
        return memo[name]

    for name in modules:
        total(name)
    return memo


def instances(modules, top):
    """Number of instances of each module below top."""
    found = {}

    def walk(name, factor):
        for kind, count in modules[name].items():
            if kind in modules:
                found[kind] = found.get(kind, 0) + factor * count
                walk(kind, factor * count)

    walk(top, 1)
    return found


def base_name(module):
    return re.split(r"[$(]", module, maxsplit=1)[0]


# -----------------------------------------------------------------------------
# Timing logs
# -----------------------------------------------------------------------------
def read_slacks(path):
    if not path.is_file():
        fail(f"{path} is missing")
    text = path.read_text()
    if "report end" not in text:
        fail(f"{path} has no timing report")
    if "setup_check clean" not in text:
        fail(f"{path}: check_setup found unclocked, unconstrained or looped logic")
    slacks = {}
    worst = None
    instance_count = None
    for line in text.splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "slack" and len(fields) >= 3:
            slacks[fields[1]] = fields[2:]
        elif fields[0] == "worst" and len(fields) == 2:
            worst = float(fields[1])
        elif fields[0] == "instances" and len(fields) == 2:
            instance_count = int(fields[1])
    for name in CLOCKS:
        for label in (name, f"into_{name}"):
            if label not in slacks:
                fail(f"{path}: no slack line for {label}")
            try:
                float(slacks[label][0])
            except ValueError:
                fail(f"{path}: no slack figure for {label}: '{' '.join(slacks[label])}'")
    if worst is None:
        fail(f"{path}: no worst slack")
    return slacks, worst, instance_count


def main():
    out = Path(sys.argv[1])
    units = Path(sys.argv[2])

    flat = read_stat(out / "stat.txt")
    if len(flat) != 1:
        fail("the flat netlist holds more than one module")
    cells = next(iter(flat.values()))
    cell_count = sum(cells.values())
    flops = sum(n for kind, n in cells.items() if kind.startswith(("DFF", "SDF", "DHL", "DLL")))
    macros = sum(n for kind, n in cells.items() if kind.startswith("fake"))
    ties = sum(n for kind, n in cells.items() if kind.startswith("TIE"))
    print(f"cells {cell_count} flops {flops} macros {macros} tie {ties}")

    negative = []
    for title, log in (("mapped", "lif_sta.log"), ("repaired", "lif_repair.log")):
        slacks, worst, instance_count = read_slacks(out / log)
        if instance_count is not None:
            print(f"{title} instances {instance_count}")
        for name in CLOCKS:
            for label in (name, f"into_{name}"):
                print(f"{title} {label:18s} " + " ".join(slacks[label]))
                if float(slacks[label][0]) < 0:
                    negative.append(f"{title} {label} {slacks[label][0]} ps")
        print(f"{title} worst {worst:.1f}")
        if worst < 0:
            negative.append(f"{title} worst {worst:.1f} ps")

    hier = read_stat(units / "stat.txt")
    top = "sx_lif_top"
    if top not in hier:
        fail(f"{units / 'stat.txt'} has no {top}")
    sizes = totals(hier)
    count = instances(hier, top)
    print(f"units total {sizes[top]}")
    for unit in UNITS:
        matched = [name for name in hier if base_name(name) == unit]
        if not matched:
            fail(f"{units / 'stat.txt'} has no module {unit}")
        number = sum(count.get(name, 0) for name in matched)
        each = sorted({sizes[name] for name in matched})
        spread = f"{each[0]}" if len(each) == 1 else f"{each[0]}-{each[-1]}"
        total = sum(count.get(name, 0) * sizes[name] for name in matched)
        print(f"unit {unit:18s} instances {number:3d} cells {spread:>11s} total {total}")

    if negative:
        fail("negative slack: " + ", ".join(negative))

if __name__ == "__main__":
    main()
