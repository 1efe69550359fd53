#!/usr/bin/env bash
# =============================================================================
# draw_mutants.sh : draw one-line RTL mutants for a unit
# =============================================================================
# usage: scripts/draw_mutants.sh UNIT COUNT SEED
set -euo pipefail
export LC_ALL=C

if [[ $# -ne 3 ]]; then
  echo "usage: $0 UNIT COUNT SEED" >&2
  exit 2
fi

unit=${1#sx_}
count=$2
seed=$3

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
cd "${root}"

# -----------------------------------------------------------------------------
# Unit files
# -----------------------------------------------------------------------------

case "${unit}" in
  bdc) pattern='rtl/sx_bdc*.v rtl/include/sx_bdc.vh' ;;
  ilv) pattern='rtl/sx_ilv*.v' ;;
  syn) pattern='rtl/sx_syn*.v' ;;
  itr) pattern='rtl/sx_itr*.v' ;;
  dat) pattern='rtl/sx_dat*.v' ;;
  enc) pattern='rtl/sx_enc*.v' ;;
  aln) pattern='rtl/sx_aln_*.v' ;;
  csr) pattern='rtl/sx_csr*.v' ;;
  lif) pattern='rtl/sx_lif_*.v' ;;
  *)
    echo "draw_mutants: unknown unit ${unit}" >&2
    exit 2
    ;;
esac

# shellcheck disable=SC2206
files=(${pattern})
if [[ ! -f "${files[0]}" ]]; then
  echo "draw_mutants: no files match ${pattern}" >&2
  exit 1
fi

# At least half of the rows come from control lines
control_count=$(((count + 1) / 2))
data_count=$((count - control_count))

# -----------------------------------------------------------------------------
# Seeded random stream
# -----------------------------------------------------------------------------

# Every draw reads its own AES-CTR stream keyed by the seed and a label, so a
# row does not move when another unit or file is added to the draw.
stream() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"${seed}/$1" -nosalt \
    < /dev/zero 2> /dev/null
}

# -----------------------------------------------------------------------------
# Candidate mutations
# -----------------------------------------------------------------------------

# Reset branches and reset conditions are not drawn. A wrong reset value is
# either seen on the first cycle of every test or never seen at all.
candidates=$(
  python3 - "${files[@]}" << 'PYTHON'
import re
import sys

SKIP = re.compile(
    r"^(`|localparam\b|parameter\b|input\b|output\b|inout\b|module\b|"
    r"endmodule\b|function\b|endfunction\b|task\b|endtask\b|genvar\b|"
    r"integer\b|for\s*\(|\)\s*;|\(\s*$)"
)
DECLARATION = re.compile(r"^(reg|wire)\b[^=]*;$")
CONTROL_START = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez)\s*\(")
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "state", "req", "ack",
    "start", "done", "busy", "stall", "sel", "we", "re", "push", "pop",
    "full", "empty", "last", "first", "sof", "eof", "lock", "locked", "fail",
    "case", "credit", "grant", "flush", "ok", "go", "mode", "active",
    "pending", "phase", "defer", "hit",
}
RESET_IF = re.compile(r"^if\s*\(\s*[!~]\s*\w*rst\w*\s*\)")
SCALAR_DECL = re.compile(r"\b(?:reg|wire)\s+(\[[^\]]*\]\s*)?(\w+)")

# Fixed operator list, with ternary-swap and valid-stuck below
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("bitor-and", r"(?<=\S )\|(?= \S)", "&"),
    ("bitand-or", r"(?<=\S )&(?= \S)", "|"),
    ("xor-or", r"(?<=\S )\^(?= \S)", "|"),
    ("lt-le", r"(?<=\S )<(?= \S)", "<="),
    ("gt-ge", r"(?<=\S )>(?= \S)", ">="),
    ("ge-gt", r"(?<=\S )>=(?= \S)", ">"),
    ("plus-minus", r"(?<=\S )\+(?= \S)", "-"),
    ("minus-plus", r"(?<=\S )-(?= \S)", "+"),
    ("not-drop", r"!(?=[\w(])", ""),
    ("const-flip", r"1'b[01]", None),
]

TERNARY = re.compile(r"^(.*\?\s+)([^?]+?)(\s+:\s+)([^?]+?)(\s*;)$")
VALID_ASSIGN = re.compile(r"^((?:assign\s+|wire\s+)?(\w*valid\w*)\s*(?:<=|=)\s*)(.+?)(\s*;)$")


