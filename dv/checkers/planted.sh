#!/usr/bin/env bash
# =============================================================================
# planted.sh : checker test on a copy with a planted fault
# =============================================================================
#
# Usage: dv/checkers/planted.sh <fault> <make target>
#
# The faults are deliberate test bugs. Each is applied to a copy of the
# committed tree under build/planted/<fault>/, never to the working tree.

set -euo pipefail

fault=${1:?fault: xu_drop, flip_double or valid_slip}
target=${2:?make target, for example tb-rxc-ber}
root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
copy=${root}/build/planted/${fault}

# -----------------------------------------------------------------------------
# Fresh copy of the committed tree
# -----------------------------------------------------------------------------
rm -rf "${copy}"
mkdir -p "${copy}"
git -C "${root}" archive HEAD | tar -x -C "${copy}"

# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
python3 - "${copy}" "${fault}" <<'EOF'
import sys

copy, fault = sys.argv[1], sys.argv[2]


def edit(path, old, new):
    full = f"{copy}/{path}"
    text = open(full).read()
    if text.count(old) != 1:
        sys.exit(f"planted.sh: {path}: expected one match of {old!r}")
    open(full, "w").write(text.replace(old, new))


if fault == "xu_drop":
    # Horizontal cross updates of bank 3 never reach the syndrome store
    edit("rtl/sx_itr.v",
         "assign itr_xu_req[gb] = xq_pop_valid[gb] && !xu_code_q;",
         "assign itr_xu_req[gb] = xq_pop_valid[gb] && !xu_code_q && (gb != 3);")
elif fault == "flip_double":
    # The last flip lane repeats lane 0 whenever it is idle
    edit("rtl/sx_itr.v",
         "  generate\n    for (gl = 0; gl < NF; gl = gl + 1) begin : g_flip\n",
         "  wire dup_flip = adm_valid[0] && !adm_valid[NF-1];\n"
         "  wire [NF*PAY_W-1:0] flip_pay = dup_flip ?\n"
         "      {adm_pay[0+:PAY_W], adm_pay[0+:(NF-1)*PAY_W]} : adm_pay;\n"
         "  generate\n    for (gl = 0; gl < NF; gl = gl + 1) begin : g_flip\n")
    edit("rtl/sx_itr.v", "adm_pay[PAY_W*gl+8+1+XQ_W+:SX_SF_WORD_W]",
         "flip_pay[PAY_W*gl+8+1+XQ_W+:SX_SF_WORD_W]")
    edit("rtl/sx_itr.v", "adm_pay[PAY_W*gl+1+XQ_W+:8]", "flip_pay[PAY_W*gl+1+XQ_W+:8]")
    edit("rtl/sx_itr.v", "adm_pay[PAY_W*gl+XQ_W];", "flip_pay[PAY_W*gl+XQ_W];")
    edit("rtl/sx_itr.v", "assign itr_flip_valid = adm_valid;",
         "assign itr_flip_valid = adm_valid | {dup_flip, {(NF - 1) {1'b0}}};")
elif fault == "valid_slip":
    # Output valid leaves one cycle ahead of its word
    edit("rtl/sx_dat.v", "assign sys_rx_valid = dat_rd_valid_q4;",
         "assign sys_rx_valid = dat_rd_valid_q3;")
else:
    sys.exit(f"planted.sh: unknown fault {fault}")
EOF

git -C "${root}" diff --no-index --stat "${root}/rtl" "${copy}/rtl" || true

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
# The test is expected to fail, so its status is reported, not returned.
status=0
make -C "${copy}" TB_JOBS=2 "${target}" || status=$?
log=${copy}/build/tb/logs/${target}.log
echo "planted.sh: ${fault} ${target} exit ${status}"
grep -o 'Assertion failed in [^:]*' "${log}" |
  sort | uniq -c | sort -rn | head -n 20 || true
