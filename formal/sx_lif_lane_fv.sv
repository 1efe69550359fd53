// =============================================================================
// sx_lif_lane_fv.sv : lane lock within two marker periods on clean input
// =============================================================================

module sx_lif_lane_fv (
    input logic        clk,
    input logic        rxq_valid,
    input logic [63:0] rxq_data,
    input logic [ 5:0] offset_pick,
    input logic [10:0] phase_pick,
    input logic [ 7:0] mfas_pick
);

  `include "sx_lif_params.vh"

  // verilog_format: off
  localparam PERIOD = SX_LIF_MARKER_PERIOD;
  localparam POS_W  = SX_LIF_MF_W;
  localparam COUNT_W = 14;
  localparam [COUNT_W-1:0] BOUND = 2 * PERIOD + 5;
  localparam [COUNT_W-1:0] COUNT_MAX = BOUND + 8;
  localparam [7:0] MFAS_STEP = SX_LIF_MFAS_STEP;
  localparam [7:0] MFAS_MASK = SX_LIF_MFAS_MASK;
  localparam [1:0] ST_HUNT    = 2'd0;
  localparam [1:0] ST_CONFIRM = 2'd1;
  localparam [1:0] ST_LOCK    = 2'd2;
  // verilog_format: on

  function automatic [11:0] offset_sel(input [5:0] offset);
    integer d;
    begin
      for (d = 0; d < 3; d = d + 1) begin
        offset_sel[4*d+:4] = 4'b0001 << offset[2*d+:2];
      end
    end
  endfunction

  // Position of word COUNT from the phase, for counts below four periods
  function automatic [POS_W-1:0] pos_of(input [COUNT_W-1:0] count, input [10:0] phase);
    logic [COUNT_W:0] sum;
    begin
      sum = count + phase;
      if (sum >= 3 * PERIOD) begin
        sum = sum - 3 * PERIOD;
      end else if (sum >= 2 * PERIOD) begin
        sum = sum - 2 * PERIOD;
      end else if (sum >= PERIOD) begin
        sum = sum - PERIOD;
      end
      pos_of = sum[POS_W-1:0];
    end
  endfunction

  function automatic [POS_W-1:0] pos_next(input [POS_W-1:0] pos);
    pos_next = (pos == PERIOD - 1) ? {POS_W{1'b0}} : pos + 1'b1;
  endfunction

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  // Reset is low in the first cycle only
  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic        lane_valid;
  logic [63:0] lane_data;
  logic        lane_sof;
  logic [ 7:0] lane_fcnt;
  logic        lane_locked;
  logic [ 1:0] lane_id;
  logic        lane_active;
  logic        lane_loss;
  logic        lane_slip;
  logic        lane_bad_marker;
  logic        lane_inactive;

  sx_lif_lane u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rxq_valid      (rxq_valid),
      .rxq_data       (rxq_data),
      .rxq_ovf        (1'b0),
      .ctrl_descr_en  (1'b1),
      .lane_valid     (lane_valid),
      .lane_data      (lane_data),
      .lane_sof       (lane_sof),
      .lane_fcnt      (lane_fcnt),
      .lane_locked    (lane_locked),
      .lane_id        (lane_id),
      .lane_active    (lane_active),
      .lane_loss      (lane_loss),
      .lane_slip      (lane_slip),
      .lane_bad_marker(lane_bad_marker),
      .lane_inactive  (lane_inactive)
  );

  // ===========================================================================
  // Clean lane
  // ===========================================================================

  // One true offset, one marker phase and one first MFAS per run, all free.
  // A lane within its clock tolerance delivers a word at least every three
  // clk cycles. The lane carries a marker every PERIOD words with its MFAS
  // advancing by four, and no exact FAS anywhere else.
  logic [ 5:0] true_offset;
  logic [10:0] phase_q;
  logic [ 7:0] mfas_first_q;
  logic [ 5:0] offset_q;
  logic [ 1:0] idle_q;

  assign true_offset = offset_pick;

  always @(posedge clk) begin
    offset_q     <= offset_pick;
    phase_q      <= phase_pick;
    mfas_first_q <= mfas_pick;
    idle_q       <= (!rst_n || rxq_valid) ? 2'd0 : idle_q + 1'b1;
  end

  always @* begin
    m_phase : assume (phase_pick < PERIOD);
    if (rst_n) begin
      m_constants :
      assume (offset_pick == offset_q && phase_pick == phase_q && mfas_pick == mfas_first_q);
      m_word_rate : assume (rxq_valid || idle_q != 2'd2);
    end
  end

  // Words taken, the multiframe position of the next word and the MFAS of
  // the next marker
  logic [COUNT_W-1:0] taken_q;
  logic [  POS_W-1:0] pos_q;
  logic [        7:0] mfas_q;
  logic               marker_next;
  logic [        7:0] line_mfas;

  assign marker_next = rxq_valid && pos_q == 0 && taken_q != 0;
  assign line_mfas   = mfas_q ^ MFAS_MASK;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= {COUNT_W{1'b0}};
      pos_q   <= phase_pick;
      mfas_q  <= mfas_pick;
    end else if (rxq_valid) begin
      if (taken_q != COUNT_MAX) begin
        taken_q <= taken_q + 1'b1;
      end
      pos_q <= pos_next(pos_q);
      if (marker_next) begin
        mfas_q <= mfas_q + MFAS_STEP;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Lock within two marker periods and a few words of pipeline from the
  // first word, and kept on clean input
  always @* begin
    if (rst_n) begin
      if (taken_q >= BOUND) begin
        a_locked_in_bound : assert (lane_locked);
      end
      a_no_loss : assert (!lane_loss && !lane_slip && !lane_bad_marker && !lane_inactive);
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Stage 3 view: words and markers processed, the position of the next
  // word and the MFAS of the last marker
  logic [COUNT_W-1:0] done_q;
  logic [        1:0] markers_q;
  logic [  POS_W-1:0] pos_done_q;
  logic [        7:0] mfas_done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_q      <= {COUNT_W{1'b0}};
      markers_q   <= 2'd0;
      pos_done_q  <= phase_pick;
      mfas_done_q <= mfas_pick - MFAS_STEP;
    end else if (u_dut.srch_valid) begin
      if (done_q != COUNT_MAX) begin
        done_q <= done_q + 1'b1;
      end
      pos_done_q <= pos_next(pos_done_q);
      if (u_dut.srch_hit) begin
        mfas_done_q <= u_dut.srch_hit_mfas ^ MFAS_MASK;
        if (markers_q != 2'd2) begin
          markers_q <= markers_q + 1'b1;
        end
      end
    end
  end

  logic [1:0] in_flight;
  logic [1:0] state;
  logic       valid_1;
  logic       valid_2;
  logic       valid_3;
  logic       marker_1;
  logic       marker_2;
  logic       marker_3;
  logic [POS_W-1:0] pos_2;
  logic [POS_W-1:0] pos_1;
  logic [COUNT_W-1:0] index_2;
  logic [COUNT_W-1:0] index_1;
  logic       marker_flying;
  logic [7:0] mfas_flying;

  assign valid_1 = u_dut.u_srch.valid_q1;
  assign valid_2 = u_dut.u_srch.valid_q2;
  assign valid_3 = u_dut.u_srch.valid_q3;
  assign marker_1 = u_dut.u_srch.marker_q1;
  assign marker_2 = u_dut.u_srch.marker_q2;
  assign marker_3 = u_dut.u_srch.hit_q3;
  assign pos_2 = valid_3 ? pos_next(pos_done_q) : pos_done_q;
  assign pos_1 = valid_2 ? pos_next(pos_2) : pos_2;
  assign index_2 = done_q + valid_3;
  assign index_1 = index_2 + valid_2;
  assign marker_flying = (valid_1 && marker_1) || (valid_2 && marker_2) || (valid_3 && marker_3);
  assign mfas_flying = (valid_3 && marker_3) ? u_dut.u_srch.mfas_q3 :
      (valid_2 && marker_2) ? u_dut.u_srch.mfas_q2 : u_dut.u_srch.mfas_q1;

  assign in_flight = 2'(u_dut.u_srch.valid_q1) + 2'(u_dut.u_srch.valid_q2) + 2'(u_dut.u_srch.valid_q3);
  assign state = u_dut.lane_state_q;

  always @* begin
    if (rst_n) begin
      a_constants : assert (offset_q == offset_pick && phase_q == phase_pick);
      a_pos : assert (pos_q < PERIOD && pos_done_q < PERIOD);
      a_counts : assert (taken_q <= COUNT_MAX && done_q <= taken_q && markers_q <= 2);
      if (done_q != COUNT_MAX) begin
        a_pos_done : assert (pos_done_q == pos_of(done_q, phase_q));
      end
      if (taken_q != COUNT_MAX) begin
        a_in_flight : assert (taken_q == done_q + in_flight);
      end
      a_idle : assert (idle_q <= 2);
      if (taken_q != 0) begin
        a_watchdog : assert (u_dut.lane_idle_q == 7'(idle_q));
      end else begin
        a_watchdog_start : assert (u_dut.lane_idle_q == 7'd64);
      end
      a_descr : assert (u_dut.lane_descr_q);

      // Words in the search stages
      if (valid_3) begin
        a_stage_3 : assert (marker_3 == (pos_done_q == 0 && done_q != 0));
      end
      if (valid_2) begin
        a_stage_2 : assert (marker_2 == (pos_2 == 0 && index_2 != 0));
      end
      if (valid_1) begin
        a_stage_1 : assert (marker_1 == (pos_1 == 0 && index_1 != 0));
      end
      a_pos_taken : assert (pos_q == (valid_1 ? pos_next(pos_1) : pos_1));
      if (marker_flying) begin
        a_mfas_flying :
        assert ((mfas_flying ^ MFAS_MASK) == 8'(mfas_done_q + MFAS_STEP) &&
                mfas_q == 8'(mfas_done_q + 2 * MFAS_STEP));
      end else begin
        a_mfas_next : assert (mfas_q == 8'(mfas_done_q + MFAS_STEP));
      end

      // Marker count sets the state
      case (markers_q)
        2'd0: a_hunt : assert (state == ST_HUNT);
        2'd1: a_confirm : assert (state == ST_CONFIRM);
        default: a_lock : assert (state == ST_LOCK);
      endcase
      if (done_q < BOUND - 4) begin
        a_markers :
        assert ((markers_q == 0) == (32'(done_q) + 32'(phase_q) <= PERIOD) &&
                (markers_q >= 2) == (32'(done_q) + 32'(phase_q) > 2 * PERIOD));
      end else begin
        a_markers_late : assert (markers_q == 2'd2);
      end

      // Lane registers follow the stream once a marker is seen
      if (state != ST_HUNT) begin
        a_lane_pos : assert (u_dut.lane_pos_q == pos_done_q);
        a_lane_offset :
        assert (u_dut.lane_offset_q == true_offset &&
                u_dut.lane_offset_sel_q == offset_sel(true_offset));
        a_lane_mfas : assert (u_dut.lane_mfas_exp_q == 8'(mfas_done_q + MFAS_STEP));
      end
      a_lane_quiet : assert (u_dut.lane_miss_q == 0 && !u_dut.lane_pending_q && !u_dut.lane_cand_q);
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      c_confirm : cover (state == ST_CONFIRM);
    end
  end

endmodule
