#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run the mutant table against unit tests
# =============================================================================
# usage: scripts/run_mutants.sh [--record | --relocate] [UNIT...]
set -euo pipefail

# Units whose own tests pass in CI
units_in_ci="sx_bdc sx_ilv sx_syn sx_aln sx_csr"

# Wall-clock limits in seconds
build_timeout=900
run_timeout=300

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
table="${MUTANTS_TABLE:-${root}/dv/mutants/mutants.tsv}"
work="${root}/build/mutants"
jobs_max=${MUTANTS_JOBS:-$(nproc)}

record=0
relocate=0
selected=()
for arg in "$@"; do
  case "${arg}" in
    --record) record=1 ;;
    --relocate) relocate=1 ;;
    -h | --help)
      echo "usage: $0 [--record | --relocate] [UNIT...]"
      exit 0
      ;;
    *) selected+=("sx_${arg#sx_}") ;;
  esac
done

if [[ ! -f "${table}" ]]; then
  echo "run_mutants: ${table} not found" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

for tool in git make python3 timeout verilator; do
  if ! command -v "${tool}" > /dev/null; then
    echo "run_mutants: ${tool} not found" >&2
    echo "0 passed, 1 failed"
    exit 1
  fi
done

mkdir -p "${work}"

# The copies run their own make, outside any calling jobserver
unset MAKEFLAGS MFLAGS MAKELEVEL

# -----------------------------------------------------------------------------
# Line numbers after RTL edits
# -----------------------------------------------------------------------------

# Moves a row to the new line of its old text when that text occurs exactly
# once in the file. Nothing is run, and gone or repeated lines are only listed.
if [[ ${relocate} -eq 1 ]]; then
  python3 - "${root}" "${table}" "${selected[@]}" << 'PYTHON'
import os
import sys

root, table, units = sys.argv[1], sys.argv[2], set(sys.argv[3:])
with open(table) as handle:
    rows = handle.read().splitlines()

for index, row in enumerate(rows[1:], start=1):
    fields = row.split("\t")
    if units and fields[1] not in units:
        continue
    if fields[8].startswith("dropped"):
        continue
    path = os.path.join(root, fields[2])
    number, old = int(fields[3]), fields[5]
    lines = open(path).read().split("\n") if os.path.isfile(path) else []
    if number <= len(lines) and lines[number - 1].strip() == old:
        continue
    found = [n + 1 for n, text in enumerate(lines) if text.strip() == old]
    if len(found) == 1:
        print(f"{fields[0]} {fields[2]}: line {number} moved to {found[0]}")
        fields[3] = str(found[0])
        rows[index] = "\t".join(fields)
    elif found:
        print(f"{fields[0]} {fields[2]}: old text on lines {found}, row left as is")
    else:
        print(f"{fields[0]} {fields[2]}: line {number} gone")

with open(table, "w") as handle:
    handle.write("\n".join(rows) + "\n")
PYTHON
  exit 0
fi

# -----------------------------------------------------------------------------
# Tree copy and make targets
# -----------------------------------------------------------------------------

# Tracked files and untracked files that are not ignored, so a test sees the
# same sources as a run in the working tree
copy_tree() {
  local destination=$1
  rm -rf "${destination}"
  mkdir -p "${destination}"
  (
    cd "${root}"
    git ls-files --cached --others --exclude-standard -z |
      python3 -c '
import os, sys
names = sys.stdin.buffer.read().split(b"\0")
sys.stdout.buffer.write(b"\0".join(n for n in names if n and os.path.isfile(n)))
' |
      tar --null -T - -cf -
  ) | tar -xf - -C "${destination}"
}

# Prints the make arguments that reach TARGET from the tree root: the top
# Makefile when it has the target, otherwise the unit fragment defining it
make_args() {
  local tree=$1
  local target=$2
  local fragment
  if [[ -f "${tree}/Makefile" ]] && make -C "${tree}" -n "${target}" > /dev/null 2>&1; then
    echo "-C ${tree}"
    return 0
  fi
  for fragment in "${tree}"/dv/units/*/*.mk "${tree}"/dv/units/*/Makefile; do
    [[ -f "${fragment}" ]] || continue
    if grep -qE "^${target}[[:space:]]*:" "${fragment}"; then
      echo "-C ${tree} -f ${fragment#"${tree}"/}"
      return 0
    fi
  done
  return 1
}

has_target() {
  local tree=$1
  local target=$2
  local args
  args=$(make_args "${tree}" "${target}") || return 1
  # shellcheck disable=SC2086
  make ${args} -n "${target}" > /dev/null 2>&1
}

