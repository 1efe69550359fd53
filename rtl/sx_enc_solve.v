// =============================================================================
// sx_enc_solve.v : extra-parity solver and final parity
// =============================================================================

module sx_enc_solve (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          syn_done,
    input  wire          syn_done_set,
    output wire          solve_set,
    output wire [  31:0] solve_rd_req,
    output wire [ 287:0] solve_rd_row,
    input  wire [1023:0] syn_rd_data,
    output wire          solve_row_valid,
    output wire [   8:0] solve_row_index,
    output wire [  63:0] solve_row_bits,
    output wire          solve_page
);

  `include "sx_geom.vh"
  `include "sx_params.vh"
  `include "sx_enc_tables.vh"

  localparam SBLK_BITS = SX_SBLK_ROWS * SX_SYN_W;
  localparam LANES = 2 * SX_BANKS;
  localparam SLOT_W = 5;
  localparam ISSUE_W = SX_SBLK_W + SLOT_W;
  localparam integer ROW_MAX = SX_ROWS - 1;
  localparam integer SLOT_MAX = SX_SBLK_ROWS - 1;
  localparam [ISSUE_W-1:0] ISSUE_LAST = ROW_MAX[ISSUE_W-1:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_MAX[SLOT_W-1:0];
  localparam integer SLOT_LOAD_AT = SX_SYN_RD_LAT;
  localparam [SLOT_W-1:0] SLOT_LOAD = SLOT_LOAD_AT[SLOT_W-1:0];
  localparam ROT_SLICES = 8;
  localparam SLICE_BITS = 2 * SBLK_BITS / ROT_SLICES;

  // ===========================================================================
  // Read sequencer
  // ===========================================================================

  reg solve_issue_q;
  reg [ISSUE_W-1:0] solve_issue_cnt_q;
  reg solve_set_q;
  reg solve_page_q;

  wire [SLOT_W-1:0] issue_slot = solve_issue_cnt_q[SLOT_W-1:0];
  wire issue_read = solve_issue_q && (issue_slot[SLOT_W-1:1] == {(SLOT_W - 1) {1'b0}});
  wire issue_half = issue_slot[0];

  // The page register resets to one so that the first superframe after
  // reset writes page zero, matching the read side.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_issue_q     <= 1'b0;
      solve_issue_cnt_q <= {ISSUE_W{1'b0}};
      solve_set_q       <= 1'b0;
      solve_page_q      <= 1'b1;
    end else begin
      if (syn_done) begin
        solve_issue_q     <= 1'b1;
        solve_issue_cnt_q <= {ISSUE_W{1'b0}};
        solve_set_q       <= syn_done_set;
        solve_page_q      <= ~solve_page_q;
      end else begin
        if (solve_issue_q) begin
          solve_issue_cnt_q <= solve_issue_cnt_q + 1'b1;
          if (solve_issue_cnt_q == ISSUE_LAST) begin
            solve_issue_q <= 1'b0;
          end
        end
      end
    end
  end

  // Remainder requests. Every lane runs its own copy of the read sequence
  // and registers its request and row from it. A request shared by the 32
  // lanes would let synthesis merge the read enables of all remainder banks
  // into one flop per set, with more than a thousand loads. A count rests
  // at zero between solves, because every solve ends on its wrap, so the
  // start only sets the on flag and loads one gate per lane.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_req
      localparam integer LANE_ID = lane;
      localparam [SX_BANK_W-1:0] LANE_BANK = LANE_ID[SX_BANK_W-1:0];

      reg req_on_q;
      reg [ISSUE_W-1:0] req_cnt_q;
      reg req_read_q;
      reg [SX_SBLK_W-1:0] req_sblk_q;
      reg req_half_q;

      wire next_on = syn_done || (req_on_q && (req_cnt_q != ISSUE_LAST));
      wire [ISSUE_W-1:0] next_cnt = req_cnt_q + {{(ISSUE_W - 1) {1'b0}}, req_on_q};
      wire [SLOT_W-1:0] next_slot = next_cnt[SLOT_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_on_q   <= 1'b0;
          req_cnt_q  <= {ISSUE_W{1'b0}};
          req_read_q <= 1'b0;
          req_sblk_q <= {SX_SBLK_W{1'b0}};
          req_half_q <= 1'b0;
        end else begin
          req_on_q   <= next_on;
          req_cnt_q  <= next_cnt;
          req_read_q <= next_on && (next_slot[SLOT_W-1:1] == {(SLOT_W - 1) {1'b0}});
          req_sblk_q <= next_cnt[ISSUE_W-1:SLOT_W];
          req_half_q <= next_slot[0];
        end
      end

      assign solve_rd_req[lane] = req_read_q;
      assign solve_rd_row[SX_ROW_W*lane+:SX_ROW_W] = {req_sblk_q, req_half_q, LANE_BANK};
    end
  endgenerate

  assign solve_set = solve_set_q;

  // ===========================================================================
  // Remainder arrival
  // ===========================================================================

  reg [SX_SYN_RD_LAT-1:0] solve_rd_valid_q;
  reg [SX_SYN_RD_LAT-1:0] solve_rd_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_rd_valid_q <= {SX_SYN_RD_LAT{1'b0}};
      solve_rd_half_q  <= {SX_SYN_RD_LAT{1'b0}};
    end else begin
      solve_rd_valid_q <= {solve_rd_valid_q[SX_SYN_RD_LAT-2:0], issue_read};
      solve_rd_half_q  <= {solve_rd_half_q[SX_SYN_RD_LAT-2:0], issue_half};
    end
  end

  wire arrive_valid = solve_rd_valid_q[SX_SYN_RD_LAT-1];
  wire arrive_second = arrive_valid && solve_rd_half_q[SX_SYN_RD_LAT-1];

  wire [SBLK_BITS/2-1:0] arrive_hor = syn_rd_data[0+:SBLK_BITS/2];
  wire [SBLK_BITS/2-1:0] arrive_slp = syn_rd_data[SBLK_BITS/2+:SBLK_BITS/2];

  // First half of a sub-block. The second half always follows on the next
  // cycle, so the hold registers load every cycle without an enable.
  reg [SBLK_BITS/2-1:0] solve_hold_hor_q;
  reg [SBLK_BITS/2-1:0] solve_hold_slp_q;

  always @(posedge clk) begin
    solve_hold_hor_q <= arrive_hor;
    solve_hold_slp_q <= arrive_slp;
  end

  wire [SBLK_BITS-1:0] sblk_hor = {arrive_hor, solve_hold_hor_q};
  wire [SBLK_BITS-1:0] sblk_slp = {arrive_slp, solve_hold_slp_q};

  // ===========================================================================
  // Partial syndromes
  // ===========================================================================

  wire [SBLK_BITS-1:0] psum;

  genvar r, j;
  generate
    for (r = 0; r < SX_SBLK_ROWS; r = r + 1) begin : g_psum_row
      for (j = 0; j < SX_SYN_W; j = j + 1) begin : g_psum_bit
        assign psum[SX_SYN_W*r+j] = sblk_slp[SX_SYN_W*r+j] ^
            sblk_hor[SX_SYN_W*((r+j+1)%SX_SBLK_ROWS)+j];
      end
    end
  endgenerate

  // ===========================================================================
  // Rotating sub-block register
  // ===========================================================================

  reg                 solve_rot_active_q;
  reg [   SLOT_W-1:0] solve_rot_cnt_q;
  reg [SX_SBLK_W-1:0] solve_rot_sblk_q;
  reg [SBLK_BITS-1:0] solve_rot_psum_q;
  reg [SBLK_BITS-1:0] solve_rot_hor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_rot_active_q <= 1'b0;
      solve_rot_cnt_q    <= {SLOT_W{1'b0}};
      solve_rot_sblk_q   <= {SX_SBLK_W{1'b0}};
    end else if (syn_done) begin
      solve_rot_active_q <= 1'b0;
      solve_rot_cnt_q    <= {SLOT_W{1'b0}};
      solve_rot_sblk_q   <= {SX_SBLK_W{1'b0}};
    end else if (arrive_second) begin
      solve_rot_active_q <= 1'b1;
      solve_rot_cnt_q    <= {SLOT_W{1'b0}};
      if (solve_rot_active_q) begin
        solve_rot_sblk_q <= solve_rot_sblk_q + 1'b1;
      end
    end else if (solve_rot_active_q) begin
      solve_rot_cnt_q <= solve_rot_cnt_q + 1'b1;
      if (solve_rot_cnt_q == SLOT_LAST) begin
        solve_rot_active_q <= 1'b0;
        solve_rot_sblk_q   <= solve_rot_sblk_q + 1'b1;
      end
    end
  end

  // Load strobes, one pair per slice of the register. Each slice runs its
  // own copy of the read sequence, so that synthesis keeps the strobes apart
  // and no strobe drives more than one slice. The strobes have no reset and
  // come in both polarities, which puts them on strong flops with no
  // inverter behind them. Between sub-blocks the register keeps rotating,
  // because nothing reads it then. Like the lane counts, a slice count rests
  // at zero between solves.
  reg     [ROT_SLICES-1:0] solve_slice_on_q;
  reg     [   ISSUE_W-1:0] solve_slice_cnt_q[0:ROT_SLICES-1];
  reg     [ROT_SLICES-1:0] solve_load_q;
  reg     [ROT_SLICES-1:0] solve_shift_q;

  integer                  slice_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_slice_on_q <= {ROT_SLICES{1'b0}};
      for (slice_idx = 0; slice_idx < ROT_SLICES; slice_idx = slice_idx + 1) begin
        solve_slice_cnt_q[slice_idx] <= {ISSUE_W{1'b0}};
      end
    end else begin
      for (slice_idx = 0; slice_idx < ROT_SLICES; slice_idx = slice_idx + 1) begin
        if (syn_done) begin
          solve_slice_on_q[slice_idx] <= 1'b1;
        end else if (solve_slice_on_q[slice_idx]) begin
          solve_slice_cnt_q[slice_idx] <= solve_slice_cnt_q[slice_idx] + 1'b1;
          if (solve_slice_cnt_q[slice_idx] == ISSUE_LAST) begin
            solve_slice_on_q[slice_idx] <= 1'b0;
          end
        end
      end
    end
  end

  // The second half is issued at slot 1 and arrives at slot 1 + read latency
  integer strobe_idx;
  always @(posedge clk) begin
    for (strobe_idx = 0; strobe_idx < ROT_SLICES; strobe_idx = strobe_idx + 1) begin
      solve_load_q[strobe_idx] <= solve_slice_on_q[strobe_idx] &&
          (solve_slice_cnt_q[strobe_idx][SLOT_W-1:0] == SLOT_LOAD);
      solve_shift_q[strobe_idx] <= !(solve_slice_on_q[strobe_idx] &&
          (solve_slice_cnt_q[strobe_idx][SLOT_W-1:0] == SLOT_LOAD));
    end
  end

  // Row group 0 of the register always holds the row being solved
  wire [2*SBLK_BITS-1:0] rot_new = {sblk_hor, psum};
  wire [2*SBLK_BITS-1:0] rot_turn = {
    solve_rot_hor_q[SX_SYN_W-1:0],
    solve_rot_hor_q[SBLK_BITS-1:SX_SYN_W],
    solve_rot_psum_q[SX_SYN_W-1:0],
    solve_rot_psum_q[SBLK_BITS-1:SX_SYN_W]
  };
  reg [2*SBLK_BITS-1:0] rot_next;

  integer part_idx;
  always @(*) begin
    for (part_idx = 0; part_idx < ROT_SLICES; part_idx = part_idx + 1) begin
      rot_next[SLICE_BITS*part_idx+:SLICE_BITS] =
          ({SLICE_BITS{solve_load_q[part_idx]}} & rot_new[SLICE_BITS*part_idx+:SLICE_BITS]) |
          ({SLICE_BITS{solve_shift_q[part_idx]}} & rot_turn[SLICE_BITS*part_idx+:SLICE_BITS]);
    end
  end

  always @(posedge clk) begin
    solve_rot_psum_q <= rot_next[SBLK_BITS-1:0];
    solve_rot_hor_q  <= rot_next[2*SBLK_BITS-1:SBLK_BITS];
  end

  // ===========================================================================
  // Extra parity network
  // ===========================================================================

  wire [SX_SYN_W-1:0] q_comb;

  genvar k, d;
  generate
    for (k = 0; k < SX_SYN_W; k = k + 1) begin : g_qnet_bit
      wire [SX_SBLK_ROWS-1:0] term;
      for (d = 0; d < SX_SBLK_ROWS; d = d + 1) begin : g_qnet_blk
        assign term[d] = ^(SX_B_BLOCKS[SBLK_BITS*d+SX_SYN_W*k+:SX_SYN_W] &
                           solve_rot_psum_q[SX_SYN_W*d+:SX_SYN_W]);
      end
      assign q_comb[k] = ^term;
    end
  endgenerate

  reg                solve_valid_s1;
  reg [SX_ROW_W-1:0] solve_index_s1;
  reg [SX_SYN_W-1:0] solve_q_s1;
  reg [SX_SYN_W-1:0] solve_hor_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_valid_s1 <= 1'b0;
      solve_index_s1 <= {SX_ROW_W{1'b0}};
    end else begin
      solve_valid_s1 <= solve_rot_active_q;
      solve_index_s1 <= {solve_rot_sblk_q, solve_rot_cnt_q};
    end
  end

  always @(posedge clk) begin
    solve_q_s1   <= q_comb;
    solve_hor_s1 <= solve_rot_hor_q[SX_SYN_W-1:0];
  end

  // ===========================================================================
  // Final parity
  // ===========================================================================

  wire [SX_SYN_W-1:0] mh_comb;

  generate
    for (k = 0; k < SX_SYN_W; k = k + 1) begin : g_mh_bit
      assign mh_comb[k] = ^(SX_MH[SX_SYN_W*k+:SX_SYN_W] & solve_q_s1);
    end
  endgenerate

  reg                  solve_valid_s2;
  reg [  SX_ROW_W-1:0] solve_index_s2;
  reg [2*SX_SYN_W-1:0] solve_bits_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_valid_s2 <= 1'b0;
      solve_index_s2 <= {SX_ROW_W{1'b0}};
    end else begin
      solve_valid_s2 <= solve_valid_s1;
      solve_index_s2 <= solve_index_s1;
    end
  end

  always @(posedge clk) begin
    solve_bits_s2 <= {solve_q_s1, solve_hor_s1 ^ mh_comb};
  end

  assign solve_row_valid = solve_valid_s2;
  assign solve_row_index = solve_index_s2;
  assign solve_row_bits = solve_bits_s2;
  assign solve_page = solve_page_q;

endmodule
