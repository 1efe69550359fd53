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
    input  wire         mux_page_done,
    input  wire         mux_done_page,
    output wire [  1:0] par_page_ready,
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
  localparam PAR_BANKS = 8;
  localparam PAR_BANK_W = 3;
  localparam PAR_DEPTH = 32;
  localparam PAR_ADDR_W = 5;
  localparam CHUNK_W = TILE_ROWS;
  localparam integer TILE_ROW_MAX = TILE_ROWS - 1;
  localparam [TILE_ROW_W-1:0] TILE_ROW_LAST = TILE_ROW_MAX[TILE_ROW_W-1:0];
  localparam integer SBLK_MAX = SX_SBLKS - 1;
  localparam [SX_SBLK_W-1:0] SBLK_LAST = SBLK_MAX[SX_SBLK_W-1:0];
  localparam PAGES = 2;

  // ===========================================================================
  // Row staging
  // ===========================================================================

  wire [TILE_ROW_W-1:0] wr_row = solve_row_index[TILE_ROW_W-1:0];
  wire [ SX_SBLK_W-1:0] wr_sblk = solve_row_index[SX_ROW_W-1:TILE_ROW_W];
  wire                  wr_tile_done = solve_row_valid && (wr_row == TILE_ROW_LAST);

  // Column groups are rotated by the sub-block as the row arrives, so that
  // chunk b of every staged row already belongs to bank b.
  wire [  PAR_COLS-1:0] rot_stage                                                   [0:PAR_BANK_W];

  assign rot_stage[0] = solve_row_bits;

  genvar step;
  generate
    for (step = 0; step < PAR_BANK_W; step = step + 1) begin : g_rot_step
      localparam SHIFT = TILE_COLS << step;
      assign rot_stage[step+1] = wr_sblk[step] ?
          {rot_stage[step][PAR_COLS-SHIFT-1:0], rot_stage[step][PAR_COLS-1:PAR_COLS-SHIFT]} :
          rot_stage[step];
    end
  endgenerate

  wire [PAR_COLS-1:0] wr_rot_row = rot_stage[PAR_BANK_W];

  // The 32 rows of a sub-block arrive on consecutive cycles, so the staging
  // rows shift every cycle without an enable.
  reg [PAR_COLS-1:0] par_stage_q[0:TILE_ROWS-1];

  integer stage_idx;
  always @(posedge clk) begin
    par_stage_q[0] <= wr_rot_row;
    for (stage_idx = 1; stage_idx < TILE_ROWS; stage_idx = stage_idx + 1) begin
      par_stage_q[stage_idx] <= par_stage_q[stage_idx-1];
    end
  end

  // The tiles are written one cycle after the last row, from strong flops
  // without reset, because each write control drives the pins of 48
  // register files. The write strobe is reloaded every cycle.
  reg                      par_wr_en_s3;
  reg     [PAR_ADDR_W-1:0] par_wr_addr_s3[0:PAR_BANKS-1];

  integer                  addr_idx;
  always @(posedge clk) begin
    par_wr_en_s3 <= wr_tile_done;
    for (addr_idx = 0; addr_idx < PAR_BANKS; addr_idx = addr_idx + 1) begin
      par_wr_addr_s3[addr_idx] <= {
        solve_page, wr_sblk[SX_SBLK_W-1], addr_idx[CGRP_W-1:0] - wr_sblk[PAR_BANK_W-1:0]
      };
    end
  end

  // Tile of each bank
  wire [TILE_BITS-1:0] wr_tile[0:PAR_BANKS-1];

  genvar wb, tr;
  generate
    for (wb = 0; wb < PAR_BANKS; wb = wb + 1) begin : g_tile
      for (tr = 0; tr < TILE_ROWS; tr = tr + 1) begin : g_tile_row
        assign wr_tile[wb][TILE_COLS*tr+:TILE_COLS] =
            par_stage_q[TILE_ROWS-1-tr][TILE_COLS*wb+:TILE_COLS];
      end
    end
  endgenerate

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Bank of the first tile of the upper half-word
  wire [PAR_BANK_W-1:0] rd_rotate = {mux_rd_base[0], 2'b00} + mux_rd_cgrp;

  reg  [PAR_BANK_W-1:0] par_rotate_s2;
  reg  [ TILE_COLS-1:0] par_col_s2                                        [0:PAR_BANKS-1];

  wire [ TILE_BITS-1:0] bank_rdata                                        [0:PAR_BANKS-1];
  wire [   CHUNK_W-1:0] bank_chunk                                        [0:PAR_BANKS-1];

  genvar bank, row, col;
  generate
    for (bank = 0; bank < PAR_BANKS; bank = bank + 1) begin : g_bank
      localparam [PAR_BANK_W-1:0] BANK_ID = bank;

      // Read side
      wire [PAR_BANK_W-1:0] rd_offset = BANK_ID - rd_rotate;
      wire rd_second = rd_offset[PAR_BANK_W-1];
      wire rd_part_msb = mux_rd_base[1] ^ (rd_second && mux_rd_base[0]);
      wire rd_en = rd_second ? mux_rd_lo_en : mux_rd_hi_en;
      wire [PAR_ADDR_W-1:0] rd_addr = {mux_rd_page, rd_part_msb, mux_rd_cgrp};

      sx_ram_2p #(
          .DEPTH (PAR_DEPTH),
          .WIDTH (TILE_BITS),
          .ADDR_W(PAR_ADDR_W)
      ) u_page_bank (
          .clk        (clk),
          .ram_wr_en  (par_wr_en_s3),
          .ram_wr_addr(par_wr_addr_s3[bank]),
          .ram_wr_data(wr_tile[bank]),
          .ram_rd_en  (rd_en),
          .ram_rd_addr(rd_addr),
          .ram_rd_data(bank_rdata[bank])
      );

      // One-hot column select of the bank, on strong flops without reset
      wire [CGRP_W-1:0] rd_col = rd_second ? mux_rd_col_lo : mux_rd_col_hi;

      for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col_pick
        localparam [CGRP_W-1:0] COL_ID = col;
        always @(posedge clk) begin
          par_col_s2[bank][col] <= (rd_col == COL_ID);
        end
      end

      // Column select, lowest row to the most significant bit
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_chunk
        assign bank_chunk[bank][CHUNK_W-1-row] =
            |(bank_rdata[bank][TILE_COLS*row+:TILE_COLS] & par_col_s2[bank]);
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_rotate_s2 <= {PAR_BANK_W{1'b0}};
    end else begin
      par_rotate_s2 <= rd_rotate;
    end
  end

  // ===========================================================================
  // Gather and rotate
  // ===========================================================================

  // The rotation is held one-hot on strong flops without reset. Slot s
  // takes bank s + r when bit r is set, so each flop steers one chunk per
  // slot.
  reg [   CHUNK_W-1:0] par_chunk_s3 [0:PAR_BANKS-1];
  reg [ PAR_BANKS-1:0] par_rotate_s3;

  integer chunk_idx;
  always @(posedge clk) begin
    for (chunk_idx = 0; chunk_idx < PAR_BANKS; chunk_idx = chunk_idx + 1) begin
      par_chunk_s3[chunk_idx]  <= bank_chunk[chunk_idx];
      par_rotate_s3[chunk_idx] <= (par_rotate_s2 == chunk_idx[PAR_BANK_W-1:0]);
    end
  end

  genvar slot, turn;
  generate
    for (slot = 0; slot < PAR_BANKS; slot = slot + 1) begin : g_slot
      wire [CHUNK_W-1:0] slot_term[0:PAR_BANKS-1];
      for (turn = 0; turn < PAR_BANKS; turn = turn + 1) begin : g_turn
        if (turn == 0) begin : g_first
          assign slot_term[turn] = {CHUNK_W{par_rotate_s3[turn]}} &
              par_chunk_s3[(slot+turn)%PAR_BANKS];
        end else begin : g_next
          assign slot_term[turn] = slot_term[turn-1] |
              ({CHUNK_W{par_rotate_s3[turn]}} & par_chunk_s3[(slot+turn)%PAR_BANKS]);
        end
      end
      assign par_rd_word[2*SX_HALF_BITS-1-CHUNK_W*slot-:CHUNK_W] = slot_term[PAR_BANKS-1];
    end
  endgenerate

  // ===========================================================================
  // Page ready flags
  // ===========================================================================

  // A flag rises with the last tile write of its page and falls when the mux
  // has passed the last FEC position of the superframe that used the page.
  reg             par_wr_last_s3;
  reg             par_wr_page_s3;
  reg [PAGES-1:0] par_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_wr_last_s3 <= 1'b0;
      par_wr_page_s3 <= 1'b0;
      par_ready_q    <= {PAGES{1'b0}};
    end else begin
      par_wr_last_s3 <= wr_tile_done && (wr_sblk == SBLK_LAST);
      par_wr_page_s3 <= solve_page;
      if (par_wr_last_s3) begin
        par_ready_q[par_wr_page_s3] <= 1'b1;
      end
      if (mux_page_done) begin
        par_ready_q[mux_done_page] <= 1'b0;
      end
    end
  end

  assign par_page_ready = par_ready_q;

endmodule
