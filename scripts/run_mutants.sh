#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run the mutant table against its tests
# =============================================================================
# usage: scripts/run_mutants.sh [--record] [--relocate [--since REV]] [ID|UNIT...]
set -euo pipefail

# Without MUTANTS_TABLE the decoder table and the line interface table are
# run one after the other, each with its own summary, and the run fails when
# either does.
if [[ -z "${MUTANTS_TABLE:-}" ]]; then
  here="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
  status=0
  for name in mutants lif_mutants; do
    echo "run_mutants: dv/mutants/${name}.tsv"
    MUTANTS_TABLE="${here}/dv/mutants/${name}.tsv" bash "${BASH_SOURCE[0]}" "$@" || status=1
  done
  exit ${status}
fi

# Wall-clock limits in seconds, raised only on a loaded machine
build_timeout=${MUTANTS_BUILD_TIMEOUT:-2400}
run_timeout=${MUTANTS_RUN_TIMEOUT:-900}
proof_timeout=${MUTANTS_PROOF_TIMEOUT:-2400}

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
table="${MUTANTS_TABLE}"
work="${root}/build/mutants"
cores=${SX_JOBS:-$(nproc)}
jobs_max=${MUTANTS_JOBS:-$(((cores + 1) / 2))}

record=0
relocate=0
since=""
selected=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --record) record=1 ;;
    --relocate) relocate=1 ;;
    --since)
      since=$2
      shift
      ;;
    -h | --help)
      echo "usage: $0 [--record] [--relocate [--since REV]] [ID|UNIT...]"
      exit 0
      ;;
    m[0-9]* | l[0-9]*) selected+=("$1") ;;
    *) selected+=("sx_${1#sx_}") ;;
  esac
  shift
done

fail_setup() {
  echo "run_mutants: $1" >&2
  echo "0 passed, 1 failed"
  exit 1
}

[[ -f "${table}" ]] || fail_setup "${table} not found"
for tool in git make python3 timeout verilator eqy yosys; do
  command -v "${tool}" > /dev/null || fail_setup "${tool} not found"
done

mkdir -p "${work}"

# Under make -j the copies share the caller's jobserver, and its other flags
# and variables stay out of the copy. Alone, the cores are split between the
# parallel rows.
MAKEFLAGS=$(grep -oE -- ' (-j[0-9]*|--jobserver-auth=[^ ]+)' <<< " ${MAKEFLAGS:-}" | tr -d '\n' || true)
if [[ "${MAKEFLAGS}" == *--jobserver-auth=* ]]; then
  build_jobs=${MUTANTS_BUILD_JOBS:-${cores}}
else
  build_jobs=${MUTANTS_BUILD_JOBS:-$((cores / jobs_max > 0 ? cores / jobs_max : 1))}
fi
export MAKEFLAGS
unset MFLAGS MAKELEVEL

# The copies compile through the cache of this tree
export CCACHE_DIR=${CCACHE_DIR:-${root}/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-${root}}

# Build parallelism inside each copy. The reference runs keep the caller's
# settings, because Verilator rebuilds a bench whose options changed.
caller_jobs=$(env | grep -E '^(TB|ITR|DAT|XCHK|ALN|ILVSYN|ENC_BUILD|ENC_SIM)_JOBS=' || true)
export ITR_JOBS=${build_jobs} DAT_JOBS=${build_jobs} ALN_JOBS=${build_jobs}
export ILVSYN_JOBS=${build_jobs} XCHK_JOBS=${build_jobs} TB_JOBS=${build_jobs}
export ENC_BUILD_JOBS=${build_jobs} ENC_SIM_JOBS=${build_jobs}

# -----------------------------------------------------------------------------
# Line lookup
# -----------------------------------------------------------------------------

