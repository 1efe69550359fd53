// =============================================================================
// sx_enc_par.v : parity pages, row write and column read
// =============================================================================

module sx_enc_par (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         solve_row_valid,
    input  wire [  8:0] solve_row_index,
    input  wire [ 63:0] solve_row_bits,
    input  wire         solve_page,
    input  wire         mux_rd_hi_en,
    input  wire         mux_rd_lo_en,
    input  wire         mux_rd_page,
    input  wire [  1:0] mux_rd_base,
    input  wire [  2:0] mux_rd_cgrp,
    input  wire [  2:0] mux_rd_col_hi,
    input  wire [  2:0] mux_rd_col_lo,
    output wire [255:0] par_rd_word
);

  `include "sx_geom.vh"

  // A bank word is a tile of one sub-block by 8 columns. Tile (sub-block s,
  // column group c) sits in bank (s + c) mod 8, so the 8 tiles of a sub-block
  // and the 8 sub-blocks of two adjacent half-words fall in distinct banks.
  localparam PAR_COLS = 64;
  localparam TILE_ROWS = SX_SBLK_ROWS;
  localparam TILE_ROW_W = 5;
  localparam TILE_COLS = 8;
  localparam TILE_BITS = TILE_ROWS * TILE_COLS;
  localparam CGRP_W = 3;
  localparam CGRPS = PAR_COLS / TILE_COLS;
  localparam PAR_BANKS = 8;
  localparam PAR_BANK_W = 3;
  localparam PAR_DEPTH = 32;
  localparam PAR_ADDR_W = 5;
  localparam CHUNK_W = TILE_ROWS;
  localparam integer TILE_ROW_MAX = TILE_ROWS - 1;
  localparam [TILE_ROW_W-1:0] TILE_ROW_LAST = TILE_ROW_MAX[TILE_ROW_W-1:0];

  // ===========================================================================
  // Row staging
  // ===========================================================================

  reg  [  PAR_COLS-1:0] par_stage_q                                                 [0:TILE_ROWS-2];

  wire [TILE_ROW_W-1:0] wr_row = solve_row_index[TILE_ROW_W-1:0];
  wire [ SX_SBLK_W-1:0] wr_sblk = solve_row_index[SX_ROW_W-1:TILE_ROW_W];
  wire                  wr_tile_done = solve_row_valid && (wr_row == TILE_ROW_LAST);

  always @(posedge clk) begin
    if (solve_row_valid && (wr_row != TILE_ROW_LAST)) begin
      par_stage_q[wr_row] <= solve_row_bits;
    end
  end

  // Tiles of the completed sub-block
  wire [TILE_BITS-1:0] wr_tile[0:CGRPS-1];

  genvar cg, tr;
  generate
    for (cg = 0; cg < CGRPS; cg = cg + 1) begin : g_tile
      for (tr = 0; tr < TILE_ROWS; tr = tr + 1) begin : g_tile_row
        if (tr == TILE_ROWS - 1) begin : g_last
          assign wr_tile[cg][TILE_COLS*tr+:TILE_COLS] = solve_row_bits[TILE_COLS*cg+:TILE_COLS];
        end else begin : g_held
          assign wr_tile[cg][TILE_COLS*tr+:TILE_COLS] = par_stage_q[tr][TILE_COLS*cg+:TILE_COLS];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Bank of the first tile of the upper half-word
  wire [PAR_BANK_W-1:0] rd_rotate = {mux_rd_base[0], 2'b00} + mux_rd_cgrp;

  reg  [ PAR_BANKS-1:0] par_half_s2;
  reg  [    CGRP_W-1:0] par_col_hi_s2;
  reg  [    CGRP_W-1:0] par_col_lo_s2;
  reg  [PAR_BANK_W-1:0] par_rotate_s2;

  wire [ PAR_BANKS-1:0] rd_half;
  wire [ TILE_BITS-1:0] bank_rdata                                        [0:PAR_BANKS-1];
  wire [   CHUNK_W-1:0] bank_chunk                                        [0:PAR_BANKS-1];

  genvar bank, row;
  generate
    for (bank = 0; bank < PAR_BANKS; bank = bank + 1) begin : g_bank
      localparam [PAR_BANK_W-1:0] BANK_ID = bank;

      // Write side
      wire [CGRP_W-1:0] wr_cgrp = BANK_ID - wr_sblk[PAR_BANK_W-1:0];
      wire [PAR_ADDR_W-1:0] wr_addr = {solve_page, wr_sblk[SX_SBLK_W-1], wr_cgrp};

      // Read side
      wire [PAR_BANK_W-1:0] rd_offset = BANK_ID - rd_rotate;
      wire rd_second = rd_offset[PAR_BANK_W-1];
      wire rd_part_msb = mux_rd_base[1] ^ (rd_second && mux_rd_base[0]);
      wire rd_en = rd_second ? mux_rd_lo_en : mux_rd_hi_en;
      wire [PAR_ADDR_W-1:0] rd_addr = {mux_rd_page, rd_part_msb, mux_rd_cgrp};

      assign rd_half[bank] = rd_second;

      sx_ram_2p #(
          .DEPTH (PAR_DEPTH),
          .WIDTH (TILE_BITS),
          .ADDR_W(PAR_ADDR_W)
      ) u_page_bank (
          .clk        (clk),
          .ram_wr_en  (wr_tile_done),
          .ram_wr_addr(wr_addr),
          .ram_wr_data(wr_tile[wr_cgrp]),
          .ram_rd_en  (rd_en),
          .ram_rd_addr(rd_addr),
          .ram_rd_data(bank_rdata[bank])
      );

      // Column select, lowest row to the most significant bit
      wire [CGRP_W-1:0] rd_col = par_half_s2[bank] ? par_col_lo_s2 : par_col_hi_s2;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_chunk
        localparam [TILE_ROW_W-1:0] ROW_ID = row;
        assign bank_chunk[bank][CHUNK_W-1-row] = bank_rdata[bank][{ROW_ID, rd_col}];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_half_s2   <= {PAR_BANKS{1'b0}};
      par_col_hi_s2 <= {CGRP_W{1'b0}};
      par_col_lo_s2 <= {CGRP_W{1'b0}};
      par_rotate_s2 <= {PAR_BANK_W{1'b0}};
    end else begin
      par_half_s2   <= rd_half;
      par_col_hi_s2 <= mux_rd_col_hi;
      par_col_lo_s2 <= mux_rd_col_lo;
      par_rotate_s2 <= rd_rotate;
    end
  end

  // ===========================================================================
  // Gather and rotate
  // ===========================================================================

  reg     [   CHUNK_W-1:0] par_chunk_s3  [0:PAR_BANKS-1];
  reg     [PAR_BANK_W-1:0] par_rotate_s3;

  integer                  chunk_idx;
  always @(posedge clk) begin
    for (chunk_idx = 0; chunk_idx < PAR_BANKS; chunk_idx = chunk_idx + 1) begin
      par_chunk_s3[chunk_idx] <= bank_chunk[chunk_idx];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_rotate_s3 <= {PAR_BANK_W{1'b0}};
    end else begin
      par_rotate_s3 <= par_rotate_s2;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < PAR_BANKS; slot = slot + 1) begin : g_slot
      localparam [PAR_BANK_W-1:0] SLOT_ID = slot;
      wire [PAR_BANK_W-1:0] src_bank = SLOT_ID + par_rotate_s3;
      assign par_rd_word[2*SX_HALF_BITS-1-CHUNK_W*slot-:CHUNK_W] = par_chunk_s3[src_bank];
    end
  endgenerate

endmodule