# Verilator elaboration of one RTL file, used when a test has no build target
lint_file() {
  local tree=$1
  local file=$2
  local module
  module=$(basename "${file}" .v)
  (
    cd "${tree}"
    verilator --lint-only -Irtl/include -Irtl/tables -y rtl -y dv/ram_models \
      --top-module "${module}" "${file}"
  )
}

# Exact one-line replacement, kept indentation
apply_mutant() {
  local tree=$1
  local file=$2
  local line=$3
  MUTANT_OLD=$4 MUTANT_NEW=$5 python3 - "${tree}" "${file}" "${line}" << 'PYTHON'
import os
import sys

tree, name, number = sys.argv[1], sys.argv[2], int(sys.argv[3])
path = os.path.join(tree, name)
old, new = os.environ["MUTANT_OLD"], os.environ["MUTANT_NEW"]
with open(path) as handle:
    lines = handle.read().split("\n")

found = [n + 1 for n, text in enumerate(lines) if text.strip() == old]
if number > len(lines) or lines[number - 1].strip() != old:
    if found:
        print(f"old text not on line {number}, found on line {found[0]}")
        sys.exit(3)
    print(f"old text gone from {name}")
    sys.exit(4)

text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
PYTHON
}

# -----------------------------------------------------------------------------
# One test run, mutated or not
# -----------------------------------------------------------------------------

