// =============================================================================
// sx_itr_sched.v : superframe tracking and half-iteration sequencer
// =============================================================================

module sx_itr_sched #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       ilv_sf_start,
    input  wire       ilv_sf_set,
    input  wire [5:0] dat_sf_base,
    input  wire       aln_rx_sf_end,
    input  wire       aln_rx_sf_ok,
    input  wire       csr_rx_bypass,
    input  wire       syn_done,
    input  wire       syn_done_set,
    output wire       sched_set,
    output wire [5:0] sched_base,
    output wire       sched_code,
    output wire       sched_rd_valid,
    output wire [8:0] sched_rd_row,
    output wire [8:0] sched_left,
    output wire       sched_scan_valid,
    output wire [4:0] sched_scan_step,
    output wire       sched_scan_end,
    output wire       sched_skip,
    output wire       sched_flushed,
    output wire       sched_decoded,
    output wire       sched_busy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sx_geom.vh"
  `include "sx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam ITR_TIME_W      = 14;
  localparam ITR_STEP_W      = 9;
  localparam ITR_READ_CYCLES = (SX_ROWS + DEC_ENGINES - 1) / DEC_ENGINES;
  localparam ITR_BLOCK_ROWS  = SX_ROWS / 2;
  localparam ITR_READ_STEPS  = 2 * ((ITR_BLOCK_ROWS + DEC_ENGINES - 1) / DEC_ENGINES);
  localparam SX_HALF         = ITR_READ_CYCLES + SX_HALF_DRAIN;
  localparam ITR_HALF_LAST   = SX_HALF - 1;
  localparam ITR_SCAN_LAST   = SX_SCAN_CYCLES - 1;
  localparam ITR_SCAN_READS  = SX_ROWS / SX_BANKS;
  localparam ITR_DEADLINE_M1 = SX_ITR_DEADLINE - 1;
  // verilog_format: on

  // ===========================================================================
  // States
  // ===========================================================================

  // verilog_format: off
  localparam STATE_W               = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_NEXT = 2'd1;
  localparam [STATE_W-1:0] ST_HALF = 2'd2;
  localparam [STATE_W-1:0] ST_SCAN = 2'd3;
  // verilog_format: on

  // verilog_format: off
  localparam HALF_IDX_W                 = 4;
  localparam HALVES                     = 2 * ITERATIONS;
  localparam HALVES_M1                  = HALVES - 1;
  localparam [HALF_IDX_W-1:0] HALF_LAST = HALVES_M1[HALF_IDX_W-1:0];
  localparam [HALF_IDX_W-1:0] HALF_SCAN = HALVES[HALF_IDX_W-1:0];
  // verilog_format: on

  // ===========================================================================
  // Free-running time
  // ===========================================================================

  reg [ITR_TIME_W-1:0] sched_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_now_q <= {ITR_TIME_W{1'b0}};
    end else begin
      sched_now_q <= sched_now_q + 1'b1;
    end
  end

  // ===========================================================================
  // Per-set superframe records
  // ===========================================================================

  reg                   open_valid_q;
  reg                   open_set_q;
  reg  [           1:0] set_decided_q;
  reg  [           1:0] set_ok_q;
  reg  [           1:0] set_bypass_q;
  reg  [           5:0] set_base_q      [0:1];
  reg  [ITR_TIME_W-1:0] set_start_q     [0:1];
  reg  [           1:0] set_pending_q;
  reg                   pending_old_q;
  reg                   sched_flushed_q;
  reg                   base_load_q;

  reg  [           1:0] set_final_q;
  reg  [           1:0] set_open_q      [0:1];
  reg  [           1:0] set_open_next   [0:1];

  wire                  start_pick;
  wire                  pick_set;
  wire [           1:0] set_decided_now;
  wire [           1:0] set_ok_now;
  wire [           1:0] set_final_now;
  wire [           1:0] set_ready_now;
  wire [           1:0] set_ready_was;
  wire [           1:0] set_make_pending;

  // A set becomes pending once its syndromes are final and its superframe
  // was decided ok, in either order, because a gap after the last word can
  // hold the decision back beyond syn_done.
  genvar set_index;
  generate
    for (set_index = 0; set_index < 2; set_index = set_index + 1) begin : g_ready
      assign set_decided_now[set_index] = set_decided_q[set_index] ||
          (aln_rx_sf_end && open_valid_q && (open_set_q == set_index));
      assign set_ok_now[set_index] = set_decided_q[set_index] ? set_ok_q[set_index] : aln_rx_sf_ok;
      // A flushed superframe can still be accumulating when the next one
      // opens on the same set, so a set is final only when every
      // superframe opened on it has delivered its syn_done.
      always @(*) begin
        set_open_next[set_index] = set_open_q[set_index] +
            {1'b0, ilv_sf_start && (ilv_sf_set == set_index)} -
            {1'b0, syn_done && (syn_done_set == set_index)};
      end
      assign set_final_now[set_index] = set_final_q[set_index] ||
          (syn_done && (syn_done_set == set_index) && (set_open_next[set_index] == 2'd0));
      assign set_ready_now[set_index] = set_decided_now[set_index] && set_ok_now[set_index] &&
          set_final_now[set_index] && !set_bypass_q[set_index];
      assign set_ready_was[set_index] = set_decided_q[set_index] && set_ok_q[set_index] &&
          set_final_q[set_index] && !set_bypass_q[set_index];
      assign set_make_pending[set_index] = set_ready_now[set_index] && !set_ready_was[set_index];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q    <= 1'b0;
      open_set_q      <= 1'b0;
      set_decided_q   <= 2'b00;
      set_ok_q        <= 2'b00;
      set_bypass_q    <= 2'b00;
      set_base_q[0]   <= 6'd0;
      set_base_q[1]   <= 6'd0;
      set_start_q[0]  <= {ITR_TIME_W{1'b0}};
      set_start_q[1]  <= {ITR_TIME_W{1'b0}};
      set_pending_q   <= 2'b00;
      set_final_q     <= 2'b00;
      set_open_q[0]   <= 2'd0;
      set_open_q[1]   <= 2'd0;
      pending_old_q   <= 1'b0;
      sched_flushed_q <= 1'b0;
      base_load_q     <= 1'b0;
    end else begin
      sched_flushed_q <= aln_rx_sf_end && open_valid_q && !aln_rx_sf_ok;
      base_load_q     <= ilv_sf_start;

      // The data buffer reports the base pair one cycle after ilv_sf_start,
      // because it registers its input before the pointer.
      if (base_load_q) begin
        set_base_q[open_set_q] <= dat_sf_base;
      end

      // Decision for the open superframe
      if (aln_rx_sf_end && open_valid_q) begin
        open_valid_q              <= 1'b0;
        set_decided_q[open_set_q] <= 1'b1;
        set_ok_q[open_set_q]      <= aln_rx_sf_ok;
      end

      // New superframe, applied after the decision of the previous one
      if (ilv_sf_start) begin
        open_valid_q              <= 1'b1;
        open_set_q                <= ilv_sf_set;
        set_decided_q[ilv_sf_set] <= 1'b0;
        set_ok_q[ilv_sf_set]      <= 1'b0;
        set_bypass_q[ilv_sf_set]  <= csr_rx_bypass;
        set_start_q[ilv_sf_set]   <= sched_now_q;
      end

      // Pending schedules
      if (start_pick) begin
        set_pending_q[pick_set] <= 1'b0;
      end
      set_open_q[0]  <= set_open_next[0];
      set_open_q[1]  <= set_open_next[1];
      set_final_q[0] <= (set_open_next[0] == 2'd0);
      set_final_q[1] <= (set_open_next[1] == 2'd0);
      if (set_make_pending[0]) begin
        set_pending_q[0] <= 1'b1;
        if (!set_pending_q[1] || (start_pick && pick_set != 1'b0)) begin
          pending_old_q <= 1'b0;
        end
      end
      if (set_make_pending[1]) begin
        set_pending_q[1] <= 1'b1;
        if (!set_pending_q[0] || (start_pick && pick_set != 1'b1)) begin
          pending_old_q <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  reg  [   STATE_W-1:0] state_q;
  reg  [HALF_IDX_W-1:0] half_q;
  reg  [ITR_STEP_W-1:0] step_q;
  reg  [           8:0] left_q;
  reg  [           7:0] row_q;
  reg                   block_q;
  reg  [ITR_TIME_W-1:0] sf_left_q;
  reg                   run_set_q;
  reg  [           5:0] run_base_q;
  reg                   skip_q;
  reg                   scan_end_q;
  reg                   decoded_q;

  wire [ITR_TIME_W-1:0] load_left;
  wire                  half_end;
  wire                  scan_last;
  wire                  half_fits;
  wire                  scan_fits;

  assign start_pick = (state_q == ST_IDLE) && (set_pending_q != 2'b00);
  assign pick_set   = (set_pending_q == 2'b11) ? pending_old_q : set_pending_q[1];

  // Time left until the read-out deadline, cleared once it has passed
  assign load_left  = set_start_q[pick_set] + ITR_DEADLINE_M1[ITR_TIME_W-1:0] - sched_now_q;

  assign half_end   = (state_q == ST_HALF) && (step_q == ITR_HALF_LAST[ITR_STEP_W-1:0]);
  assign scan_last  = (state_q == ST_SCAN) && (step_q == ITR_SCAN_LAST[ITR_STEP_W-1:0]);
  assign half_fits  = sf_left_q >= SX_HALF[ITR_TIME_W-1:0];
  assign scan_fits  = sf_left_q >= SX_SCAN_CYCLES[ITR_TIME_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      half_q     <= {HALF_IDX_W{1'b0}};
      step_q     <= {ITR_STEP_W{1'b0}};
      left_q     <= 9'd0;
      row_q      <= 8'd0;
      block_q    <= 1'b0;
      sf_left_q  <= {ITR_TIME_W{1'b0}};
      run_set_q  <= 1'b0;
      run_base_q <= 6'd0;
      skip_q     <= 1'b0;
      scan_end_q <= 1'b0;
      decoded_q  <= 1'b0;
    end else begin
      skip_q     <= 1'b0;
      scan_end_q <= 1'b0;
      decoded_q  <= 1'b0;

      if (sf_left_q != {ITR_TIME_W{1'b0}}) begin
        sf_left_q <= sf_left_q - 1'b1;
      end

      case (state_q)
        ST_IDLE: begin
          if (start_pick) begin
            state_q    <= ST_NEXT;
            half_q     <= {HALF_IDX_W{1'b0}};
            run_set_q  <= pick_set;
            run_base_q <= set_base_q[pick_set];
            if (load_left > ITR_DEADLINE_M1[ITR_TIME_W-1:0]) begin
              sf_left_q <= {ITR_TIME_W{1'b0}};
            end else begin
              sf_left_q <= load_left;
            end
          end
        end

        // One decision a cycle, so a run of skipped halves pulses once each
        ST_NEXT: begin
          step_q  <= {ITR_STEP_W{1'b0}};
          left_q  <= SX_HALF[8:0];
          row_q   <= 8'd0;
          block_q <= 1'b0;
          if (half_q != HALF_SCAN) begin
            if (half_fits) begin
              state_q <= ST_HALF;
            end else begin
              skip_q <= 1'b1;
              half_q <= half_q + 1'b1;
            end
          end else if (scan_fits) begin
            state_q <= ST_SCAN;
          end else begin
            decoded_q <= 1'b1;
            state_q   <= ST_IDLE;
          end
        end

        // Reads alternate between rows 0 to 255 and rows 256 to 511. Row bit 8
        // sets the word parity of an information flip, so one block per cycle
        // would load only half of the flip queues.
        ST_HALF: begin
          step_q  <= step_q + 1'b1;
          left_q  <= left_q - 1'b1;
          block_q <= !block_q;
          if (block_q) begin
            row_q <= row_q + DEC_ENGINES[7:0];
          end
          if (half_end) begin
            step_q  <= {ITR_STEP_W{1'b0}};
            left_q  <= SX_HALF[8:0];
            row_q   <= 8'd0;
            block_q <= 1'b0;
            half_q  <= half_q + 1'b1;
            if (half_q == HALF_LAST) begin
              if (!scan_fits) begin
                state_q <= ST_NEXT;
              end else begin
                state_q <= ST_SCAN;
              end
            end else if (!half_fits) begin
              state_q <= ST_NEXT;
            end
          end
        end

        ST_SCAN: begin
          step_q <= step_q + 1'b1;
          if (scan_last) begin
            scan_end_q <= 1'b1;
            decoded_q  <= 1'b1;
            state_q    <= ST_IDLE;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign sched_set        = run_set_q;
  assign sched_base       = run_base_q;
  assign sched_code       = half_q[0];
  assign sched_rd_valid   = (state_q == ST_HALF) && (step_q < ITR_READ_STEPS[ITR_STEP_W-1:0]);
  assign sched_rd_row     = {block_q, row_q};
  assign sched_left       = left_q;
  assign sched_scan_valid = (state_q == ST_SCAN) && (step_q < ITR_SCAN_READS[ITR_STEP_W-1:0]);
  assign sched_scan_step  = step_q[4:0];
  assign sched_scan_end   = scan_end_q;
  assign sched_skip       = skip_q;
  assign sched_flushed    = sched_flushed_q;
  assign sched_decoded    = decoded_q;
  assign sched_busy       = (state_q != ST_IDLE);

endmodule
