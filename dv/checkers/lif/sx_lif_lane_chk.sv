// =============================================================================
// sx_lif_lane_chk.sv : lane lock, frame start and event assertions
// =============================================================================

module sx_lif_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       rxq_valid,
    input logic       lane_valid,
    input logic       lane_sof,
    input logic [7:0] lane_fcnt,
    input logic       lane_locked,
    input logic [1:0] lane_id,
    input logic       lane_active,
    input logic       lane_loss,
    input logic       lane_slip,
    input logic       lane_bad_marker,
    input logic       lane_inactive,
    input logic [1:0] lane_state
);

  localparam int FrameWords = 510;
  localparam int LatencyCycles = 4;
  localparam logic [1:0] StateLock = 2'd2;

  // ---------------------------------------------------------------------------
  // Reference frame counter
  // ---------------------------------------------------------------------------

  logic              seen_sof_q;
  int unsigned       words_q;
  logic        [7:0] fcnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_sof_q <= 1'b0;
      words_q    <= 0;
      fcnt_q     <= '0;
    end else if (!lane_locked) begin
      seen_sof_q <= 1'b0;
      words_q    <= 0;
    end else if (lane_valid) begin
      if (lane_sof) begin
        seen_sof_q <= 1'b1;
        words_q    <= 1;
        fcnt_q     <= lane_fcnt;
      end else begin
        words_q <= words_q + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lock and output words
  // ---------------------------------------------------------------------------

  a_locked_is_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_locked == (lane_state == StateLock));

  a_valid_locked :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> lane_locked);

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_sof |-> lane_valid);

  a_every_word_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_locked |-> (lane_valid == $past(
      rxq_valid, LatencyCycles
  )));

  a_lock_starts_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid && !seen_sof_q) |-> lane_sof);

  a_sof_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid && seen_sof_q) |-> (lane_sof == (words_q == FrameWords)));

  a_fcnt_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_sof && seen_sof_q) |-> (lane_fcnt == fcnt_q + 8'd1));

  a_id_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_locked && $past(
      lane_locked
  )) |-> $stable(
      lane_id
  ));

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  a_loss_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_loss |=> !lane_loss);

  a_slip_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_slip |=> !lane_slip);

  a_bad_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_bad_marker |=> !lane_bad_marker);

  a_inactive_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_inactive |=> !lane_inactive);

  a_loss_leaves_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_loss |-> (!lane_locked && $past(
      lane_locked
  )));

  a_unlock_is_loss :
  assert property (@(posedge clk) disable iff (!rst_n) (!lane_locked && $past(
      lane_locked
  )) |-> lane_loss);

  a_slip_loses_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_slip |-> lane_loss);

  a_bad_from_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_bad_marker |-> $past(lane_locked));

  a_inactive_clears_active :
  assert property (@(posedge clk) disable iff (!rst_n) lane_inactive |-> (!lane_active && $past(
      lane_active
  )));

endmodule

bind sx_lif_lane sx_lif_lane_chk u_sx_lif_lane_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rxq_valid      (rxq_valid),
    .lane_valid     (lane_valid),
    .lane_sof       (lane_sof),
    .lane_fcnt      (lane_fcnt),
    .lane_locked    (lane_locked),
    .lane_id        (lane_id),
    .lane_active    (lane_active),
    .lane_loss      (lane_loss),
    .lane_slip      (lane_slip),
    .lane_bad_marker(lane_bad_marker),
    .lane_inactive  (lane_inactive),
    .lane_state     (lane_state_q)
);
