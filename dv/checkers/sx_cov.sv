// =============================================================================
// sx_cov.sv : cover points of the test plan
// =============================================================================

// =============================================================================
// Cross-update FIFO
// =============================================================================

module sx_itr_xq_cov #(
    parameter PUSH_MAX = 10
) (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] slot_used
);

  c_xq_bank_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) slot_used >= 2);

  c_xq_bank_push_max :
  cover property (@(posedge clk) disable iff (!rst_n) slot_used == PUSH_MAX);

endmodule

// =============================================================================
// Admission
// =============================================================================

// Ports are sized for 24 lanes, the most DEC_ENGINES allows
module sx_itr_adm_cov #(
    parameter XQ_DEPTH = 18,
    parameter FQ_DEPTH = 20
) (
    input logic         clk,
    input logic         rst_n,
    input logic [ 23:0] valid_rk,
    input logic [ 95:0] bank_rk,
    input logic [119:0] queue_rk,
    input logic [119:0] bank_rank_rk,
    input logic [119:0] queue_rank_rk,
    input logic [119:0] bank_prev_rk,
    input logic [119:0] queue_prev_rk,
    input logic [ 79:0] xq_count,
    input logic [159:0] dat_fq_level,
    input logic [ 23:0] refuse_rk,
    input logic [ 23:0] refuse_ad
);

  // A queue counts as full for a lane when its lagged level, the requests of
  // the cycle before and the lane's rank reach the depth, which is the test
  // admission makes
  logic xq_full_refused;
  logic fq_full_refused;

  always_comb begin
    xq_full_refused = 1'b0;
    fq_full_refused = 1'b0;
    for (int i = 0; i < 24; i++) begin
      if (valid_rk[i] && refuse_rk[i] && 32'(xq_count[5*bank_rk[4*i+:4]+:5]) +
          32'(bank_prev_rk[5*i+:5]) + 32'(bank_rank_rk[5*i+:5]) >= XQ_DEPTH) begin
        xq_full_refused = 1'b1;
      end
      if (valid_rk[i] && refuse_rk[i] && 32'(dat_fq_level[5*queue_rk[5*i+:5]+:5]) +
          32'(queue_prev_rk[5*i+:5]) + 32'(queue_rank_rk[5*i+:5]) >= FQ_DEPTH) begin
        fq_full_refused = 1'b1;
      end
    end
  end

  c_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_ad != '0);

  c_xq_full_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) xq_full_refused);

  c_fq_full_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) fq_full_refused);

endmodule

// =============================================================================
// Flip queues
// =============================================================================

module sx_dat_fq_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] fq_push_count
);

  c_fq_queue_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) fq_push_count >= 2);

  c_fq_queue_pushes_wide :
  cover property (@(posedge clk) disable iff (!rst_n) fq_push_count > 5);

endmodule

// =============================================================================
// Sequencer
// =============================================================================

