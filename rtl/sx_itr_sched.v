// =============================================================================
// sx_itr_sched.v : superframe tracking, deadlines and half-iteration sequencer
// =============================================================================

module sx_itr_sched #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4,
    parameter ROWS        = 512
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       aln_rx_valid,
    input  wire       aln_rx_sfs,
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
  localparam ITR_STEP_W      = 9;
  localparam ITR_READ_CYCLES = (ROWS + DEC_ENGINES - 1) / DEC_ENGINES;
  localparam ITR_BLOCK_ROWS  = ROWS / 2;
  localparam ITR_BLOCK_W     = $clog2(ITR_BLOCK_ROWS);
  localparam ITR_READ_STEPS  = 2 * ((ITR_BLOCK_ROWS + DEC_ENGINES - 1) / DEC_ENGINES);
  localparam ITR_ENG_INDEX   = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam ITR_HALF_DRAIN  = {24'd0, SX_HALF_DRAIN_TABLE[8*ITR_ENG_INDEX+:8]};
  localparam SX_HALF         = ITR_READ_CYCLES + ITR_HALF_DRAIN;
  localparam ITR_HALF_LAST   = SX_HALF - 1;
  localparam ITR_SCAN_LAST   = SX_SCAN_CYCLES - 1;
  localparam ITR_SCAN_READS  = ROWS / SX_BANKS;
  // verilog_format: on

  // ===========================================================================
  // Deadline timing
  // ===========================================================================

  // A set counter holds t0 + SX_RX_DEADLINE - e after edge e. It is loaded at
  // ilv_sf_start, which is sampled at t0 + SX_ALN_RX_LAT + 1.
  // verilog_format: off
  localparam DL_W       = $clog2(SX_RX_DEADLINE + 1);
  localparam DL_LOAD    = SX_RX_DEADLINE - SX_ALN_RX_LAT - 1;
  localparam DL_FLUSH   = SX_RX_DEADLINE + 1 - SX_ALN_RX_LAT - SX_RX_FLUSH;
  // verilog_format: on

  // The pick edge comes PICK_LEAD edges before tS, so the counter of the
  // picked set reads L + PICK_LEAD there.
  // verilog_format: off
  localparam PICK_LEAD  = 2;
  localparam TAIL_LOAD  = SX_RX_START_TAIL - SX_ALN_RX_LAT - PICK_LEAD - 1;
  localparam TAIL_W     = 8;
  localparam WORD_LAST  = SX_SF_WORDS - 1;
  // verilog_format: on

  // ===========================================================================
  // States
  // ===========================================================================

  // verilog_format: off
  localparam STATE_W               = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_SKIP = 2'd1;
  localparam [STATE_W-1:0] ST_HALF = 2'd2;
  localparam [STATE_W-1:0] ST_SCAN = 2'd3;
  // verilog_format: on

  // verilog_format: off
  localparam HALF_IDX_W                  = 4;
  localparam HALVES                      = 2 * ITERATIONS;
  localparam [HALF_IDX_W-1:0] HALVES_ALL = HALVES[HALF_IDX_W-1:0];
  // verilog_format: on

  // ===========================================================================
  // Elaboration check
  // ===========================================================================

  // verilog_format: off
  localparam SCHED_ILLEGAL = (TAIL_LOAD < 0) || (TAIL_LOAD >= (1 << TAIL_W)) ||
      (SX_RX_START_LAT != SX_ALN_RX_LAT + PICK_LEAD) || (DL_FLUSH < 1) ||
      (HALVES * SX_HALF + SX_SCAN_CYCLES + PICK_LEAD >= (1 << DL_W));
  // verilog_format: on

  generate
    if (SCHED_ILLEGAL) begin : g_illegal
`ifdef VERILATOR
      initial $error("sx_itr_sched: start tail, start latency or flush point out of range");
`endif
      sx_itr_sched_illegal_timing u_illegal ();
    end
  endgenerate

  // ===========================================================================
  // Word count and tail
  // ===========================================================================

  reg  [SX_SF_WORD_W-1:0] word_count_q;
  reg                     word_active_q;
  reg  [      TAIL_W-1:0] tail_count_q;
  reg                     tail_run_q;
  reg                     tail_done_q;

  wire                    word_last;
  wire                    tail_expire;

  assign word_last   = aln_rx_valid && word_active_q && !aln_rx_sfs &&
      (word_count_q == WORD_LAST[SX_SF_WORD_W-1:0]);
  assign tail_expire = tail_run_q && (tail_count_q == {TAIL_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count_q  <= {SX_SF_WORD_W{1'b0}};
      word_active_q <= 1'b0;
      tail_count_q  <= {TAIL_W{1'b0}};
      tail_run_q    <= 1'b0;
      tail_done_q   <= 1'b0;
    end else begin
      if (aln_rx_valid && aln_rx_sfs) begin
        word_active_q <= 1'b1;
        word_count_q  <= {{(SX_SF_WORD_W - 1) {1'b0}}, 1'b1};
      end else if (word_last) begin
        word_active_q <= 1'b0;
      end else if (aln_rx_valid && word_active_q) begin
        word_count_q <= word_count_q + 1'b1;
      end

      // One tail at a time, because superframes are longer than the tail
      if (word_last) begin
        tail_run_q   <= 1'b1;
        tail_count_q <= TAIL_LOAD[TAIL_W-1:0];
        tail_done_q  <= 1'b0;
      end else if (tail_expire) begin
        tail_run_q  <= 1'b0;
        tail_done_q <= 1'b1;
      end else if (tail_run_q) begin
        tail_count_q <= tail_count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Per-set superframe records
  // ===========================================================================

  reg                open_valid_q;
  reg                open_set_q;
  reg  [        1:0] set_bypass_q;
  reg  [        1:0] set_wait_q;
  reg  [        5:0] set_base_q      [0:1];
  reg  [   DL_W-1:0] set_left_q      [0:1];
  reg                sched_flushed_q;
  reg                base_load_q;

  reg  [        1:0] set_final_q;
  reg  [        1:0] set_open_q      [0:1];
  reg  [        1:0] set_open_next   [0:1];

  reg  [STATE_W-1:0] state_q;
  reg                start_q;

  wire               flush_timer;
  wire               flush_decision;
  wire               decide_ok;
  wire [        1:0] set_ready;
  wire               start_pick;
  wire               pick_set;

  // A decision that meets the flush point in one cycle loses to it
  assign flush_timer = open_valid_q && (set_left_q[open_set_q] <= DL_FLUSH[DL_W-1:0]);
  assign flush_decision = aln_rx_sf_end && open_valid_q && !aln_rx_sf_ok && !flush_timer;
  assign decide_ok = aln_rx_sf_end && open_valid_q && aln_rx_sf_ok && !flush_timer &&
      !set_bypass_q[open_set_q];

  genvar set_index;
  generate
    for (set_index = 0; set_index < 2; set_index = set_index + 1) begin : g_set
      // A flushed superframe can still be accumulating when the next one
      // opens on the same set, so a set is final only when every
      // superframe opened on it has delivered its syn_done.
      always @(*) begin
        set_open_next[set_index] = set_open_q[set_index] +
            {1'b0, ilv_sf_start && (ilv_sf_set == set_index)} -
            {1'b0, syn_done && (syn_done_set == set_index)};
      end

      assign set_ready[set_index] = set_wait_q[set_index] && tail_done_q && set_final_q[set_index];

      // Saturating deadline counter
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          set_left_q[set_index] <= {DL_W{1'b0}};
        end else if (ilv_sf_start && (ilv_sf_set == set_index)) begin
          set_left_q[set_index] <= DL_LOAD[DL_W-1:0];
        end else if (set_left_q[set_index] != {DL_W{1'b0}}) begin
          set_left_q[set_index] <= set_left_q[set_index] - 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q    <= 1'b0;
      open_set_q      <= 1'b0;
      set_bypass_q    <= 2'b00;
      set_wait_q      <= 2'b00;
      set_base_q[0]   <= 6'd0;
      set_base_q[1]   <= 6'd0;
      set_final_q     <= 2'b00;
      set_open_q[0]   <= 2'd0;
      set_open_q[1]   <= 2'd0;
      sched_flushed_q <= 1'b0;
      base_load_q     <= 1'b0;
    end else begin
      sched_flushed_q <= flush_timer || flush_decision;
      base_load_q     <= ilv_sf_start;

      // The data buffer reports the base pair one cycle after ilv_sf_start,
      // because it registers its input before the pointer.
      if (base_load_q) begin
        set_base_q[open_set_q] <= dat_sf_base;
      end

      // Flush or decision closes the open superframe, and a later
      // aln_rx_sf_end for it is ignored
      if (flush_timer || (aln_rx_sf_end && open_valid_q)) begin
        open_valid_q <= 1'b0;
      end
      if (decide_ok) begin
        set_wait_q[open_set_q] <= 1'b1;
      end
      if (start_pick) begin
        set_wait_q[pick_set] <= 1'b0;
      end

      // New superframe, applied after the decision of the previous one
      if (ilv_sf_start) begin
        open_valid_q             <= 1'b1;
        open_set_q               <= ilv_sf_set;
        set_wait_q[ilv_sf_set]   <= 1'b0;
        set_bypass_q[ilv_sf_set] <= csr_rx_bypass;
      end

      set_open_q[0]  <= set_open_next[0];
      set_open_q[1]  <= set_open_next[1];
      set_final_q[0] <= (set_open_next[0] == 2'd0);
      set_final_q[1] <= (set_open_next[1] == 2'd0);
    end
  end

  // ===========================================================================
  // Start: half-iterations and scan that fit
  // ===========================================================================

  wire [      DL_W-1:0] pick_left;
  wire [      HALVES:0] pick_half_fits;
  wire [      HALVES:0] pick_scan_fits;
  reg  [HALF_IDX_W-1:0] pick_halves;
  reg                   pick_scan;

  assign start_pick = (state_q == ST_IDLE) && !start_q && (set_ready != 2'b00);
  assign pick_set   = !set_ready[0];
  assign pick_left  = set_left_q[pick_set];

  genvar fit_index;
  generate
    for (fit_index = 0; fit_index <= HALVES; fit_index = fit_index + 1) begin : g_fit
      localparam [31:0] HALF_START = fit_index * SX_HALF + PICK_LEAD;
      localparam [DL_W-1:0] HALF_THRESHOLD = HALF_START[DL_W-1:0];
      localparam [DL_W-1:0] SCAN_THRESHOLD = HALF_THRESHOLD + SX_SCAN_CYCLES;

      assign pick_half_fits[fit_index] = pick_left >= HALF_THRESHOLD;
      assign pick_scan_fits[fit_index] = pick_left >= SCAN_THRESHOLD;
    end
  endgenerate

  // Thresholds rise with k, so n is the highest one met
  always @(*) begin : p_fit
    integer k;

    pick_halves = {HALF_IDX_W{1'b0}};
    for (k = 1; k <= HALVES; k = k + 1) begin
      if (pick_half_fits[k]) begin
        pick_halves = k[HALF_IDX_W-1:0];
      end
    end
    pick_scan = pick_scan_fits[pick_halves];
  end

  reg                  start_set_q;
  reg [HALF_IDX_W-1:0] start_halves_q;
  reg                  start_scan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q        <= 1'b0;
      start_set_q    <= 1'b0;
      start_halves_q <= {HALF_IDX_W{1'b0}};
      start_scan_q   <= 1'b0;
    end else begin
      start_q <= start_pick;
      if (start_pick) begin
        start_set_q    <= pick_set;
        start_halves_q <= pick_halves;
        start_scan_q   <= pick_scan;
      end
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  reg  [HALF_IDX_W-1:0] half_q;
  reg  [HALF_IDX_W-1:0] halves_left_q;
  reg                   scan_run_q;
  reg  [HALF_IDX_W-1:0] skip_left_q;
  reg  [ITR_STEP_W-1:0] step_q;
  reg  [           7:0] row_q;
  reg                   block_q;
  reg                   run_set_q;
  reg  [           5:0] run_base_q;
  reg                   skip_q;
  reg                   scan_end_q;
  reg                   decoded_q;

  wire [ ITR_BLOCK_W:0] block_row;
  wire                  half_end;
  wire                  half_final;
  wire                  scan_last;
  wire [HALF_IDX_W-1:0] start_skips;

  assign block_row   = {block_q, row_q[ITR_BLOCK_W-1:0]};
  assign half_end    = (state_q == ST_HALF) && (step_q == ITR_HALF_LAST[ITR_STEP_W-1:0]);
  assign half_final  = half_end && (halves_left_q == {{(HALF_IDX_W - 1) {1'b0}}, 1'b1});
  assign scan_last   = (state_q == ST_SCAN) && (step_q == ITR_SCAN_LAST[ITR_STEP_W-1:0]);
  assign start_skips = HALVES_ALL - start_halves_q + {{(HALF_IDX_W - 1) {1'b0}}, !start_scan_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      half_q        <= {HALF_IDX_W{1'b0}};
      halves_left_q <= {HALF_IDX_W{1'b0}};
      scan_run_q    <= 1'b0;
      skip_left_q   <= {HALF_IDX_W{1'b0}};
      step_q        <= {ITR_STEP_W{1'b0}};
      row_q         <= 8'd0;
      block_q       <= 1'b0;
      run_set_q     <= 1'b0;
      run_base_q    <= 6'd0;
      skip_q        <= 1'b0;
      scan_end_q    <= 1'b0;
      decoded_q     <= 1'b0;
    end else begin
      scan_end_q <= 1'b0;
      decoded_q  <= 1'b0;

      // Skipped steps pulse once each from the start, beside the run
      skip_q     <= (skip_left_q != {HALF_IDX_W{1'b0}});
      if (skip_left_q != {HALF_IDX_W{1'b0}}) begin
        skip_left_q <= skip_left_q - 1'b1;
      end

      case (state_q)
        ST_IDLE: begin
          if (start_q) begin
            half_q        <= {HALF_IDX_W{1'b0}};
            halves_left_q <= start_halves_q;
            scan_run_q    <= start_scan_q;
            skip_left_q   <= start_skips;
            step_q        <= {ITR_STEP_W{1'b0}};
            row_q         <= 8'd0;
            block_q       <= 1'b0;
            run_set_q     <= start_set_q;
            run_base_q    <= set_base_q[start_set_q];
            if (start_halves_q != {HALF_IDX_W{1'b0}}) begin
              state_q <= ST_HALF;
            end else if (start_scan_q) begin
              state_q <= ST_SCAN;
            end else begin
              state_q <= ST_SKIP;
            end
          end
        end

        // Nothing runs, the schedule ends after its skip pulses
        ST_SKIP: begin
          if (skip_left_q == {HALF_IDX_W{1'b0}}) begin
            decoded_q <= 1'b1;
            state_q   <= ST_IDLE;
          end
        end

        // Reads alternate between the lower and the upper half of the rows.
        // At 512 rows, row bit 8 sets the word parity of an information flip,
        // so one block per cycle would load only half of the flip queues.
        ST_HALF: begin
          step_q  <= step_q + 1'b1;
          block_q <= !block_q;
          if (block_q) begin
            row_q <= row_q + DEC_ENGINES[7:0];
          end
          if (half_end) begin
            step_q        <= {ITR_STEP_W{1'b0}};
            row_q         <= 8'd0;
            block_q       <= 1'b0;
            half_q        <= half_q + 1'b1;
            halves_left_q <= halves_left_q - 1'b1;
            if (half_final) begin
              state_q <= scan_run_q ? ST_SCAN : ST_SKIP;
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
  assign sched_rd_row     = block_row;
  assign sched_scan_valid = (state_q == ST_SCAN) && (step_q < ITR_SCAN_READS[ITR_STEP_W-1:0]);
  assign sched_scan_step  = step_q[4:0];
  assign sched_scan_end   = scan_end_q;
  assign sched_skip       = skip_q;
  assign sched_flushed    = sched_flushed_q;
  assign sched_decoded    = decoded_q;
  assign sched_busy       = (state_q != ST_IDLE);

endmodule