# Writes "status<TAB>detail" to DIR/result. A kill needs a failing check, an
# assertion or the cycle watchdog in the log. A build error or a wall-clock
# time-out is never a kill.
run_case() {
  local dir=$1
  local test=$2
  local file=${3:-}
  local line=${4:-}
  local old=${5:-}
  local new=${6:-}
  local tree="${dir}/tree"
  local result="${dir}/result"
  local args
  local build_target="build-${test#test-}"
  local limit=${run_timeout}
  local rc

  mkdir -p "${dir}"
  rm -f "${result}" "${dir}"/*.log
  copy_tree "${tree}"

  if ! args=$(make_args "${tree}" "${test}"); then
    printf 'error\tno make target %s in the tree\n' "${test}" > "${result}"
    return
  fi

  # Mutation
  local lint_base=0
  if [[ -n "${file}" ]]; then
    if ! has_target "${tree}" "${build_target}"; then
      lint_file "${tree}" "${file}" > "${dir}/lint_base.log" 2>&1 || lint_base=1
    fi
    rc=0
    apply_mutant "${tree}" "${file}" "${line}" "${old}" "${new}" > "${dir}/apply.log" 2>&1 || rc=$?
    if [[ ${rc} -eq 4 ]]; then
      printf 'dropped: line gone\t%s\n' "$(cat "${dir}/apply.log")" > "${result}"
      return
    elif [[ ${rc} -ne 0 ]]; then
      printf 'error\t%s\n' "$(tail -n 1 "${dir}/apply.log")" > "${result}"
      return
    fi
  fi

  # Build
  if has_target "${tree}" "${build_target}"; then
    rc=0
    # shellcheck disable=SC2086
    timeout "${build_timeout}" make ${args} "${build_target}" > "${dir}/build.log" 2>&1 || rc=$?
    if [[ ${rc} -eq 124 ]]; then
      printf 'error\tbuild time-out after %s s\n' "${build_timeout}" > "${result}"
      return
    elif [[ ${rc} -ne 0 ]]; then
      printf 'dropped: does not build\tsee %s\n' "${dir#"${root}"/}/build.log" > "${result}"
      return
    fi
  elif [[ -n "${file}" ]]; then
    if [[ ${lint_base} -eq 0 ]] && ! lint_file "${tree}" "${file}" > "${dir}/lint.log" 2>&1; then
      printf 'dropped: does not build\tsee %s\n' "${dir#"${root}"/}/lint.log" > "${result}"
      return
    fi
    limit=$((build_timeout + run_timeout))
  else
    limit=$((build_timeout + run_timeout))
  fi

  # Run
  rc=0
  # shellcheck disable=SC2086
  timeout "${limit}" make ${args} "${test}" > "${dir}/test.log" 2>&1 || rc=$?

  local summary
  local evidence
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "${dir}/test.log" | tail -n 1 || true)
  evidence=$(grep -m 1 -iE '^[0-9]+ passed, [1-9][0-9]* failed$|assertion failed|watchdog|%(Error|Fatal): [^ ]+\.sv:[0-9]+' \
    "${dir}/test.log" || true)

  if [[ ${rc} -eq 124 ]]; then
    printf 'survived: time-out\tno result after %s s\n' "${limit}" > "${result}"
  elif [[ ${rc} -ne 0 && -n "${evidence}" ]]; then
    printf 'killed\t%s\n' "${evidence}" > "${result}"
  elif [[ ${rc} -ne 0 ]]; then
    printf 'error\ttest exited %s without a failing check\n' "${rc}" > "${result}"
  elif [[ "${summary}" =~ ^[0-9]+\ passed,\ [1-9] ]]; then
    printf 'killed\t%s\n' "${summary}" > "${result}"
  elif [[ -n "${summary}" && "${summary}" != 0\ passed* ]]; then
    printf 'survived\t%s\n' "${summary}" > "${result}"
  else
    printf 'error\tno summary line\n' > "${result}"
  fi

  # Keep the logs, drop the copy
  rm -rf "${tree}"
}

throttle() {
  while [[ $(jobs -rp | wc -l) -ge ${jobs_max} ]]; do
    wait -n || true
  done
}

# -----------------------------------------------------------------------------
# Row selection
# -----------------------------------------------------------------------------

declare -A skipped
declare -A tests
ids=()
waived=()

while IFS=$'\t' read -r id unit file line kind old new test status; do
  [[ "${id}" == "id" || -z "${id}" ]] && continue
  if [[ ${#selected[@]} -gt 0 && " ${selected[*]} " != *" ${unit} "* ]]; then
    continue
  fi
  if [[ " ${units_in_ci} " != *" ${unit} "* ]]; then
    skipped[${unit}]=$((${skipped[${unit}]:-0} + 1))
    continue
  fi
  case "${status}" in
    dropped*)
      echo "${id} ${unit} ${status}, not counted"
      continue
      ;;
    waived*)
      waived+=("${id}")
      continue
      ;;
  esac
  ids+=("${id}")
  tests[${test}]=1
done < "${table}"

for unit in $(printf '%s\n' "${!skipped[@]}" | sort); do
  echo "${unit}: tests not in CI yet, ${skipped[${unit}]} rows skipped"
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# Every test runs once without a mutant, because a kill only counts against
# a test that passes on the unchanged tree.
for test in "${!tests[@]}"; do
  throttle
  run_case "${work}/reference-${test}" "${test}" &
done

while IFS=$'\t' read -r id unit file line kind old new test status; do
  [[ " ${ids[*]} " == *" ${id} "* ]] || continue
  throttle
  run_case "${work}/${id}" "${test}" "${file}" "${line}" "${old}" "${new}" &
done < "${table}"

wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

passed=0
failed=0
results="${work}/results.tsv"
printf 'id\tunit\ttest\tstatus\tdetail\n' > "${results}"

declare -A reference_ok
for test in "${!tests[@]}"; do
  reference="${work}/reference-${test}/result"
  if [[ -f "${reference}" && "$(cut -f 1 "${reference}")" == "survived" ]]; then
    reference_ok[${test}]=1
  else
    echo "${test}: fails without a mutant ($(cut -f 2 "${reference}" 2> /dev/null || echo 'no result'))"
  fi
done

while IFS=$'\t' read -r id unit file line kind old new test status; do
  if [[ " ${waived[*]} " == *" ${id} "* ]]; then
    echo "${id} ${unit} ${status}"
    passed=$((passed + 1))
    continue
  fi
  [[ " ${ids[*]} " == *" ${id} "* ]] || continue

  outcome="error"
  detail="no result"
  if [[ -f "${work}/${id}/result" ]]; then
    IFS=$'\t' read -r outcome detail < "${work}/${id}/result"
  fi
  if [[ -z "${reference_ok[${test}]:-}" && "${outcome}" == "killed" ]]; then
    outcome="error"
    detail="${test} fails without a mutant"
  fi

  echo "${id} ${unit} ${file}:${line} ${outcome} (${detail})"
  printf '%s\t%s\t%s\t%s\t%s\n' "${id}" "${unit}" "${test}" "${outcome}" "${detail}" >> "${results}"

  case "${outcome}" in
    killed) passed=$((passed + 1)) ;;
    dropped*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "${table}"

# Status column of the table, only for outcomes a later run can trust
if [[ ${record} -eq 1 ]]; then
  python3 - "${table}" "${results}" << 'PYTHON'
import sys

table, results = sys.argv[1], sys.argv[2]
outcomes = {}
with open(results) as handle:
    for row in handle.read().splitlines()[1:]:
        fields = row.split("\t")
        if fields[3] != "error":
            outcomes[fields[0]] = fields[3]

with open(table) as handle:
    rows = handle.read().splitlines()
for index, row in enumerate(rows[1:], start=1):
    fields = row.split("\t")
    if fields[0] in outcomes:
        fields[8] = outcomes[fields[0]]
        rows[index] = "\t".join(fields)
with open(table, "w") as handle:
    handle.write("\n".join(rows) + "\n")
PYTHON
fi

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