module sx_itr_sched_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       start_q,
    input logic [3:0] start_halves_q,
    input logic       start_scan_q,
    input logic       sched_flushed_q,
    input logic [1:0] set_ready,
    input logic       ilv_sf_start,
    input logic       csr_rx_bypass
);

  // A schedule runs its first start_halves_q halves and skips the rest, so
  // half h is skipped when fewer than h + 1 halves run
  c_skip_half_0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd0);

  c_skip_half_1 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd1);

  c_skip_half_2 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd2);

  c_skip_half_3 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd3);

  c_skip_half_4 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd4);

  c_skip_half_5 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd5);

  c_skip_half_6 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd6);

  c_skip_half_7 :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && start_halves_q <= 4'd7);

  c_skip_scan :
  cover property (@(posedge clk) disable iff (!rst_n) start_q && !start_scan_q);

  c_flush :
  cover property (@(posedge clk) disable iff (!rst_n) sched_flushed_q);

  // A set becomes ready no earlier than 2,199 edges after its first word,
  // and the schedule of the set before it ends sooner, so two ready sets
  // would mean a lost schedule. This is an assertion, not a cover point.
  a_one_set_ready :
  assert property (@(posedge clk) disable iff (!rst_n) set_ready != 2'b11);

  // The bit is sampled with ilv_sf_start. A write completing on that edge
  // shows as a new value one edge later.
  c_bypass_write_at_sample :
  cover property (@(posedge clk) disable iff (!rst_n) ilv_sf_start ##1 $changed(csr_rx_bypass));

endmodule

// =============================================================================
// Encoder
// =============================================================================

module sx_enc_cov (
    input logic clk,
    input logic rst_n,
    input logic aln_tx_valid,
    input logic aln_tx_sfs,
    input logic csr_tx_fec_en,
    input logic enc_tx_late
);

  c_tx_late :
  cover property (@(posedge clk) disable iff (!rst_n) enc_tx_late);

  c_fec_en_write_at_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      aln_tx_valid && aln_tx_sfs ##1 $changed(csr_tx_fec_en));

endmodule

// =============================================================================
// Receive aligner
// =============================================================================

module sx_aln_rx_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        aln_valid_q1,
    input logic        aln_oof_q,
    input logic        aln_check_s1,
    input logic        aln_slip_s1,
    input logic [31:0] aln_fas_hit_s1
);

  c_slip :
  cover property (@(posedge clk) disable iff (!rst_n) aln_slip_s1);

  // FAS pattern away from the expected position while in frame
  c_fas_emulated :
  cover property (@(posedge clk) disable iff (!rst_n)
      aln_valid_q1 && !aln_oof_q && !aln_check_s1 && aln_fas_hit_s1 != '0);

endmodule

// =============================================================================
// Top level
// =============================================================================

module sx_top_cov (
    input logic clk,
    input logic rst_n,
    input logic line_rx_valid,
    input logic sys_tx_valid
);

  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(line_rx_valid || sys_tx_valid));

endmodule

// =============================================================================
// Binds
// =============================================================================

// A bench that lacks a bound module resolves its port names outside any
// module, so IMPLICIT is waived for the binds.
/* verilator lint_off IMPLICIT */

bind sx_itr_xq sx_itr_xq_cov #(
    .PUSH_MAX(PUSH_MAX)
) u_sx_itr_xq_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_used(5'(slot_used))
);

bind sx_itr_adm sx_itr_adm_cov #(
    .XQ_DEPTH(XQ_DEPTH),
    .FQ_DEPTH(FQ_DEPTH)
) u_sx_itr_adm_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_rk     (24'(valid_rk)),
    .bank_rk      (96'(bank_rk)),
    .queue_rk     (120'(queue_rk)),
    .bank_rank_rk (120'(bank_rank_rk)),
    .queue_rank_rk(120'(queue_rank_rk)),
    .bank_prev_rk (120'(bank_prev_rk)),
    .queue_prev_rk(120'(queue_prev_rk)),
    .xq_count     (80'(xq_count)),
    .dat_fq_level (160'(dat_fq_level)),
    .refuse_rk    (24'(refuse_rk)),
    .refuse_ad    (24'(refuse_ad))
);

bind sx_dat_fq sx_dat_fq_cov u_sx_dat_fq_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .fq_push_count(5'(fq_push_count))
);

bind sx_itr_sched sx_itr_sched_cov u_sx_itr_sched_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_q        (start_q),
    .start_halves_q (4'(start_halves_q)),
    .start_scan_q   (start_scan_q),
    .sched_flushed_q(sched_flushed_q),
    .set_ready      (2'(set_ready)),
    .ilv_sf_start   (ilv_sf_start),
    .csr_rx_bypass  (csr_rx_bypass)
);

bind sx_enc sx_enc_cov u_sx_enc_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .aln_tx_valid (aln_tx_valid),
    .aln_tx_sfs   (aln_tx_sfs),
    .csr_tx_fec_en(csr_tx_fec_en),
    .enc_tx_late  (enc_tx_late)
);

bind sx_aln_rx sx_aln_rx_cov u_sx_aln_rx_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .aln_valid_q1  (aln_valid_q1),
    .aln_oof_q     (aln_oof_q),
    .aln_check_s1  (aln_check_s1),
    .aln_slip_s1   (aln_slip_s1),
    .aln_fas_hit_s1(32'(aln_head_hit_q1 & aln_tail_hit_s1))
);

bind sx_top sx_top_cov u_sx_top_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .line_rx_valid(line_rx_valid),
    .sys_tx_valid (sys_tx_valid)
);
/* verilator lint_on IMPLICIT */
