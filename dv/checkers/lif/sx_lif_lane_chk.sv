// =============================================================================
// sx_lif_lane_chk.sv : lane lock, frame start and event assertions
// =============================================================================

module sx_lif_lane_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rxq_valid,
    input logic        lane_valid,
    input logic        lane_sof,
    input logic [ 7:0] lane_fcnt,
    input logic        lane_locked,
    input logic [ 1:0] lane_id,
    input logic        lane_active,
    input logic        lane_loss,
    input logic        lane_slip,
    input logic        lane_bad_marker,
    input logic        lane_inactive,
    input logic [ 1:0] lane_state,
    input logic [10:0] lane_pos
);

  localparam int FrameWords = 510;
  localparam int LatencyCycles = 4;
  localparam logic [1:0] StateLock = 2'd2;
  localparam logic [10:0] PosOne = 11'd1;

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
  assert property (@(posedge clk) disable iff (!rst_n) lane_locked == (lane_state == StateLock))
  else $error("a_locked_is_lock: locked %0b in state %0d", lane_locked, lane_state);

  a_valid_locked :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> lane_locked)
  else $error("a_valid_locked: word out of lock");

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lane_sof |-> lane_valid)
  else $error("a_sof_valid: frame start without a word");

  a_every_word_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_locked |-> (lane_valid == $past(
      rxq_valid, LatencyCycles
  )))
  else
    $error(
        "a_every_word_in_lock: valid %0b, word taken four cycles ago %0b",
        lane_valid,
        $past(
            rxq_valid, LatencyCycles
        )
    );

  a_lock_starts_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_valid && !seen_sof_q) |-> lane_sof)
  else $error("a_lock_starts_frame: first word of a lock without frame start");

  a_sof_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid && seen_sof_q) |-> (lane_sof == (words_q == FrameWords)))
  else $error("a_sof_period: sof %0b after %0d words", lane_sof, words_q);

  a_fcnt_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_sof && seen_sof_q) |-> (lane_fcnt == fcnt_q + 8'd1))
  else $error("a_fcnt_step: frame count %0d after %0d", lane_fcnt, fcnt_q);

  a_id_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_locked && $past(
      lane_locked
  )) |-> $stable(
      lane_id
  ))
  else $error("a_id_stable: lane number %0d changed in lock", lane_id);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  a_loss_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_loss |=> !lane_loss)
  else $error("a_loss_one_cycle: loss longer than a cycle");

  a_slip_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_slip |=> !lane_slip)
  else $error("a_slip_one_cycle: slip longer than a cycle");

  a_bad_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_bad_marker |=> !lane_bad_marker)
  else $error("a_bad_one_cycle: bad marker longer than a cycle");

  a_inactive_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lane_inactive |=> !lane_inactive)
  else $error("a_inactive_one_cycle: inactive longer than a cycle");

  a_loss_leaves_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_loss |-> (!lane_locked && $past(
      lane_locked
  )))
  else
    $error("a_loss_leaves_lock: loss with locked %0b, before %0b", lane_locked, $past(lane_locked));

  a_unlock_is_loss :
  assert property (@(posedge clk) disable iff (!rst_n) (!lane_locked && $past(
      lane_locked
  )) |-> lane_loss)
  else $error("a_unlock_is_loss: lock left without loss");

  a_slip_loses_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_slip |-> lane_loss)
  else $error("a_slip_loses_lock: slip without loss");

  // A slip is decided at the marker word or the word after it, never before
  a_slip_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n) lane_slip |-> ($past(lane_pos) <= PosOne))
  else $error("a_slip_at_marker: slip decided at marker count %0d", $past(lane_pos));

  a_bad_from_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lane_bad_marker |-> $past(lane_locked))
  else $error("a_bad_from_lock: bad marker out of lock");

  a_inactive_clears_active :
  assert property (@(posedge clk) disable iff (!rst_n) lane_inactive |-> (!lane_active && $past(
      lane_active
  )))
  else
    $error(
        "a_inactive_clears_active: inactive with active %0b, before %0b",
        lane_active,
        $past(
            lane_active
        )
    );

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
    .lane_state     (lane_state_q),
    .lane_pos       (lane_pos_q)
);
