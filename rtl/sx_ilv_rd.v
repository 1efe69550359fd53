// =============================================================================
// sx_ilv_rd.v : interleaver sub-block reads and segment output
// =============================================================================

module sx_ilv_rd #(
    parameter TX = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [1:0] wr_tokens,
    input wire       wr_set,

    output wire [ 15:0] rd_info_en,
    output wire [ 15:0] rd_fec_en,
    output wire [ 95:0] rd_addr,
    input  wire [511:0] rd_info_data,
    input  wire [511:0] rd_fec_data,

    output wire         ilv_seg_valid,
    output wire         ilv_seg_set,
    output wire [  4:0] ilv_seg_group,
    output wire         ilv_seg_first,
    output wire         ilv_seg_last,
    output wire [  8:0] ilv_seg_hor_row,
    output wire [511:0] ilv_seg_hor_data,
    output wire [  8:0] ilv_seg_slp_row,
    output wire [511:0] ilv_seg_slp_data
);

  `include "sx_geom.vh"

  localparam ENTRY_W = 32;
  localparam PAGE_ADDR_W = 6;
  localparam TOKEN_W = 3;
  localparam HALF_W = SX_LANES * ENTRY_W;
  localparam BLOCK_W = SX_GROUP_COLS * ENTRY_W;
  localparam [SX_GROUP_W-1:0] GROUP_FIRST = 5'd31;
  localparam [SX_GROUP_W-1:0] PARITY_GROUP_TOP = 5'd1;
  localparam [SX_SBLK_W-1:0] SBLK_LAST = 4'd15;

  // ===========================================================================
  // Group sequencer
  // ===========================================================================

  // Two pages suffice because a group is read in 32 cycles and written in 64
  // or more. The tight spot is the superframe boundary at full rate, where
  // groups 2, 1, 0 and the next 31 must be read before group 29 starts to
  // overwrite page 1, which leaves 8 cycles. A group therefore starts in the
  // cycle after the previous one ends, with no bubble.

  reg                   rd_active_q;
  reg  [SX_GROUP_W-1:0] rd_group_q;
  reg  [ SX_SBLK_W-1:0] rd_sblk_q;
  reg                   rd_half_q;
  reg  [   TOKEN_W-1:0] rd_tokens_q;
  reg                   rd_set_q;

  wire                  rd_end;
  wire                  rd_go;
  wire [SX_GROUP_W-1:0] rd_group_next;

  assign rd_end        = rd_active_q & (rd_sblk_q == SBLK_LAST) & rd_half_q;
  assign rd_go         = (rd_tokens_q != {TOKEN_W{1'b0}}) & (~rd_active_q | rd_end);
  assign rd_group_next = rd_end ? rd_group_q - 1'b1 : rd_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_group_q  <= GROUP_FIRST;
      rd_sblk_q   <= {SX_SBLK_W{1'b0}};
      rd_half_q   <= 1'b0;
      rd_tokens_q <= {TOKEN_W{1'b0}};
      rd_set_q    <= 1'b0;
    end else begin
      rd_tokens_q <= rd_tokens_q + {1'b0, wr_tokens} - {{(TOKEN_W - 1) {1'b0}}, rd_go};
      rd_group_q  <= rd_group_next;
      rd_active_q <= rd_go | (rd_active_q & ~rd_end);
      if (rd_go) begin
        rd_sblk_q <= {SX_SBLK_W{1'b0}};
        rd_half_q <= 1'b0;
      end else if (rd_active_q) begin
        {rd_sblk_q, rd_half_q} <= {rd_sblk_q, rd_half_q} + 1'b1;
      end
      if (rd_go & (rd_group_next == GROUP_FIRST)) begin
        rd_set_q <= wr_set;
      end
    end
  end

  // ===========================================================================
  // Bank addresses
  // ===========================================================================

  wire rd_parity;

  assign rd_parity  = (rd_group_q <= PARITY_GROUP_TOP);
  assign rd_info_en = {SX_BANKS{rd_active_q & ~rd_parity}};
  assign rd_fec_en  = {SX_BANKS{rd_active_q & rd_parity & (TX == 0)}};

  // Bank k holds column c of sub-block b where c = b - k mod 16
  genvar bank;
  generate
    for (bank = 0; bank < SX_BANKS; bank = bank + 1) begin : g_addr
      wire [3:0] rd_col;
      assign rd_col = rd_sblk_q - bank[3:0];
      assign rd_addr[PAGE_ADDR_W*bank+:PAGE_ADDR_W] = {rd_group_q[0], rd_half_q, rd_col};
    end
  endgenerate

  // ===========================================================================
  // Read data stage
  // ===========================================================================

  reg                  r1_valid_q;
  reg [SX_GROUP_W-1:0] r1_group_q;
  reg [ SX_SBLK_W-1:0] r1_sblk_q;
  reg                  r1_half_q;
  reg                  r1_set_q;
  reg                  r1_parity_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q  <= 1'b0;
      r1_group_q  <= {SX_GROUP_W{1'b0}};
      r1_sblk_q   <= {SX_SBLK_W{1'b0}};
      r1_half_q   <= 1'b0;
      r1_set_q    <= 1'b0;
      r1_parity_q <= 1'b0;
    end else begin
      r1_valid_q  <= rd_active_q;
      r1_group_q  <= rd_group_q;
      r1_sblk_q   <= rd_sblk_q;
      r1_half_q   <= rd_half_q;
      r1_set_q    <= rd_set_q;
      r1_parity_q <= rd_parity;
    end
  end

  // Parity groups come from the FEC store, or are zero on transmit
  wire    [HALF_W-1:0] r1_bank_data;
  reg     [HALF_W-1:0] r1_cols;
  reg     [       3:0] r1_bank;
  integer              col;

  assign r1_bank_data = !r1_parity_q ? rd_info_data : (TX == 0) ? rd_fec_data : {HALF_W{1'b0}};

  always @(*) begin
    for (col = 0; col < SX_LANES; col = col + 1) begin
      r1_bank = r1_sblk_q - col[3:0];
      r1_cols[ENTRY_W*col+:ENTRY_W] = r1_bank_data[ENTRY_W*r1_bank+:ENTRY_W];
    end
  end

  // ===========================================================================
  // Sub-block register
  // ===========================================================================

  reg [    HALF_W-1:0] low_cols_q;
  reg [   BLOCK_W-1:0] blk_cols_q;
  reg                  blk_live_q;
  reg                  blk_second_q;
  reg [SX_GROUP_W-1:0] blk_group_q;
  reg [ SX_SBLK_W-1:0] blk_sblk_q;
  reg                  blk_set_q;

  always @(posedge clk) begin
    if (r1_valid_q & ~r1_half_q) begin
      low_cols_q <= r1_cols;
    end
    if (r1_valid_q & r1_half_q) begin
      blk_cols_q <= {r1_cols, low_cols_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_live_q   <= 1'b0;
      blk_second_q <= 1'b0;
      blk_group_q  <= {SX_GROUP_W{1'b0}};
      blk_sblk_q   <= {SX_SBLK_W{1'b0}};
      blk_set_q    <= 1'b0;
    end else begin
      blk_live_q   <= r1_valid_q & r1_half_q;
      blk_second_q <= blk_live_q;
      if (r1_valid_q & r1_half_q) begin
        blk_group_q <= r1_group_q;
        blk_sblk_q  <= r1_sblk_q;
        blk_set_q   <= r1_set_q;
      end
    end
  end

  // ===========================================================================
  // Segment select
  // ===========================================================================

  // Horizontal lane k takes row 16h+k of every column. Slope lane k takes
  // row 16h+k+j+1 of column j, which lands in slope sub-block b - g/2.
  wire                 out_half;
  wire    [       3:0] out_slp_sblk;
  reg     [HALF_W-1:0] out_hor_data;
  reg     [HALF_W-1:0] out_slp_data;
  reg     [       4:0] out_hor_bit;
  reg     [       4:0] out_slp_bit;
  integer              lane;
  integer              colj;

  assign out_half     = blk_second_q;
  assign out_slp_sblk = blk_sblk_q - blk_group_q[4:1];

  always @(*) begin
    for (lane = 0; lane < SX_LANES; lane = lane + 1) begin
      for (colj = 0; colj < SX_GROUP_COLS; colj = colj + 1) begin
        out_hor_bit = {out_half, lane[3:0]};
        out_slp_bit = out_hor_bit + colj[4:0] + 5'd1;
        out_hor_data[ENTRY_W*lane+colj] = blk_cols_q[ENTRY_W*colj+{27'd0, out_hor_bit}];
        out_slp_data[ENTRY_W*lane+colj] = blk_cols_q[ENTRY_W*colj+{27'd0, out_slp_bit}];
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  reg                   seg_valid_q;
  reg                   seg_set_q;
  reg  [SX_GROUP_W-1:0] seg_group_q;
  reg                   seg_first_q;
  reg                   seg_last_q;
  reg  [  SX_ROW_W-1:0] seg_hor_row_q;
  reg  [  SX_ROW_W-1:0] seg_slp_row_q;
  reg  [    HALF_W-1:0] seg_hor_data_q;
  reg  [    HALF_W-1:0] seg_slp_data_q;

  wire                  out_valid;

  assign out_valid = blk_live_q | blk_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q   <= 1'b0;
      seg_set_q     <= 1'b0;
      seg_group_q   <= {SX_GROUP_W{1'b0}};
      seg_first_q   <= 1'b0;
      seg_last_q    <= 1'b0;
      seg_hor_row_q <= {SX_ROW_W{1'b0}};
      seg_slp_row_q <= {SX_ROW_W{1'b0}};
    end else begin
      seg_valid_q <= out_valid;
      if (out_valid) begin
        seg_set_q <= blk_set_q;
        seg_group_q <= blk_group_q;
        seg_first_q <= (blk_group_q == GROUP_FIRST) & (blk_sblk_q == {SX_SBLK_W{1'b0}}) & ~out_half;
        seg_last_q <= (blk_group_q == {SX_GROUP_W{1'b0}}) & (blk_sblk_q == SBLK_LAST) & out_half;
        seg_hor_row_q <= {blk_sblk_q, out_half, 4'b0000};
        seg_slp_row_q <= {out_slp_sblk, out_half, 4'b0000};
      end else begin
        seg_first_q <= 1'b0;
        seg_last_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_valid) begin
      seg_hor_data_q <= out_hor_data;
      seg_slp_data_q <= out_slp_data;
    end
  end

  assign ilv_seg_valid    = seg_valid_q;
  assign ilv_seg_set      = seg_set_q;
  assign ilv_seg_group    = seg_group_q;
  assign ilv_seg_first    = seg_first_q;
  assign ilv_seg_last     = seg_last_q;
  assign ilv_seg_hor_row  = seg_hor_row_q;
  assign ilv_seg_hor_data = seg_hor_data_q;
  assign ilv_seg_slp_row  = seg_slp_row_q;
  assign ilv_seg_slp_data = seg_slp_data_q;

endmodule
