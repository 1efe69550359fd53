#!/usr/bin/env bash
# =============================================================================
# run_formal_planted.sh : line interface proofs on planted faults
# =============================================================================
# usage: scripts/run_formal_planted.sh [FAULT...]
#
# The faults are deliberate test bugs. Each is applied to a copy of the
# committed tree under build/formal/planted/<fault>/, never to the working
# tree. Every line interface fault must end its prove task in FAIL or
# UNKNOWN. Every fault of the decoder core table must end its prove task in
# FAIL or UNKNOWN and its bmc task in FAIL.
set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
work="${root}/build/formal/planted"
export TMPDIR=/tmp

# -----------------------------------------------------------------------------
# Fault table: name, harness, file, old text, new text
# -----------------------------------------------------------------------------
faults=(
  "full_late#sx_lif_afifo#rtl/sx_lif_afifo.v#(afifo_wr_level == DEPTH[PTR_W-1:0]);#(afifo_wr_level == DEPTH[PTR_W-1:0] + 1'b1);"
  "wr_gray_bits#sx_lif_afifo#rtl/sx_lif_afifo.v#afifo_wr_bin_next ^ (afifo_wr_bin_next >> 1);#afifo_wr_bin_next ^ (afifo_wr_bin_q >> 1);"
  "rd_gray_lag#sx_lif_afifo#rtl/sx_lif_afifo.v#afifo_rd_gray_q <= afifo_rd_gray_next;#afifo_rd_gray_q <= afifo_rd_bin_q ^ (afifo_rd_bin_q >> 1);"
  "rd_sel_reverse#sx_lif_afifo#rtl/sx_lif_afifo.v#rd_sel_q <= {rd_sel_q[DEPTH-2:0], rd_sel_q[DEPTH-1]};#rd_sel_q <= {rd_sel_q[0], rd_sel_q[DEPTH-1:1]};"
  "wr_gray_reset_one#sx_lif_afifo#rtl/sx_lif_afifo.v#afifo_wr_gray_q <= {PTR_W{1'b0}};#afifo_wr_gray_q <= {{(PTR_W - 1) {1'b0}}, 1'b1};"
  "dsk_read_any#sx_lif_dsk#rtl/sx_lif_dsk.v#assign dsk_rd_en = dsk_active && (&dsk_nonempty);#assign dsk_rd_en = dsk_active && (|dsk_nonempty);"
  "dsk_level_both#sx_lif_dsk#rtl/sx_lif_dsk.v#end else if (!dsk_wr_en[buf_lane] && dsk_rd_en) begin#end else if (dsk_rd_en) begin"
  "dsk_not_open#sx_lif_dsk#rtl/sx_lif_dsk.v#&& (dsk_open_q[lane] ||#&& (1'b0 ||"
  "dsk_full_late#sx_lif_dsk#rtl/sx_lif_dsk.v#== LEVEL_FULL);#== LEVEL_FULL + 1'b1);"
  "dsk_fcnt_unchecked#sx_lif_dsk_frame#rtl/sx_lif_dsk.v#!((&dsk_rd_sof) && dsk_fcnt_same);#!(&dsk_rd_sof);"
  "dsk_sof_partial#sx_lif_dsk_frame#rtl/sx_lif_dsk.v#((|dsk_rd_sof) || dsk_first_read)#(dsk_first_read)"
  "rxm_fill_short#sx_lif_rxm#rtl/sx_lif_rxm.v#(rxm_fill_cnt_q == FILL_WORDS);#(rxm_fill_cnt_q == FILL_WORDS - 1'b1);"
  "rxm_no_restart#sx_lif_rxm#rtl/sx_lif_rxm.v#if (rxm_loss) begin#if (1'b0) begin"
  "rxm_rate_early#sx_lif_rxm#rtl/sx_lif_rxm.v#? rxm_xor_valid_q : rxm_tick_q;#? rxm_xor_valid_q : rxm_acc_sum[RATE_W];"
  "lane_found_late#sx_lif_lane#rtl/sx_lif_lane.v#assign lane_found_s3 = lane_at_zero_s3 && lane_good_s3;#assign lane_found_s3 = lane_at_one_s3 && lane_good_s3;"
  "lane_mfas_off#sx_lif_lane#rtl/sx_lif_lane.v#(lane_take_mfas_s3 ^ lane_mfas_mask) + MFAS_STEP;#(lane_take_mfas_s3 ^ lane_mfas_mask) + MFAS_STEP + 1'b1;"
  "lane_idle_early#sx_lif_lane#rtl/sx_lif_lane.v#(lane_idle_q == ACT_LIMIT - 1'b1);#(lane_idle_q == 7'd1);"
)

