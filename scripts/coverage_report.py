#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL coverage figures and cover points
# =============================================================================

import argparse
import collections
import re
import sys

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
LIF_LINE_GOAL = 90.0
LIF_BRANCH_GOAL = 90.0
LIF_FILES = re.compile(r"^rtl/sx_lif_\w+\.v$")

# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------


def read_points(path):
    """Coverage points of a Verilator data file, summed over the hierarchy."""
    points = collections.Counter()
    spans = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                raise SystemExit(f"coverage: unparsed line {number} of {path}")
            fields = {}
            for item in match[1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            name = fields.get("f", "")
            rtl = re.search(r"(?:^|/)(rtl/(?:include/)?[^/]+\.vh?)$", name)
            kind = fields.get("t", "")
            if kind == "user":
                key = ("user", fields.get("f", ""), fields.get("o", ""), 0, "")
            elif rtl and kind in ("line", "branch"):
                key = (kind, rtl[1], fields.get("o", ""), int(fields.get("l", 0)),
                       fields.get("n", ""))
            else:
                continue
            points[key] += int(match[2])
            spans[key] = fields.get("S", fields.get("l", ""))
    return points, spans


def span_lines(span, first):
    lines = set()
    for part in filter(None, span.split(",")):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {first}


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------


def read_exclusions(path):
    """Lines of the form 'rtl/FILE.v:LINE KIND reason', KIND line, branch or all."""
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(rtl/\S+\.vh?):(\d+)\s+(line|branch|all)\s+(\S.*)$", text)
            if not match:
                raise SystemExit(f"coverage: unparsed line {number} of {path}: {text}")
            exclusions.append((match[1], int(match[2]), match[3], match[4]))
    return exclusions


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--merged-all", required=True)
    parser.add_argument("--late", default="")
    parser.add_argument("--tests", required=True)
    parser.add_argument("--runs", type=int, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--checker", required=True)
    parser.add_argument("--seconds", type=int, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--lif-merged")
    parser.add_argument("--lif-tests", required=True)
    parser.add_argument("--lif-runs", type=int, required=True)
    parser.add_argument("--lif-exclusions", required=True)
    parser.add_argument("--lif-checker", required=True)
    args = parser.parse_args()

    out = []
    failures = []

    # Tests
    results = []
    with open(args.tests) as handle:
        for text in handle.read().splitlines():
            test, rc, seconds = text.split("\t")
            results.append((test, int(rc), int(seconds)))
    late = set(args.late.split())
    out.append("Tests and builds                    result        seconds")
    for test, rc, seconds in results:
        note = "  (outside make test)" if test in late else ""
        out.append(f"  {test:<32} {'passed' if rc == 0 else f'FAILED ({rc})':<12} "
                   f"{seconds:>6}{note}")
        # A failing late test only loses its data, which the cover points show
        if rc != 0 and test not in late:
            failures.append(f"{test} failed")
    out.append(f"  {args.runs} simulation runs of passing tests merged")
    out.append("")

    points, spans = read_points(args.merged)
    exclusions = read_exclusions(args.exclusions)

    # Exclusions, each of which must match at least one point
    excluded = set()
    out.append("Exclusions")
    if not exclusions:
        out.append("  none")
    for name, line, kind, reason in exclusions:
        matched = [key for key in points
                   if key[0] in ("line", "branch") and key[1] == name and key[3] == line
                   and (kind == "all" or key[0] == kind)]
        if not matched:
            failures.append(f"exclusion {name}:{line} {kind} matches no point")
        excluded.update(matched)
        out.append(f"  {name}:{line} {kind} ({len(matched)} points): {reason}")
    out.append("")

    # Line figure: a line counts as covered when every block on it ran
    line_state = {}
    for key, count in points.items():
        if key[0] != "line" or key in excluded:
            continue
        for number in span_lines(spans[key], key[3]):
            where = (key[1], number)
            line_state[where] = line_state.get(where, True) and count > 0
    branches = {key: count for key, count in points.items()
                if key[0] == "branch" and key not in excluded}

    files = sorted({where[0] for where in line_state} | {key[1] for key in branches})
    if not files:
        failures.append("no RTL coverage points in the data")
    out.append("Per file                         lines            branches")
    total = collections.Counter()
    for name in files:
        lines = [hit for where, hit in line_state.items() if where[0] == name]
        taken = [count > 0 for key, count in branches.items() if key[1] == name]
        total["lines"] += len(lines)
        total["lines_hit"] += sum(lines)
        total["branches"] += len(taken)
        total["branches_hit"] += sum(taken)
        out.append(f"  {name:<28} {sum(lines):>5} / {len(lines):<5}    "
                   f"{sum(taken):>5} / {len(taken):<5}")
    out.append("")

    line_pct = 100.0 * total["lines_hit"] / max(total["lines"], 1)
    branch_pct = 100.0 * total["branches_hit"] / max(total["branches"], 1)
    out.append(f"Line coverage    {line_pct:6.2f} %  ({total['lines_hit']} of {total['lines']} "
               f"lines, goal {LINE_GOAL:.0f} %)")
    out.append(f"Branch coverage  {branch_pct:6.2f} %  ({total['branches_hit']} of "
               f"{total['branches']} branches, goal {BRANCH_GOAL:.0f} %)")
    if line_pct < LINE_GOAL:
        failures.append(f"line coverage {line_pct:.2f} % below {LINE_GOAL:.0f} %")
    if branch_pct < BRANCH_GOAL:
        failures.append(f"branch coverage {branch_pct:.2f} % below {BRANCH_GOAL:.0f} %")
    out.append("")

    # Cover points, named in the checker file
    with open(args.checker) as handle:
        names = re.findall(r"^\s*(c_\w+)\s*:\s*$", handle.read(), re.M)
    if not names:
        failures.append(f"no cover points found in {args.checker}")
    hits = collections.Counter()
    seen = set()
    for key, count in points.items():
        if key[0] == "user" and key[1].endswith("sx_cov.sv"):
            hits[key[2]] += count
            seen.add(key[2])
    all_points, _ = read_points(args.merged_all)
    hits_all = collections.Counter()
    for key, count in all_points.items():
        if key[0] == "user" and key[1].endswith("sx_cov.sv"):
            hits_all[key[2]] += count
    out.append("Cover points                     hits   with failing tests")
    for name in names:
        if name not in seen:
            out.append(f"  {name:<30} not in any passing build")
            failures.append(f"cover point {name} not built")
        else:
            mark = "" if hits[name] else "   NOT HIT"
            out.append(f"  {name:<30} {hits[name]:>6} {hits_all[name]:>8}{mark}")
            if hits[name] == 0:
                failures.append(f"cover point {name} not hit by a passing test"
                                + (f" ({hits_all[name]} hits in failing tests)"
                                   if hits_all[name] else ""))
    out.append("")

    # Uncovered RTL, for the reader
    out.append("Lines not covered")
    for name in files:
        missed = sorted(n for (f, n), hit in line_state.items() if f == name and not hit)
        if missed:
            out.append(f"  {name}: {compress(missed)}")
    out.append("Branches not taken")
    for name in files:
        missed = sorted({(key[3], key[2]) for key, count in branches.items()
                         if key[1] == name and count == 0})
        if missed:
            out.append(f"  {name}: " + ", ".join(f"{n} {o}" for n, o in missed))
    out.append("")

    lif_section(args, out, failures)

    out.append(f"Wall time {args.seconds // 60} min {args.seconds % 60} s")
    out.append("")
    if failures:
        out.append("FAILED")
        out.extend(f"  {text}" for text in failures)
    else:
        out.append("PASSED")

    text = "\n".join(out) + "\n"
    with open(args.report, "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


# -----------------------------------------------------------------------------
# Line interface section
# -----------------------------------------------------------------------------


def lif_section(args, out, failures):
    """Figures, cover points and CPU time of the line interface bench."""
    out.append("Line interface tests                result        seconds   CPU seconds")
    cpu_total = 0.0
    with open(args.lif_tests) as handle:
        rows = [text.split("\t") for text in handle.read().splitlines()]
    if not rows:
        failures.append("line interface: no test was run")
    for row in rows:
        if len(row) != 4:
            raise SystemExit(f"coverage: unparsed line of {args.lif_tests}: {row}")
        test, rc, seconds, cpu = row[0], int(row[1]), int(row[2]), row[3]
        if not cpu:
            failures.append(f"line interface: no CPU time for {test}")
            cpu = "0"
        cpu_total += float(cpu)
        out.append(f"  {test:<32} {'passed' if rc == 0 else f'FAILED ({rc})':<12} "
                   f"{seconds:>6}   {float(cpu):>10.1f}")
        if rc != 0:
            failures.append(f"{test} failed")
    out.append(f"  {args.lif_runs} line interface runs merged, "
               f"{cpu_total:.0f} CPU seconds for the build and tests")
    out.append("")

    if not args.lif_merged:
        failures.append("line interface: no coverage data")
        return
    points, spans = read_points(args.lif_merged)
    exclusions = read_exclusions(args.lif_exclusions)

    excluded = set()
    out.append("Line interface exclusions")
    if not exclusions:
        out.append("  none")
    for name, line, kind, reason in exclusions:
        matched = [key for key in points
                   if key[0] in ("line", "branch") and key[1] == name and key[3] == line
                   and (kind == "all" or key[0] == kind)]
        if not matched:
            failures.append(f"line interface exclusion {name}:{line} {kind} matches no point")
        excluded.update(matched)
        out.append(f"  {name}:{line} {kind} ({len(matched)} points): {reason}")
    out.append("")

    line_state = {}
    for key, count in points.items():
        if key[0] != "line" or key in excluded or not LIF_FILES.match(key[1]):
            continue
        for number in span_lines(spans[key], key[3]):
            where = (key[1], number)
            line_state[where] = line_state.get(where, True) and count > 0
    branches = {key: count for key, count in points.items()
                if key[0] == "branch" and key not in excluded and LIF_FILES.match(key[1])}

    files = sorted({where[0] for where in line_state} | {key[1] for key in branches})
    if not files:
        failures.append("line interface: no sx_lif RTL points in the data")
    out.append("Line interface per file          lines            branches")
    total = collections.Counter()
    for name in files:
        lines = [hit for where, hit in line_state.items() if where[0] == name]
        taken = [count > 0 for key, count in branches.items() if key[1] == name]
        total["lines"] += len(lines)
        total["lines_hit"] += sum(lines)
        total["branches"] += len(taken)
        total["branches_hit"] += sum(taken)
        out.append(f"  {name:<28} {sum(lines):>5} / {len(lines):<5}    "
                   f"{sum(taken):>5} / {len(taken):<5}")
    out.append("")

    line_pct = 100.0 * total["lines_hit"] / max(total["lines"], 1)
    branch_pct = 100.0 * total["branches_hit"] / max(total["branches"], 1)
    out.append(f"Line interface line coverage    {line_pct:6.2f} %  ({total['lines_hit']} of "
               f"{total['lines']} lines, goal {LIF_LINE_GOAL:.0f} %)")
    out.append(f"Line interface branch coverage  {branch_pct:6.2f} %  ({total['branches_hit']} of "
               f"{total['branches']} branches, goal {LIF_BRANCH_GOAL:.0f} %)")
    if line_pct < LIF_LINE_GOAL:
        failures.append(f"line interface line coverage {line_pct:.2f} % below {LIF_LINE_GOAL:.0f} %")
    if branch_pct < LIF_BRANCH_GOAL:
        failures.append(f"line interface branch coverage {branch_pct:.2f} % below "
                        f"{LIF_BRANCH_GOAL:.0f} %")
    out.append("")

    with open(args.lif_checker) as handle:
        names = re.findall(r"^\s*(c_\w+)\s*:\s*$", handle.read(), re.M)
    if not names:
        failures.append(f"no cover points found in {args.lif_checker}")
    hits = collections.Counter()
    seen = set()
    for key, count in points.items():
        if key[0] == "user" and key[1].endswith("sx_lif_cov.sv"):
            hits[key[2]] += count
            seen.add(key[2])
    out.append("Line interface cover points      hits")
    for name in names:
        if name not in seen:
            out.append(f"  {name:<30} not in any passing build")
            failures.append(f"line interface cover point {name} not built")
        else:
            out.append(f"  {name:<30} {hits[name]:>6}{'' if hits[name] else '   NOT HIT'}")
            if hits[name] == 0:
                failures.append(f"line interface cover point {name} not hit")
    reached = sum(1 for name in names if hits[name])
    out.append(f"Line interface cover points hit  {reached} of {len(names)}")
    out.append("")

    out.append("Line interface lines not covered")
    for name in files:
        missed = sorted(n for (f, n), hit in line_state.items() if f == name and not hit)
        if missed:
            out.append(f"  {name}: {compress(missed)}")
    out.append("Line interface branches not taken")
    for name in files:
        missed = sorted({(key[3], key[2]) for key, count in branches.items()
                         if key[1] == name and count == 0})
        if missed:
            out.append(f"  {name}: " + ", ".join(f"{n} {o}" for n, o in missed))
    out.append("")


def compress(numbers):
    runs = []
    for number in numbers:
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in runs)


if __name__ == "__main__":
    sys.exit(main())
