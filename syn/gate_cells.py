#!/usr/bin/env python3
# =============================================================================
# gate_cells.py : cell types of a linked netlist
# =============================================================================
import collections
import re
import sys

MODULE = re.compile(r"^module\s+([\w$]+)")
INSTANCE = re.compile(r"^\s*(\\?\S+)\s+(\\?\S+)\s*\($")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "parameter"}


def kind_of(name, defined, macros):
    if name in defined:
        return "module"
    if name in macros:
        return "macro"
    if name.endswith("_ASAP7_75t_R"):
        return "cell"
    return "unknown"


def main():
    split = sys.argv.index("--macros")
    paths, macros = sys.argv[1:split], set(sys.argv[split + 1:])
    defined = set()
    used = collections.Counter()
    behavioural = collections.Counter()
    module = None

    for path in paths:
        netlist = open(path)
        for line in netlist:
            match = MODULE.match(line)
            if match:
                module = match.group(1)
                defined.add(module)
                continue
            word = line.split(None, 1)[0] if line.strip() else ""
            if word in ("always", "initial", "reg") or "always @" in line:
                behavioural[module] += 1
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                used[match.group(1)] += 1

    for name, count in sorted(used.items()):
        print(f"{kind_of(name, defined, macros)} {name} {count}")
    for name, count in sorted(behavioural.items()):
        print(f"behavioural {name} {count}")
    unknown = any(kind_of(name, defined, macros) == "unknown" for name in used)
    if unknown or behavioural:
        sys.exit(1)


if __name__ == "__main__":
    main()
