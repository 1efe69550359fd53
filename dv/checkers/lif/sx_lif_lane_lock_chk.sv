// =============================================================================
// sx_lif_lane_lock_chk.sv : candidate decided within one marker period
// =============================================================================

module sx_lif_lane_lock_chk #(
    parameter PERIOD = 2040
) (
    input logic       clk,
    input logic       rst_n,
    input logic       rxq_valid,
    input logic [1:0] lane_state_q,
    input logic       srch_valid,
    input logic       lane_take_s3
);

  localparam int Bound = PERIOD + 5;
  localparam logic [1:0] StateConfirm = 2'd1;

  // ---------------------------------------------------------------------------
  // Words since the candidate was taken
  // ---------------------------------------------------------------------------

  // The first marker of a hunt depends on the input, so only the second half
  // of the lock bound of the formal proof is checked here: a candidate is
  // confirmed or given up within one marker period and the search pipeline.
  int unsigned words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= 0;
    end else if (srch_valid && lane_take_s3) begin
      words_q <= 0;
    end else if (rxq_valid && lane_state_q == StateConfirm && words_q < Bound) begin
      words_q <= words_q + 1;
    end
  end

  a_confirm_in_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_state_q == StateConfirm) |-> (words_q < Bound))
  else $error("a_confirm_in_period: candidate open after %0d words", words_q);

endmodule

bind sx_lif_lane sx_lif_lane_lock_chk u_sx_lif_lane_lock_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rxq_valid   (rxq_valid),
    .lane_state_q(lane_state_q),
    .srch_valid  (srch_valid),
    .lane_take_s3(lane_take_s3)
);
