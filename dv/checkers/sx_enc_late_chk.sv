// =============================================================================
// sx_enc_late_chk.sv : late transmit superframes and page ready flags
// =============================================================================

// =============================================================================
// Encoder
// =============================================================================

module sx_enc_late_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       aln_tx_valid,
    input logic       aln_tx_sfs,
    input logic       syn_done,
    input logic       enc_solve_start_q,
    input logic       solve_page,
    input logic [1:0] par_page_ready,
    input logic       mux_page_done,
    input logic       mux_done_page,
    input logic       enc_tx_late
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam int FIRST_FEC_WORD = SX_INFO_HALVES / 2;
  localparam int START_TO_FLAG = SX_ENC_SOLVE_LAT + SX_ENC_FLAG_LAT;

  longint now;

  // Input edges of words 119 and 2039 of every superframe
  int     sf_seq;
  int     in_word;
  longint first_fec_at [int];
  longint last_word_at [int];
  int     verdict_queue[$];

  // Solve of the superframe in progress
  logic       rem_final;
  longint     syn_done_at;
  longint     start_at;
  logic       start_page;
  logic       flag_due;
  longint     last_in_at;
  longint     start_slack_min;
  int         late_count;
  longint     span_max;
  logic [1:0] ready_prev;
  logic [1:0] ready_rose;

  assign ready_rose = par_page_ready & ~ready_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now             <= 0;
      sf_seq          <= -1;
      in_word         <= -1;
      rem_final       <= 1'b0;
      flag_due        <= 1'b0;
      ready_prev      <= 2'b00;
      start_slack_min <= 1 << 30;
      late_count      <= 0;
      span_max        <= 0;
      first_fec_at.delete();
      last_word_at.delete();
      verdict_queue.delete();
    end else begin
      now        <= now + 1;
      ready_prev <= par_page_ready;

      // Input side
      if (aln_tx_valid && aln_tx_sfs) begin
        sf_seq  <= sf_seq + 1;
        in_word <= 1;
      end else if (aln_tx_valid && in_word >= 0 && in_word < SX_SF_WORDS) begin
        in_word <= in_word + 1;
        if (in_word == FIRST_FEC_WORD) begin
          first_fec_at[sf_seq] = now;
          verdict_queue.push_back(sf_seq);
        end
        if (in_word == SX_SF_WORDS - 1) begin
          last_word_at[sf_seq] = now;
          last_in_at <= now;
          if (first_fec_at.exists(sf_seq) && now - first_fec_at[sf_seq] > span_max) begin
            span_max <= now - first_fec_at[sf_seq];
          end
        end
      end

      // Remainders final before the solve starts
      if (syn_done) begin
        rem_final   <= 1'b1;
        syn_done_at <= now;
      end
      if (enc_solve_start_q) begin
        rem_final  <= 1'b0;
        start_at   <= now;
        start_page <= ~solve_page;
        flag_due   <= 1'b1;
        if (now - syn_done_at < start_slack_min) start_slack_min <= now - syn_done_at;
      end

      if (|ready_rose) flag_due <= 1'b0;

      // Verdict of the oldest superframe at its first FEC field
      if (verdict_queue.size() != 0 &&
          first_fec_at[verdict_queue[0]] + SX_ENC_DELAY == now) begin
        if (enc_tx_late) late_count <= late_count + 1;
        first_fec_at.delete(verdict_queue[0]);
        if (last_word_at.exists(verdict_queue[0])) last_word_at.delete(verdict_queue[0]);
        void'(verdict_queue.pop_front());
      end
    end
  end

  // Expected verdict at this edge, from the input edges alone
  logic verdict_now;
  logic late_expected;
  logic span_at_limit;

  always_comb begin
    verdict_now   = 1'b0;
    late_expected = 1'b0;
    span_at_limit = 1'b0;
    if (verdict_queue.size() != 0) begin
      if (first_fec_at[verdict_queue[0]] + SX_ENC_DELAY == now) begin
        verdict_now = 1'b1;
        if (!last_word_at.exists(verdict_queue[0])) begin
          late_expected = 1'b1;
        end else begin
          late_expected = (last_word_at[verdict_queue[0]] - first_fec_at[verdict_queue[0]]) >
              SX_TX_LATE_SPAN;
          span_at_limit = (last_word_at[verdict_queue[0]] - first_fec_at[verdict_queue[0]]) ==
              SX_TX_LATE_SPAN;
        end
      end
    end
  end

  final begin
    $display("ENC_LATE_CHK late=%0d span_max=%0d start_slack_min=%0d", late_count, span_max,
             start_slack_min);
  end

  // ---------------------------------------------------------------------------
  // Port rule
  // ---------------------------------------------------------------------------

  a_late_rule :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_now |-> (enc_tx_late == late_expected))
  else $error("late verdict %0d, expected %0d", enc_tx_late, late_expected);

  a_late_only_at_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) enc_tx_late |-> verdict_now);

  // ---------------------------------------------------------------------------
  // Tail, solve and flags
  // ---------------------------------------------------------------------------

  a_rem_final_before_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_solve_start_q |-> (rem_final && !syn_done));

  a_one_syn_done_per_solve :
  assert property (@(posedge clk) disable iff (!rst_n) syn_done |-> !rem_final);

  a_tail_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_solve_start_q |-> (now == last_in_at + SX_ENC_TAIL));

  a_page_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_solve_start_q |-> !par_page_ready[~solve_page]);

  a_flag_after_solve :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ready_rose) |-> (flag_due && ready_rose[start_page] && !ready_rose[~start_page] &&
      now == start_at + START_TO_FLAG));

  a_flag_set_by_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      mux_page_done |-> par_page_ready[mux_done_page]);

  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) enc_tx_late);

  c_on_time_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) span_at_limit && !enc_tx_late);

