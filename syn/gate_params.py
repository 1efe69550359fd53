#!/usr/bin/env python3
# =============================================================================
# gate_params.py : unit instance parameters against unit defaults
# =============================================================================
import re
import sys

INSTANCE = re.compile(r"^\s*(sx_\w+) #\((.*?)\n\s*\)\s*(\S+)\s*\(", re.S | re.M)
PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")


def instances(path):
    text = open(path).read()
    found = []
    for module, body, name in INSTANCE.findall(text):
        found.append((module, name, dict(PARAM.findall(body))))
    return found


def main():
    out, units = sys.argv[1], sys.argv[2:]
    top = instances(f"{out}/instances.v")
    failures = 0
    seen = set()

    for module, name, params in top:
        if module not in units:
            continue
        seen.add(module)
        defaults = [p for m, _, p in instances(f"{out}/default_{module}.out.v") if m == module]
        if len(defaults) != 1:
            print(f"gate_params: no default parameter list for {module}")
            failures += 1
            continue
        if params != defaults[0]:
            keys = sorted(set(params) | set(defaults[0]))
            diff = [k for k in keys if params.get(k) != defaults[0].get(k)]
            print(f"gate_params: {name} ({module}) differs from the defaults in {', '.join(diff)}")
            failures += 1
        else:
            print(f"gate_params: {name} ({module}) uses the defaults, {len(params)} values")

    for unit in units:
        if unit not in seen:
            print(f"gate_params: no instance of {unit} in sx_top")
            failures += 1
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