def masked(code):
    """Blank bit selects and replication counts, where a change rarely builds."""
    out = list(code)
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        if depth:
            out[i] = "#"
        if ch == "]" and depth:
            depth -= 1
    text = "".join(out)
    for match in re.finditer(r"\{\([^{}]*?\)\s*\{", text):
        start, end = match.span()
        out[start:end] = "#" * (end - start)
    return "".join(out)


for path in sys.argv[1:]:
    with open(path) as handle:
        lines = handle.read().split("\n")

    scalars = set()
    for line in lines:
        code = line.split("//")[0]
        for match in SCALAR_DECL.finditer(code):
            if not match.group(1):
                scalars.add(match.group(2))

    reset_indent = None
    constant = False
    constant_function = False
    for number, line in enumerate(lines, start=1):
        code = line.split("//")[0].strip()
        indent = len(line) - len(line.lstrip())

        # Elaboration-time code: parameters and integer functions
        if constant:
            constant = not code.endswith(";")
            continue
        if re.match(r"^(localparam|parameter)\b", code) and not code.endswith(";"):
            constant = True
            continue
        if re.match(r"^function\s+integer\b", code):
            constant_function = True
        if constant_function:
            constant_function = not code.startswith("endfunction")
            continue
        names = re.findall(r"(?<!')\b[A-Za-z_]\w*", re.sub(r"\d*'[sS]?[bodhBODH][0-9a-fA-FxXzZ_]+", "", code))
        names = [n for n in names if n not in ("assign", "wire", "reg", "if", "else", "begin", "end", "case")]
        if names and all(n == n.upper() for n in names):
            continue

        if RESET_IF.match(code):
            if code.endswith("begin"):
                reset_indent = indent
            elif code.endswith(")"):
                reset_indent = -1
            continue
        if reset_indent == -1:
            reset_indent = None
            continue
        if reset_indent is not None:
            if code.startswith("end") and indent == reset_indent:
                reset_indent = None
            continue
        if not code or "\t" in code or SKIP.match(code) or DECLARATION.match(code):
            continue
        if "verilog_format" in line or "$" in code or "rst_n" in code:
            continue

        words = set(re.split(r"[^a-z0-9]+|_", code.lower()))
        control = CONTROL_START.match(code) or words & CONTROL_WORDS
        kind = "control" if control else "data"
        view = masked(code)
        mutants = []

        for name, pattern, replacement in OPERATORS:
            for match in re.finditer(pattern, view):
                start, end = match.span()
                old = code[start:end]
                if name == "const-flip":
                    new = "1'b1" if old == "1'b0" else "1'b0"
                else:
                    new = replacement
                mutants.append((name, code[:start] + new + code[end:]))

        if code.count("?") == 1:
            match = TERNARY.match(code)
            if match and code.count(" : ") == 1:
                pre, first, mid, second, end = match.groups()
                if "[" not in first + second and ":" not in first + second:
                    mutants.append(("ternary-swap", pre + second + mid + first + end))

        match = VALID_ASSIGN.match(code)
        if match and match.group(2) in scalars and match.group(3) != "1'b0":
            mutants.append(("valid-stuck", match.group(1) + "1'b0" + match.group(4)))

        for name, new in mutants:
            if new != code:
                print("\t".join([path, str(number), kind, name, code, new]))
PYTHON
)

if [[ -z "${candidates}" ]]; then
  echo "draw_mutants: no candidate lines in ${pattern}" >&2
  exit 1
fi

# -----------------------------------------------------------------------------
# Draw lines, then one operator per line
# -----------------------------------------------------------------------------

draw_lines() {
  local kind=$1
  local wanted=$2
  local pool
  pool=$(awk -F'\t' -v kind="${kind}" '$3 == kind { print $1 "\t" $2 }' <<< "${candidates}" | sort -u)
  if [[ -z "${pool}" || "${wanted}" -eq 0 ]]; then
    return
  fi
  if [[ $(wc -l <<< "${pool}") -lt "${wanted}" ]]; then
    echo "draw_mutants: only $(wc -l <<< "${pool}") ${kind} lines in ${unit}" >&2
    exit 1
  fi
  shuf -n "${wanted}" --random-source=<(stream "${unit}/${kind}") <<< "${pool}"
}

{
  draw_lines control "${control_count}"
  draw_lines data "${data_count}"
} | while IFS=$'\t' read -r file line; do
  awk -F'\t' -v file="${file}" -v line="${line}" '$1 == file && $2 == line' <<< "${candidates}" |
    shuf -n 1 --random-source=<(stream "${unit}/${file}/${line}") |
    awk -F'\t' -v OFS='\t' '{ print $1, $2, $5, $6, $4, $3 }'
done
