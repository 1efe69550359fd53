// =============================================================================
// sx_lif_lane.v : lane bit aligner and marker lock
// =============================================================================

module sx_lif_lane (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rxq_valid,
    input  wire [63:0] rxq_data,
    input  wire        rxq_ovf,
    input  wire        ctrl_descr_en,
    output wire        lane_valid,
    output wire [63:0] lane_data,
    output wire        lane_sof,
    output wire [ 7:0] lane_fcnt,
    output wire        lane_locked,
    output wire [ 1:0] lane_id,
    output wire        lane_active,
    output wire        lane_loss,
    output wire        lane_slip,
    output wire        lane_bad_marker,
    output wire        lane_inactive
);

  `include "sx_lif_params.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam OFFSET_W = SX_LIF_OFFSET_W;
  localparam FAS_W = SX_LIF_FAS_BITS;
  localparam MFAS_W = 8;
  localparam FCNT_W = SX_LIF_FCNT_W;
  localparam IDX_W = SX_LIF_LANE_IDX_W;
  localparam POS_W = SX_LIF_MF_W;
  localparam ACT_W = SX_LIF_ACT_W;
  localparam MISS_W = 3;
  localparam COUNT_IN_W = 64;
  localparam COUNT_W = 3;
  localparam DIGIT_W = 2;
  localparam DIGITS = OFFSET_W / DIGIT_W;
  localparam SEL_W = 1 << DIGIT_W;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_HUNT = 2'd0;
  localparam [STATE_W-1:0] ST_CONFIRM = 2'd1;
  localparam [STATE_W-1:0] ST_LOCK = 2'd2;

  localparam [POS_W-1:0] POS_ZERO = 0;
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [POS_W-1:0] POS_TWO = 2;
  localparam [POS_W-1:0] POS_LAST = SX_LIF_MARKER_PERIOD - 1;
  localparam [POS_W-1:0] POS_FRAME_1 = SX_LIF_LANE_FRAME;
  localparam [POS_W-1:0] POS_FRAME_2 = 2 * SX_LIF_LANE_FRAME;
  localparam [POS_W-1:0] POS_FRAME_3 = 3 * SX_LIF_LANE_FRAME;
  localparam [MFAS_W-1:0] MFAS_STEP = SX_LIF_MFAS_STEP;
  localparam [MISS_W-1:0] MISS_LAST = SX_LIF_LOSS_MISSES - 1;
  localparam [ACT_W-1:0] ACT_LIMIT = SX_LIF_ACT_LIMIT;
  localparam [COUNT_W-1:0] COUNT_SAT = SX_LIF_FAS_TOL + 1;

  // Offset as one-hot base-4 digits for the data shifter
  function [DIGITS*SEL_W-1:0] offset_sel;
    input [OFFSET_W-1:0] offset;
    integer d;
    begin
      for (d = 0; d < DIGITS; d = d + 1) begin
        offset_sel[SEL_W*d+:SEL_W] = {{(SEL_W - 1) {1'b0}}, 1'b1} << offset[DIGIT_W*d+:DIGIT_W];
      end
    end
  endfunction

  // Ones of a vector, saturated just above the FAS tolerance, summed as a
  // balanced tree so that the depth is six small adds.
  function [COUNT_W-1:0] count_sat;
    input [COUNT_IN_W-1:0] bits;
    reg [COUNT_IN_W*COUNT_W-1:0] level;
    reg [COUNT_W:0] sum;
    integer width;
    integer i;
    begin
      for (i = 0; i < COUNT_IN_W; i = i + 1) begin
        level[COUNT_W*i+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, bits[i]};
      end
      for (width = COUNT_IN_W >> 1; width > 0; width = width >> 1) begin
        for (i = 0; i < width; i = i + 1) begin
          sum = {1'b0, level[COUNT_W*2*i+:COUNT_W]} + {1'b0, level[COUNT_W*(2*i+1)+:COUNT_W]};
          level[COUNT_W*i+:COUNT_W] = (sum > {1'b0, COUNT_SAT}) ? COUNT_SAT : sum[COUNT_W-1:0];
        end
      end
      count_sat = level[0+:COUNT_W];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Activity watchdog
  // ---------------------------------------------------------------------------

  // The lane starts inactive and becomes active with its first word, so the
  // reset itself raises no event.
  reg              lane_active_q;
  reg  [ACT_W-1:0] lane_idle_q;

  wire             lane_idle_fire;

  assign lane_idle_fire = !rxq_valid && (lane_idle_q == ACT_LIMIT - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_active_q <= 1'b0;
      lane_idle_q   <= ACT_LIMIT;
    end else if (rxq_valid) begin
      lane_active_q <= 1'b1;
      lane_idle_q   <= {ACT_W{1'b0}};
    end else if (lane_idle_q != ACT_LIMIT) begin
      lane_active_q <= !lane_idle_fire;
      lane_idle_q   <= lane_idle_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Restart sources
  // ---------------------------------------------------------------------------

  reg               lane_descr_q;

  wire              lane_descr_change;
  wire              lane_restart;
  wire [MFAS_W-1:0] lane_mfas_mask;

  // The enable resets to its CTRL reset value, so leaving reset is no change.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_descr_q <= 1'b1;
    end else begin
      lane_descr_q <= ctrl_descr_en;
    end
  end

  assign lane_descr_change = (ctrl_descr_en != lane_descr_q);
  assign lane_restart = rxq_ovf || lane_descr_change || lane_idle_fire;
  assign lane_mfas_mask = {MFAS_W{lane_descr_q}} & SX_LIF_MFAS_MASK;

  // ---------------------------------------------------------------------------
  // Search
  // ---------------------------------------------------------------------------

  // The shifter in stage 2 sees a new offset one or two words after the
  // candidate that set it. No word in between is checked or passed on,
  // because the next check is a marker period later and LOCK follows it.
  reg  [    OFFSET_W-1:0] lane_offset_q;
  reg  [DIGITS*SEL_W-1:0] lane_offset_sel_q;

  wire                    srch_valid;
  wire                    srch_hit;
  wire [    OFFSET_W-1:0] srch_hit_offset;
  wire [      MFAS_W-1:0] srch_hit_mfas;
  wire [      LANE_W-1:0] srch_data;

  sx_lif_lane_srch u_srch (
      .clk            (clk),
      .rst_n          (rst_n),
      .rxq_valid      (rxq_valid),
      .rxq_data       (rxq_data),
      .srch_lock_sel  (lane_offset_sel_q),
      .srch_valid     (srch_valid),
      .srch_hit       (srch_hit),
      .srch_hit_offset(srch_hit_offset),
      .srch_hit_mfas  (srch_hit_mfas),
      .srch_data      (srch_data)
  );

  // ---------------------------------------------------------------------------
  // Good marker at the locked offset
  // ---------------------------------------------------------------------------

  reg  [ MFAS_W-1:0] lane_mfas_exp_q;

  wire [  FAS_W-1:0] lane_fas_diff_s3;
  wire [COUNT_W-1:0] lane_fas_err_s3;
  wire [ MFAS_W-1:0] lane_mfas_s3;
  wire               lane_good_s3;

  assign lane_fas_diff_s3 = srch_data[LANE_W-1-:FAS_W] ^ SX_LIF_FAS;
  assign lane_fas_err_s3 = count_sat({{(COUNT_IN_W - FAS_W) {1'b0}}, lane_fas_diff_s3});
  assign lane_mfas_s3 = srch_data[LANE_W-1-FAS_W-:MFAS_W] ^ lane_mfas_mask;
  assign lane_good_s3 = (lane_fas_err_s3 < COUNT_SAT) && (lane_mfas_s3 == lane_mfas_exp_q);

  // ---------------------------------------------------------------------------
  // Lock decision
  // ---------------------------------------------------------------------------

  reg  [ STATE_W-1:0] lane_state_q;
  reg  [   POS_W-1:0] lane_pos_q;
  reg  [  MISS_W-1:0] lane_miss_q;
  reg                 lane_pending_q;
  reg                 lane_cand_q;
  reg  [OFFSET_W-1:0] lane_cand_offset_q;
  reg  [  MFAS_W-1:0] lane_cand_mfas_q;

  wire                lane_word_s3;
  wire                lane_hunt_s3;
  wire                lane_confirm_s3;
  wire                lane_lock_s3;
  wire                lane_at_zero_s3;
  wire                lane_at_one_s3;
  wire                lane_at_last_s3;
  wire                lane_at_frame_s3;
  wire                lane_moved_s3;
  wire                lane_hold_s3;
  wire                lane_use_cand_s3;
  wire                lane_slip_s3;
  wire                lane_bad_s3;
  wire                lane_take_s3;
  wire                lane_enter_s3;
  wire                lane_drop_s3;
  wire                lane_pend_s3;
  wire                lane_found_s3;
  reg  [ STATE_W-1:0] lane_state_s3;
  wire                lane_next_lock_s3;

  wire [OFFSET_W-1:0] lane_take_offset_s3;
  wire [  MFAS_W-1:0] lane_take_mfas_s3;
  wire [   POS_W-1:0] lane_take_pos_s3;

  assign lane_word_s3 = srch_valid && !lane_restart;
  assign lane_hunt_s3 = (lane_state_q == ST_HUNT);
  assign lane_confirm_s3 = (lane_state_q == ST_CONFIRM);
  assign lane_lock_s3 = (lane_state_q == ST_LOCK);

  // marker position of this word
  assign lane_at_zero_s3 = (lane_pos_q == POS_ZERO);
  assign lane_at_one_s3 = (lane_pos_q == POS_ONE);
  assign lane_at_last_s3 = (lane_pos_q == POS_LAST);
  assign lane_at_frame_s3 = lane_at_zero_s3 || (lane_pos_q == POS_FRAME_1) ||
      (lane_pos_q == POS_FRAME_2) || (lane_pos_q == POS_FRAME_3);

  // slip and bad marker
  assign lane_moved_s3 = srch_hit && (srch_hit_offset != lane_offset_q);
  assign lane_found_s3 = lane_at_zero_s3 && lane_good_s3;
  assign lane_hold_s3 = lane_lock_s3 && lane_at_last_s3 && srch_hit;
  assign lane_slip_s3 = lane_lock_s3 && ((lane_at_zero_s3 && !lane_good_s3 &&
      (lane_moved_s3 || lane_cand_q)) || (lane_at_one_s3 && lane_pending_q && srch_hit));
  assign lane_bad_s3 = lane_lock_s3 && lane_at_one_s3 && lane_pending_q && !srch_hit;
  assign lane_pend_s3 = lane_lock_s3 && lane_at_zero_s3 && !lane_good_s3 && !lane_moved_s3 &&
      !lane_cand_q;

  // The held candidate is selected without the good-marker check, which is
  // the long path. That is safe because a good marker takes nothing.
  assign lane_use_cand_s3 = lane_at_zero_s3 && lane_cand_q && !lane_moved_s3;
  assign lane_take_offset_s3 = lane_use_cand_s3 ? lane_cand_offset_q : srch_hit_offset;
  assign lane_take_mfas_s3 = lane_use_cand_s3 ? lane_cand_mfas_q : srch_hit_mfas;
  assign lane_take_pos_s3 = lane_use_cand_s3 ? POS_TWO : POS_ONE;

  // A hit at the confirming position that fails the good-marker check
  // becomes the new candidate, whether or not its offset moved.
  assign lane_take_s3 = (lane_hunt_s3 && srch_hit) ||
      (lane_confirm_s3 && lane_at_zero_s3 && !lane_good_s3 && srch_hit) || lane_slip_s3;
  assign lane_enter_s3 = lane_confirm_s3 && lane_found_s3;
  assign lane_drop_s3 = (lane_confirm_s3 && lane_at_zero_s3 && !lane_good_s3 && !srch_hit) ||
      (lane_bad_s3 && (lane_miss_q == MISS_LAST));

  always @* begin
    lane_state_s3 = lane_state_q;
    if (lane_restart) begin
      lane_state_s3 = ST_HUNT;
    end else if (srch_valid) begin
      if (lane_take_s3) begin
        lane_state_s3 = ST_CONFIRM;
      end else if (lane_enter_s3) begin
        lane_state_s3 = ST_LOCK;
      end else if (lane_drop_s3) begin
        lane_state_s3 = ST_HUNT;
      end
    end
  end

  assign lane_next_lock_s3 = (lane_state_s3 == ST_LOCK);

  // ---------------------------------------------------------------------------
  // Lock state
  // ---------------------------------------------------------------------------

  reg [FCNT_W-1:0] lane_fcnt_q;
  reg [ IDX_W-1:0] lane_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_state_q <= ST_HUNT;
    end else begin
      lane_state_q <= lane_state_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_pos_q        <= POS_ZERO;
      lane_offset_q     <= {OFFSET_W{1'b0}};
      lane_offset_sel_q <= offset_sel({OFFSET_W{1'b0}});
      lane_mfas_exp_q   <= {MFAS_W{1'b0}};
      lane_miss_q       <= {MISS_W{1'b0}};
      lane_pending_q    <= 1'b0;
    end else if (lane_restart) begin
      lane_miss_q    <= {MISS_W{1'b0}};
      lane_pending_q <= 1'b0;
    end else if (srch_valid) begin
      if (lane_take_s3) begin
        lane_pos_q        <= lane_take_pos_s3;
        lane_offset_q     <= lane_take_offset_s3;
        lane_offset_sel_q <= offset_sel(lane_take_offset_s3);
        lane_mfas_exp_q   <= (lane_take_mfas_s3 ^ lane_mfas_mask) + MFAS_STEP;
      end else begin
        lane_pos_q <= lane_at_last_s3 ? POS_ZERO : lane_pos_q + 1'b1;
        if (lane_at_zero_s3 && !lane_hunt_s3) begin
          lane_mfas_exp_q <= lane_mfas_exp_q + MFAS_STEP;
        end
      end

      if (lane_take_s3 || lane_drop_s3 || lane_enter_s3 || (lane_lock_s3 && lane_found_s3)) begin
        lane_miss_q <= {MISS_W{1'b0}};
      end else if (lane_bad_s3) begin
        lane_miss_q <= lane_miss_q + 1'b1;
      end

      if (lane_pend_s3) begin
        lane_pending_q <= 1'b1;
      end else if (lane_at_one_s3 || lane_take_s3) begin
        lane_pending_q <= 1'b0;
      end
    end
  end

  // Slip candidate, held from c = 2039 for the marker word only
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_cand_q        <= 1'b0;
      lane_cand_offset_q <= {OFFSET_W{1'b0}};
      lane_cand_mfas_q   <= {MFAS_W{1'b0}};
    end else if (lane_restart) begin
      lane_cand_q <= 1'b0;
    end else if (srch_valid) begin
      lane_cand_q <= lane_hold_s3;
      if (lane_hold_s3) begin
        lane_cand_offset_q <= srch_hit_offset;
        lane_cand_mfas_q   <= srch_hit_mfas;
      end
    end
  end

  // Frame count and lane number, only ever read in lock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_fcnt_q <= {FCNT_W{1'b0}};
      lane_id_q   <= {IDX_W{1'b0}};
    end else if (lane_word_s3 && lane_next_lock_s3) begin
      if (lane_at_zero_s3) begin
        lane_fcnt_q <= lane_mfas_exp_q;
      end else if (lane_at_frame_s3) begin
        lane_fcnt_q <= lane_fcnt_q + 1'b1;
      end
      if (lane_enter_s3) begin
        lane_id_q <= lane_mfas_exp_q[IDX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4 outputs
  // ---------------------------------------------------------------------------

  reg              lane_valid_q4;
  reg              lane_sof_q4;
  reg              lane_loss_q4;
  reg              lane_slip_q4;
  reg              lane_bad_marker_q4;
  reg              lane_inactive_q4;
  reg [LANE_W-1:0] lane_data_q4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q4      <= 1'b0;
      lane_sof_q4        <= 1'b0;
      lane_loss_q4       <= 1'b0;
      lane_slip_q4       <= 1'b0;
      lane_bad_marker_q4 <= 1'b0;
      lane_inactive_q4   <= 1'b0;
    end else begin
      lane_valid_q4      <= lane_word_s3 && lane_next_lock_s3;
      lane_sof_q4        <= lane_word_s3 && lane_next_lock_s3 && lane_at_frame_s3;
      lane_loss_q4       <= lane_lock_s3 && !lane_next_lock_s3;
      lane_slip_q4       <= lane_word_s3 && lane_slip_s3;
      lane_bad_marker_q4 <= lane_word_s3 && lane_bad_s3;
      lane_inactive_q4   <= lane_idle_fire;
    end
  end

  // data, read only with lane_valid
  always @(posedge clk) begin
    lane_data_q4 <= srch_data;
  end

  assign lane_valid = lane_valid_q4;
  assign lane_data = lane_data_q4;
  assign lane_sof = lane_sof_q4;
  assign lane_fcnt = lane_fcnt_q;
  assign lane_locked = (lane_state_q == ST_LOCK);
  assign lane_id = lane_id_q;
  assign lane_active = lane_active_q;
  assign lane_loss = lane_loss_q4;
  assign lane_slip = lane_slip_q4;
  assign lane_bad_marker = lane_bad_marker_q4;
  assign lane_inactive = lane_inactive_q4;

endmodule
