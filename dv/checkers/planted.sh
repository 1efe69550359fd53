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

fault=${1:?fault name, listed in the table below}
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


# One-line faults on a port of the checked unit: file, line, faulty line
ONE_LINE = {
    # Correction FIFO pops again when two slots are queued
    "xq_extra_pop": ("rtl/sx_itr_xq.v", "assign xq_pop_valid = pop_valid_q;",
                     "assign xq_pop_valid = pop_valid_q || xq_count == 5'd2;"),
    # Correction FIFO returns a wrong entry when three or more are queued
    "xq_wrong_entry": ("rtl/sx_itr_xq.v", "assign xq_pop_data  = pop_data_q;",
                       "assign xq_pop_data  = (xq_count > 5'd2) ? ~pop_data_q : pop_data_q;"),
    # Correction FIFO reports three slots as four
    "xq_count_skew": ("rtl/sx_itr_xq.v", "assign xq_count     = count_q;",
                      "assign xq_count     = count_q + (count_q == 5'd3);"),
    # Lane 0 pushes with rank 1, so it can share a slot with a later lane
    "xq_rank_clash": ("rtl/sx_itr.v", ".xq_push_rank(adm_rank),",
                      ".xq_push_rank(adm_rank | 1'b1),"),
    # Admission reports rank 1 for an admitted lane 0 of rank 0
    "adm_rank_skew": ("rtl/sx_itr_adm.v", "assign adm_out_rank  = bank_rank_ad;",
                      "assign adm_out_rank  = bank_rank_ad | 1'b1;"),
    # Lane 0 changes bank when lane 1 is admitted
    "adm_bank_swap": ("rtl/sx_itr_adm.v", "assign adm_out_bank  = bank_ad;",
                      "assign adm_out_bank  = bank_ad ^ adm_out_valid[1];"),
    # The last lane is admitted in every cycle
    "adm_phantom": ("rtl/sx_itr_adm.v", "assign adm_out_valid = admit_ad;",
                    "assign adm_out_valid = admit_ad | {1'b1, {(LANES - 1) {1'b0}}};"),
    # Refusal count adds one in every cycle with an admission
    "adm_drop_skew": ("rtl/sx_itr_adm.v", "assign adm_drop_cnt  = drop_cnt_q;",
                      "assign adm_drop_cnt  = drop_cnt_q + (adm_out_valid != 0);"),
    # Flip queue reads the neighbouring bit when more than three flips wait
    "fq_wrong_bit": ("rtl/sx_dat_fq.v", "assign fq_rd_bit = fq_head_entry[BIT_LSB+:BIT_W];",
                     "assign fq_rd_bit = fq_head_entry[BIT_LSB+:BIT_W] ^ (fq_level > 4'd3);"),
    # Flip queue reports one waiting flip as two
    "fq_level_skew": ("rtl/sx_dat_fq.v", "assign fq_level = fq_level_q;",
                      "assign fq_level = fq_level_q + (fq_level_q == 4'd1);"),
    # Flip queue reads while it is empty
    "fq_empty_read": ("rtl/sx_dat_fq.v", "assign fq_rd_req = fq_head_valid && !fq_phase_q;",
                      "assign fq_rd_req = (fq_head_valid || fq_level == 4'd0) && !fq_phase_q;"),
    # Flip write names the other pair
    "fq_pend_pair": ("rtl/sx_dat_fq.v", "assign fq_pend_pair  = fq_pend_pair_q;",
                     "assign fq_pend_pair  = fq_pend_pair_q ^ 1'b1;"),
    # Flip write without a read when two flips wait
    "fq_pend_extra": ("rtl/sx_dat_fq.v", "assign fq_pend_valid = fq_pend_valid_q;",
                      "assign fq_pend_valid = fq_pend_valid_q || fq_level == 4'd2;"),
    # Landing reported with the other code when the queue is empty
    "fq_code_flip": ("rtl/sx_dat_fq.v", "assign fq_done_code  = fq_done_code_q;",
                     "assign fq_done_code  = fq_done_code_q ^ (fq_level == 4'd0);"),
    # Landing reported without a landing when two flips wait
    "fq_done_extra": ("rtl/sx_dat_fq.v", "assign fq_done_valid = fq_done_valid_q;",
                      "assign fq_done_valid = fq_done_valid_q || fq_level == 4'd2;"),
    # Lane stage ranks of sx_dat never start from zero
    "fq_rank_skew": ("rtl/sx_dat.v", ".fq_lane_rank (dat_fl_rank_q1),",
                     ".fq_lane_rank (dat_fl_rank_q1 | 1'b1),"),
    # Macro read-out inverts bit 0 while row 5 is requested
    "bank_read_bit": ("rtl/sx_dat_bank.v",
                      "assign bank_rdout_data = bank_rd_word & {WORD_W{bank_rdout_q}};",
                      "assign bank_rdout_data = (bank_rd_word ^ (bank_rdout_row == 6'd5)) & "
                      "{WORD_W{bank_rdout_q}};"),
    # Macro drops the landing of a flip while row 7 takes a flip read
    "bank_land_drop": ("rtl/sx_dat_bank.v", "assign bank_flip_land  = (bank_op_q == OP_WRFLIP);",
                       "assign bank_flip_land  = (bank_op_q == OP_WRFLIP) && bank_flip_row != 6'd7;"),
    # Cross updates of syndrome lane 21 lose bit 0 of their delta
    "syn_xu_bit": ("rtl/sx_syn.v", ".itr_xu_delta(syn_xu_delta[SX_SYN_W*lane+:SX_SYN_W]),",
                   ".itr_xu_delta(syn_xu_delta[SX_SYN_W*lane+:SX_SYN_W] & ~{31'd0, lane == 21}),"),
    # Delay line one cycle short
    "dly_short": ("rtl/sx_dat_dly.v", "localparam LAG = DELAY - 1;", "localparam LAG = DELAY - 2;"),
}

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
elif fault == "wb_refused":
    # The write-back adds the own contribution of slot 2 whenever slot 0 is
    # admitted, whether slot 2 was admitted, refused or empty
    edit("rtl/sx_itr.v", "        if (adm_valid[SLOTS*e+k]) begin",
         "        if (adm_valid[SLOTS*e+k] || (k == 2 && adm_valid[SLOTS*e])) begin")