# Prints the line of OLD in FILE nearest to LINE, or nothing when the text is
# gone. The text is compared without indentation. An equal distance on both
# sides takes the later line.
nearest_line() {
  MUTANT_OLD=$3 python3 - "$1" "$2" << 'PYTHON'
import os
import sys

path, number = sys.argv[1], int(sys.argv[2])
old = os.environ["MUTANT_OLD"]
lines = open(path).read().split("\n") if os.path.isfile(path) else []
found = [n + 1 for n, text in enumerate(lines) if text.strip() == old]
if found:
    print(min(found, key=lambda n: (abs(n - number), -n)))
PYTHON
}

# -----------------------------------------------------------------------------
# Relocation after RTL edits
# -----------------------------------------------------------------------------

# Every recorded line is first carried through the diff between REV and the
# working tree, then moved to the nearest line holding its old text. REV is
# the last commit of the table unless --since names another. A row whose old
# text is gone is marked dropped. Nothing is run.
if [[ ${relocate} -eq 1 ]]; then
  if [[ -z "${since}" ]]; then
    since=$(git -C "${root}" log -n 1 --format=%H -- "${table#"${root}"/}")
  fi
  git -C "${root}" rev-parse --verify -q "${since}^{commit}" > /dev/null ||
    fail_setup "unknown revision ${since}"
  python3 - "${root}" "${table}" "${since}" "${selected[@]}" << 'PYTHON'
import os
import re
import subprocess
import sys

root, table, since, picks = sys.argv[1], sys.argv[2], sys.argv[3], set(sys.argv[4:])
with open(table) as handle:
    rows = handle.read().splitlines()


def carried(name, number):
    """Line NUMBER of NAME at SINCE, moved through the edits made after it."""
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", since, "--", name],
                          capture_output=True, text=True, check=True).stdout
    shift = 0
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
        old_start, old_count = int(match[1]), int(match[2] or 1)
        new_start, new_count = int(match[3]), int(match[4] or 1)
        if old_count == 0:
            if number <= old_start:
                break
            shift += new_count
            continue
        if number < old_start:
            break
        if number < old_start + old_count:
            return new_start
        shift += new_count - old_count
    return number + shift


for index, row in enumerate(rows[1:], start=1):
    fields = row.split("\t")
    if picks and fields[0] not in picks and fields[1] not in picks:
        continue
    if fields[8].startswith("dropped"):
        continue
    path = os.path.join(root, fields[2])
    number, old = int(fields[3]), fields[5]
    lines = open(path).read().split("\n") if os.path.isfile(path) else []
    found = [n + 1 for n, text in enumerate(lines) if text.strip() == old]
    if not found:
        print(f"{fields[0]} {fields[2]}: line {number} gone, row dropped")
        fields[8] = "dropped: line gone"
    else:
        target = carried(fields[2], number) if os.path.isfile(path) else number
        line = min(found, key=lambda n: (abs(n - target), -n))
        if line != number:
            extra = f", text also on {[n for n in found if n != line]}" if len(found) > 1 else ""
            print(f"{fields[0]} {fields[2]}: line {number} moved to {line}{extra}")
            fields[3] = str(line)
    rows[index] = "\t".join(fields)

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

has_target() {
  make -C "$1" -n "$2" > /dev/null 2>&1
}

# Build target of a test: build-X for test-X, build-tb-Y for tb-Y
build_target_of() {
  case "$1" in
    test-*) echo "build-${1#test-}" ;;
    *) echo "build-$1" ;;
  esac
}

# Replaces the occurrence of the old text nearest the recorded line, with
# the indentation kept. Exit 4 when the text is gone.
apply_mutant() {
  local tree=$1
  local file=$2
  local line=$3
  local old=$4
  local new=$5
  local at
  at=$(nearest_line "${tree}/${file}" "${line}" "${old}")
  if [[ -z "${at}" ]]; then
    echo "old text gone from ${file}"
    return 4
  fi
  MUTANT_NEW=${new} python3 - "${tree}/${file}" "${at}" << 'PYTHON'
import os
import sys

path, number = sys.argv[1], int(sys.argv[2])
with open(path) as handle:
    lines = handle.read().split("\n")
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + os.environ["MUTANT_NEW"]
with open(path, "w") as handle:
    handle.write("\n".join(lines))
PYTHON
  echo "applied on line ${at}"
}