# -----------------------------------------------------------------------------
# Decoder core faults: name, harness, prove task, bmc task, file, then pairs
# of old and new text applied in order (\n stands for a new line)
# -----------------------------------------------------------------------------
core_faults=(
  "xu_drop#sx_itr#cross#bmc#rtl/sx_itr.v#assign itr_xu_req[gb] = xq_pop_valid[gb] && !xu_code_q;#assign itr_xu_req[gb] = xq_pop_valid[gb] && !xu_code_q && (gb != 3);"
  "flip_double#sx_itr#own#bmc#rtl/sx_itr.v#    for (gl = 0; gl < NF; gl = gl + 1) begin : g_flip\n#    for (gl = 0; gl < NF; gl = gl + 1) begin : g_flip\n      wire dup_flip = adm_valid[0] && !adm_valid[NF-1];\n      wire [NF*PAY_W-1:0] flip_pay = dup_flip ? {adm_pay[0+:PAY_W], adm_pay[0+:(NF-1)*PAY_W]} : adm_pay;\n#adm_pay[PAY_W*gl+8+1+XQ_W+:SX_SF_WORD_W]#flip_pay[PAY_W*gl+8+1+XQ_W+:SX_SF_WORD_W]#adm_pay[PAY_W*gl+1+XQ_W+:8]#flip_pay[PAY_W*gl+1+XQ_W+:8]#adm_pay[PAY_W*gl+XQ_W];#flip_pay[PAY_W*gl+XQ_W];#assign itr_flip_valid = adm_valid;#assign itr_flip_valid = adm_valid | {adm_valid[0] && !adm_valid[NF-1], {(NF - 1) {1'b0}}};"
  "wb_refused#sx_itr#own#bmc#rtl/sx_itr.v#        if (adm_valid[SLOTS*e+k]) begin#        if (adm_valid[SLOTS*e+k] || (k == 2 && adm_valid[SLOTS*e])) begin"
  "valid_slip#sx_rxc#prove#bmc#rtl/sx_dat.v#assign sys_rx_valid = dat_rd_valid_q4;#assign sys_rx_valid = dat_rd_valid_q3;"
)

selected=("$@")
failed=0