elif fault == "valid_slip":
    # Output valid leaves one cycle ahead of its word
    edit("rtl/sx_dat.v", "assign sys_rx_valid = dat_rd_valid_q4;",
         "assign sys_rx_valid = dat_rd_valid_q3;")
elif fault in ONE_LINE:
    edit(*ONE_LINE[fault])
else:
    sys.exit(f"planted.sh: unknown fault {fault}")
EOF

git -C "${root}" diff --no-index --stat "${root}/rtl" "${copy}/rtl" || true

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
# The test is expected to fail, so its status is reported, not returned. The
# sx_itr unit bench runs on past its first failed assertion here, so that
# every assertion that fires is counted.
status=0
ITR_SIM_ARGS="+verilator+error+limit+1000000" \
  make -k -C "${copy}" TB_JOBS=2 ITR_JOBS=2 ITR_PAIRS="4,4" DAT_JOBS=2 ILVSYN_JOBS=1 \
  "${target}" > "${copy}/planted.log" 2>&1 || status=$?
echo "planted.sh: ${fault} ${target} exit ${status}"

# Failed evaluations of each assertion, from the simulation logs of the run or,
# for benches that print to the terminal, from the make output
mapfile -t logs < <(find "${copy}/build" -name '*.log')
if ! grep -qs 'Assertion failed' "${logs[@]}"; then
  logs=("${copy}/planted.log")
fi
grep -ho 'Assertion failed in [^:]*' "${logs[@]}" |
  sed 's/.*\.//' | grep '^a_' | sort | uniq -c | sort -rn | head -n 20 || true