# Equivalence of the mutated module with the original one. Both are read
# with the unit's other files, and the whole module is one partition, so one
# SAT induction settles it.
prove_equivalent() {
  local dir=$1
  local file=$2
  local module
  local unit_files
  module=$(basename "${file}" .v)
  unit_files=$(cd "${root}" && ls rtl/"${module%%_*}"_"$(cut -d_ -f2 <<< "${module}")"*.v)
  mkdir -p "${dir}/eqy"
  {
    echo "[gold]"
    echo "read_verilog -I${root}/rtl/include -I${root}/rtl/tables $(sed "s|^|${root}/|" <<< "${unit_files}" | tr '\n' ' ')"
    echo "prep -top ${module}"
    echo
    echo "[gate]"
    echo "read_verilog -I${root}/rtl/include -I${root}/rtl/tables $(sed "s|^|${dir}/tree/|" <<< "${unit_files}" | tr '\n' ' ')"
    echo "prep -top ${module}"
    echo
    echo "[collect *]"
    echo "group *"
    echo
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 1"
  } > "${dir}/eqy/${module}.eqy"
  (cd "${dir}/eqy" && timeout "${proof_timeout}" eqy -f -d work "${module}.eqy")
}

# -----------------------------------------------------------------------------
# One run, mutated or not
# -----------------------------------------------------------------------------