endmodule

// =============================================================================
// Solver read requests
// =============================================================================

module sx_enc_solve_req_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         solve_issue_q,
    input logic [  8:0] solve_issue_cnt_q,
    input logic [ 31:0] solve_rd_req,
    input logic [287:0] solve_rd_row
);

  localparam int LANES = 32;

  logic issue;
  assign issue = solve_issue_q && (solve_issue_cnt_q[4:1] == 4'd0);

  // Every lane copy of the read sequence follows the shared one
  a_lane_requests :
  assert property (@(posedge clk) disable iff (!rst_n) solve_rd_req == {LANES{issue}});

  a_idle_count_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !solve_issue_q |-> (solve_issue_cnt_q == 9'd0));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        solve_rd_row[9*lane+:9] == {solve_issue_cnt_q[8:5], solve_issue_cnt_q[0], 4'(lane)});
  end

endmodule

// =============================================================================
// Registers
// =============================================================================

module sx_csr_tx_late_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       enc_tx_late,
    input logic [9:0] csr_alarm_q
);

  a_tx_late_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) enc_tx_late |=> csr_alarm_q[9]);

endmodule

bind sx_enc sx_enc_late_chk u_enc_late_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .aln_tx_valid     (aln_tx_valid),
    .aln_tx_sfs       (aln_tx_sfs),
    .syn_done         (syn_done),
    .enc_solve_start_q(enc_solve_start_q),
    .solve_page       (solve_page),
    .par_page_ready   (par_page_ready),
    .mux_page_done    (mux_page_done),
    .mux_done_page    (mux_done_page),
    .enc_tx_late      (enc_tx_late)
);

bind sx_enc_solve sx_enc_solve_req_chk u_enc_solve_req_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .solve_issue_q    (solve_issue_q),
    .solve_issue_cnt_q(solve_issue_cnt_q),
    .solve_rd_req     (solve_rd_req),
    .solve_rd_row     (solve_rd_row)
);

bind sx_csr sx_csr_tx_late_chk u_csr_tx_late_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .enc_tx_late(enc_tx_late),
    .csr_alarm_q(csr_alarm_q)
);