for entry in "${faults[@]}"; do
  IFS='#' read -r name harness file old new <<< "${entry}"
  if [[ ${#selected[@]} -gt 0 && " ${selected[*]} " != *" ${name} "* ]]; then
    continue
  fi

  # ---------------------------------------------------------------------------
  # Copy and fault
  # ---------------------------------------------------------------------------
  copy="${work}/${name}"
  rm -rf "${copy}"
  mkdir -p "${copy}/build"
  git -C "${root}" archive HEAD | tar -x -C "${copy}"
  if ! python3 - "${copy}/${file}" "${old}" "${new}" << 'PY'; then
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"run_formal_planted: {path}: expected one match of {old!r}")
open(path, "w").write(text.replace(old, new))
PY
    echo "planted: ${name}: ERROR, fault not applied"
    failed=$((failed + 1))
    continue
  fi

  # ---------------------------------------------------------------------------
  # Prove and bmc tasks
  # ---------------------------------------------------------------------------
  line="planted: ${name}"
  for task in prove bmc; do
    dir="${copy}/build/${task}"
    start=$(date +%s)
    (cd "${copy}/formal" && timeout 600 sby -f -d "${dir}" "${harness}.sby" "${task}") \
      > "${dir}.log" 2>&1
    elapsed=$(($(date +%s) - start))
    status="MISSING"
    if [[ -f "${dir}/status" ]]; then
      status=$(awk 'NR == 1 { print $1 }' "${dir}/status")
    fi
    # Every failed assertion, by label or by its source line
    where=""
    while read -r place; do
      if [[ "${place}" == *:* ]]; then
        src=${place%%:*}
        num=${place#*:}
        num=${num%%.*}
        place="line ${num} $(sed -n "${num}p" "${copy}/formal/${src}" | sed 's/^ *//')"
      fi
      where+=" [${place}]"
    done < <(grep -oE "Assert failed in [^:]+: [^ ]+" "${dir}.log" | sed 's/.*: //' | sort -u)
    line+=" | ${task} ${status} ${elapsed} s${where}"
    # A fault is found when the proof fails or its induction step fails.
    # A pass, an error or a time-out is not.
    if [[ "${task}" == "prove" && "${status}" != "FAIL" && "${status}" != "UNKNOWN" ]]; then
      failed=$((failed + 1))
    fi
  done
  echo "${line}"
done

# -----------------------------------------------------------------------------
# Decoder core faults
# -----------------------------------------------------------------------------
# The prove task only shows that the fault breaks the proof. The bmc task of
# the same harness must then give a trace from reset.
for entry in "${core_faults[@]}"; do
  IFS='#' read -r name harness prove_task bmc_task file edits <<< "${entry}"
  if [[ ${#selected[@]} -gt 0 && " ${selected[*]} " != *" ${name} "* ]]; then
    continue
  fi

  copy="${work}/${name}"
  rm -rf "${copy}"
  mkdir -p "${copy}/build"
  git -C "${root}" archive HEAD | tar -x -C "${copy}"
  if ! python3 - "${copy}/${file}" "${edits}" << 'PY'; then
import sys
path, edits = sys.argv[1:3]
fields = [field.replace("\\n", "\n") for field in edits.split("#")]
if len(fields) % 2:
    sys.exit(f"run_formal_planted: {path}: odd number of edit fields")
text = open(path).read()
for old, new in zip(fields[0::2], fields[1::2]):
    if text.count(old) != 1:
        sys.exit(f"run_formal_planted: {path}: expected one match of {old!r}")
    text = text.replace(old, new)
open(path, "w").write(text)
PY
    echo "planted: ${name}: ERROR, fault not applied"
    failed=$((failed + 1))
    continue
  fi

  line="planted: ${name}"
  for task in "${prove_task}" "${bmc_task}"; do
    dir="${copy}/build/${task}"
    start=$(date +%s)
    (cd "${copy}/formal" && timeout 3600 sby -f -d "${dir}" "${harness}.sby" "${task}") \
      > "${dir}.log" 2>&1
    elapsed=$(($(date +%s) - start))
    status="MISSING"
    if [[ -f "${dir}/status" ]]; then
      status=$(awk 'NR == 1 { print $1 }' "${dir}/status")
    fi
    where=$(grep -oE "Assert failed in [^:]+: [^ ]+" "${dir}.log" | sed 's/.*: //' | sort -u |
      tr '\n' ' ')
    step=$(grep -oE "BMC failed! .*|failed assertion .* step [0-9]+|Assert failed .* step [0-9]+" \
      "${dir}.log" | head -1)
    line+=" | ${task} ${status} ${elapsed} s ${where}${step:+(${step})}"
    if [[ "${task}" == "${prove_task}" && "${status}" != "FAIL" && "${status}" != "UNKNOWN" ]]; then
      failed=$((failed + 1))
    fi
    if [[ "${task}" == "${bmc_task}" && "${status}" != "FAIL" ]]; then
      failed=$((failed + 1))
    fi
  done
  echo "${line}"
done

echo "planted: ${failed} faults not found"
[[ ${failed} -eq 0 ]]