# Writes "outcome<TAB>detail" to DIR/result. A kill needs a failing check, an
# assertion or the cycle watchdog in the test log. A build error or a
# wall-clock time-out is never a kill. A run without a mutant uses this tree
# and its builds, which make mutants brings up to date first.
run_case() {
  local dir=$1
  local test=$2
  local file=${3:-}
  local line=${4:-}
  local old=${5:-}
  local new=${6:-}
  local tree="${dir}/tree"
  local result="${dir}/result"
  local build_target
  local rc

  mkdir -p "${dir}"
  rm -f "${result}" "${dir}"/*.log "${dir}"/*.cpu

  # A line interface copy builds its bench at -O0, which halves the compile
  # and costs a few seconds in the short tests. The reference runs keep the
  # flags of the working tree, so that its bench is not rebuilt.
  local lif_flags=()
  if [[ "${test}" == lif-* && -n "${file}" ]]; then
    lif_flags=(LIF_EXTRA_VFLAGS="-CFLAGS -O0")
  fi
  if [[ -n "${file}" ]]; then
    copy_tree "${tree}"
  else
    tree=${root}
  fi

  # Mutation
  if [[ -n "${file}" ]]; then
    rc=0
    apply_mutant "${tree}" "${file}" "${line}" "${old}" "${new}" > "${dir}/apply.log" 2>&1 || rc=$?
    if [[ ${rc} -eq 4 ]]; then
      printf 'dropped: line gone\t%s\n' "$(tail -n 1 "${dir}/apply.log")" > "${result}"
      return
    elif [[ ${rc} -ne 0 ]]; then
      printf 'error\tmutation not applied: %s\n' "$(tail -n 1 "${dir}/apply.log")" > "${result}"
      return
    fi
  fi

  # Equivalence proof instead of a test
  if [[ "${test}" == "eqy" ]]; then
    rc=0
    prove_equivalent "${dir}" "${file}" > "${dir}/proof.log" 2>&1 || rc=$?
    if [[ ${rc} -eq 0 ]] && grep -q "DONE (PASS" "${dir}/proof.log"; then
      printf 'equivalent\t%s\n' "eqy proves $(basename "${file}" .v) unchanged" > "${result}"
    elif [[ ${rc} -eq 124 ]]; then
      printf 'error\tproof undecided after %s s\n' "${proof_timeout}" > "${result}"
    else
      printf 'error\tproof failed, see %s\n' "${dir#"${root}"/}/proof.log" > "${result}"
    fi
    rm -rf "${tree}" "${dir}/eqy/work"
    return
  fi

  # Build
  build_target=$(build_target_of "${test}")
  if ! has_target "${tree}" "${test}"; then
    printf 'error\tno make target %s\n' "${test}" > "${result}"
    return
  fi
  if ! has_target "${tree}" "${build_target}"; then
    printf 'error\tno make target %s\n' "${build_target}" > "${result}"
    return
  fi
  rc=0
  /usr/bin/time -f '%U %S' -o "${dir}/build.cpu" timeout "${build_timeout}" \
    make -C "${tree}" "${lif_flags[@]}" "${build_target}" > "${dir}/build.log" 2>&1 || rc=$?
  if [[ ${rc} -eq 124 ]]; then
    printf 'error\tbuild time-out after %s s\n' "${build_timeout}" > "${result}"
    return
  elif [[ ${rc} -ne 0 ]]; then
    printf 'dropped: does not build\tsee %s\n' "${dir#"${root}"/}/build.log" > "${result}"
    return
  fi

  # Run
  rc=0
  /usr/bin/time -f '%U %S' -o "${dir}/test.cpu" timeout "${run_timeout}" \
    make -C "${tree}" "${lif_flags[@]}" "${test}" > "${dir}/test.log" 2>&1 || rc=$?

  local summary
  local evidence
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "${dir}/test.log" | tail -n 1 || true)
  # A line interface test reports its counts after its name and time
  if [[ "${test}" == lif-* ]]; then
    summary=$(grep -E "^${test}: passed \([0-9]+ s\) [0-9]+ passed, 0 failed$" "${dir}/test.log" |
      grep -oE '[0-9]+ passed, [0-9]+ failed$' | tail -n 1 || true)
  fi
  evidence=$(grep -m 1 -E '^[0-9]+ passed, [1-9][0-9]* failed$|^FAIL |[Aa]ssertion failed|watchdog|%(Error|Fatal): [^ ]+\.sv:[0-9]+' \
    "${dir}/test.log" || true)

  if [[ ${rc} -eq 124 ]]; then
    printf 'survived: time-out\tno result after %s s\n' "${run_timeout}" > "${result}"
  elif [[ ${rc} -ne 0 && -n "${evidence}" ]]; then
    printf 'killed\t%s\n' "${evidence}" > "${result}"
  elif [[ ${rc} -ne 0 ]]; then
    printf 'error\ttest exited %s without a failing check: %s\n' "${rc}" \
      "$(grep -v '^make' "${dir}/test.log" | tail -n 1 | cut -c 1-120)" > "${result}"
  elif [[ -n "${evidence}" ]]; then
    printf 'error\ttest passed with a failing check: %s\n' "${evidence}" > "${result}"
  elif [[ "${summary}" =~ ^[1-9][0-9]*\ passed ]]; then
    printf 'survived\t%s\n' "${summary}" > "${result}"
  else
    printf 'error\ttest passed without a summary line\n' > "${result}"
  fi

  # Keep the logs, drop the copy
  if [[ "${tree}" != "${root}" ]]; then
    rm -rf "${tree}"
  fi
}

# Runs one case and makes sure it leaves a result, whatever stopped it
run_guarded() {
  local dir=$1
  run_case "$@" || true
  if [[ ! -s "${dir}/result" ]]; then
    printf 'error\trunner stopped before a result\n' > "${dir}/result"
  fi
}

throttle() {
  while [[ $(jobs -rp | wc -l) -ge ${jobs_max} ]]; do
    wait -n || true
  done
}

# -----------------------------------------------------------------------------
# Row selection
# -----------------------------------------------------------------------------

declare -A tests
ids=()
waived=()

while IFS=$'\t' read -r id unit file line kind old new test status; do
  [[ "${id}" == "id" || -z "${id}" ]] && continue
  if [[ ${#selected[@]} -gt 0 && " ${selected[*]} " != *" ${unit} "* && " ${selected[*]} " != *" ${id} "* ]]; then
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
  [[ "${test}" == "eqy" ]] || tests[${test}]=1
done < "${table}"

if [[ ${#waived[@]} -gt 2 ]]; then
  echo "run_mutants: ${#waived[@]} rows waived, at most 2 are allowed" >&2
fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# Every test runs once without a mutant, because a kill only counts against
# a test that passes on the unchanged tree. Rows go in the order of their
# tests' length.
declare -A weight=([test-itr-pair44]=3 [test-dat-unit]=3 [test-ilvsyn-syn]=2 [test-bdc]=2 [test-enc]=2 [eqy]=2)

order=$(
  while IFS=$'\t' read -r id unit file line kind old new test status; do
    [[ " ${ids[*]} " == *" ${id} "* ]] || continue
    echo "${weight[${test}]:-1} ${id}"
  done < "${table}" | sort -k1,1nr -s | cut -d' ' -f2
)

# The reference runs share the builds of this tree, so they run one at a
# time, beside the rows.
(
  unset TB_JOBS ITR_JOBS DAT_JOBS XCHK_JOBS ALN_JOBS ILVSYN_JOBS ENC_BUILD_JOBS ENC_SIM_JOBS
  while read -r setting; do
    if [[ -n "${setting}" ]]; then
      export "${setting}"
    fi
  done <<< "${caller_jobs}"
  for test in "${!tests[@]}"; do
    run_guarded "${work}/reference-${test}" "${test}"
  done
) &

for id in ${order}; do
  IFS=$'\t' read -r _ unit file line kind old new test status < <(grep -P "^${id}\t" "${table}")
  throttle
  run_guarded "${work}/${id}" "${test}" "${file}" "${line}" "${old}" "${new}" &
done

wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

passed=0
failed=0
cpu_build_total=0
cpu_run_total=0
results="${work}/results.tsv"
if [[ "$(basename "${table}")" != "mutants.tsv" ]]; then
  results="${work}/$(basename "${table}" .tsv)_results.tsv"
fi
printf 'id\tunit\ttest\toutcome\tdetail\n' > "${results}"

declare -A reference_ok
for test in "${!tests[@]}"; do
  reference="${work}/reference-${test}/result"
  if [[ "$(cut -f 1 "${reference}")" == "survived" ]]; then
    reference_ok[${test}]=1
  else
    echo "${test}: fails without a mutant ($(cut -f 2- "${reference}"))"
    failed=$((failed + 1))
  fi
done

while IFS=$'\t' read -r id unit file line kind old new test status; do
  if [[ " ${waived[*]} " == *" ${id} "* ]]; then
    echo "${id} ${unit} ${status}"
    passed=$((passed + 1))
    continue
  fi
  [[ " ${ids[*]} " == *" ${id} "* ]] || continue

  IFS=$'\t' read -r outcome detail < "${work}/${id}/result"
  if [[ "${test}" != "eqy" && -z "${reference_ok[${test}]:-}" && "${outcome}" == "killed" ]]; then
    outcome="error"
    detail="${test} fails without a mutant"
  fi
  applied=$(grep -o 'line [0-9]*' "${work}/${id}/apply.log" 2> /dev/null | head -n 1 || true)
  # time writes a status line first when the command fails
  build_cpu=$(awk 'END { printf "%d", $1 + $2 }' "${work}/${id}/build.cpu" 2> /dev/null || true)
  run_cpu=$(awk 'END { printf "%d", $1 + $2 }' "${work}/${id}/test.cpu" 2> /dev/null || true)
  cpu_build_total=$((cpu_build_total + ${build_cpu:-0}))
  cpu_run_total=$((cpu_run_total + ${run_cpu:-0}))

  echo "${id} ${unit} ${file}:${applied#line } ${test} ${outcome} (${detail})" \
    "CPU build ${build_cpu:--} s, run ${run_cpu:--} s"
  printf '%s\t%s\t%s\t%s\t%s\n' "${id}" "${unit}" "${test}" "${outcome}" "${detail}" >> "${results}"

  case "${outcome}" in
    killed | equivalent) passed=$((passed + 1)) ;;
    dropped*) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "${table}"

# Status column of the table. Errors are not recorded, because they say
# nothing about the mutant.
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

echo "CPU time of the rows: build ${cpu_build_total} s, run ${cpu_run_total} s"
echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
