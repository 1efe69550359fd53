// =============================================================================
// sx_enc.v : enhanced-FEC encoder
// =============================================================================

module sx_enc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         aln_tx_valid,
    input  wire [255:0] aln_tx_data,
    input  wire         aln_tx_sof,
    input  wire         aln_tx_sfs,
    input  wire         csr_tx_fec_en,
    output wire         line_tx_valid,
    output wire [255:0] line_tx_data
);

  `include "sx_geom.vh"

  localparam SYN_LANES = 2 * SX_BANKS;
  localparam SEG_BITS = SX_LANES * SX_SYN_W;

  // Frame starts travel inside the data, and the set rule is fixed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Input register
  // ===========================================================================

  reg                     enc_in_valid_s0;
  reg                     enc_in_sfs_s0;
  reg                     enc_in_fec_en_s0;
  reg  [SX_WORD_BITS-1:0] enc_in_data_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_valid_s0  <= 1'b0;
      enc_in_sfs_s0    <= 1'b0;
      enc_in_fec_en_s0 <= 1'b0;
    end else begin
      enc_in_valid_s0  <= aln_tx_valid;
      enc_in_sfs_s0    <= aln_tx_valid && aln_tx_sfs;
      enc_in_fec_en_s0 <= csr_tx_fec_en;
    end
  end

  always @(posedge clk) begin
    enc_in_data_s0 <= aln_tx_data;
  end

  // ===========================================================================
  // Interleaver and remainder lanes
  // ===========================================================================

  wire                  ilv_sf_start;
  wire                  ilv_sf_set;
  wire                  ilv_seg_valid;
  wire                  ilv_seg_set;
  wire [SX_GROUP_W-1:0] ilv_seg_group;
  wire                  ilv_seg_first;
  wire                  ilv_seg_last;
  wire [  SX_ROW_W-1:0] ilv_seg_hor_row;
  wire [  SEG_BITS-1:0] ilv_seg_hor_data;
  wire [  SX_ROW_W-1:0] ilv_seg_slp_row;
  wire [  SEG_BITS-1:0] ilv_seg_slp_data;

  // Every superframe ends cleanly on this path, so the set toggles at
  // each start.
  sx_ilv #(
      .TX(1)
  ) u_ilv (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_in_valid    (enc_in_valid_s0),
      .ilv_in_data     (enc_in_data_s0),
      .ilv_in_sfs      (enc_in_sfs_s0),
      .ilv_in_sf_end   (enc_in_sfs_s0),
      .ilv_in_sf_ok    (1'b1),
      .ilv_sf_start    (ilv_sf_start),
      .ilv_sf_set      (ilv_sf_set),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data)
  );

  wire                          syn_done;
  wire                          syn_done_set;
  wire                          solve_set;
  wire [         SYN_LANES-1:0] solve_rd_req;
  wire [SYN_LANES*SX_ROW_W-1:0] solve_rd_row;
  wire [SYN_LANES*SX_SYN_W-1:0] syn_rd_data;

  sx_syn #(
      .MODE(1)
  ) u_syn (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data),
      .syn_done        (syn_done),
      .syn_done_set    (syn_done_set),
      .syn_set         (solve_set),
      .syn_rd_req      (solve_rd_req),
      .syn_rd_row      (solve_rd_row),
      .syn_rd_data     (syn_rd_data),
      .syn_wb_req      ({SYN_LANES{1'b0}}),
      .syn_wb_row      ({(SYN_LANES * SX_ROW_W) {1'b0}}),
      .syn_wb_data     ({(SYN_LANES * SX_SYN_W) {1'b0}}),
      .syn_xu_req      ({SYN_LANES{1'b0}}),
      .syn_xu_row      ({(SYN_LANES * SX_ROW_W) {1'b0}}),
      .syn_xu_delta    ({(SYN_LANES * SX_SYN_W) {1'b0}})
  );

  assign unused_inputs = ^{aln_tx_sof, ilv_sf_start, ilv_sf_set};

  // ===========================================================================
  // Solver and parity pages
  // ===========================================================================

  wire                solve_row_valid;
  wire [SX_ROW_W-1:0] solve_row_index;
  wire [        63:0] solve_row_bits;
  wire                solve_page;

  sx_enc_solve u_solve (
      .clk            (clk),
      .rst_n          (rst_n),
      .syn_done       (syn_done),
      .syn_done_set   (syn_done_set),
      .solve_set      (solve_set),
      .solve_rd_req   (solve_rd_req),
      .solve_rd_row   (solve_rd_row),
      .syn_rd_data    (syn_rd_data),
      .solve_row_valid(solve_row_valid),
      .solve_row_index(solve_row_index),
      .solve_row_bits (solve_row_bits),
      .solve_page     (solve_page)
  );

  wire         mux_rd_hi_en;
  wire         mux_rd_lo_en;
  wire         mux_rd_page;
  wire [  1:0] mux_rd_base;
  wire [  2:0] mux_rd_cgrp;
  wire [  2:0] mux_rd_col_hi;
  wire [  2:0] mux_rd_col_lo;
  wire [255:0] par_rd_word;

  sx_enc_par u_par (
      .clk            (clk),
      .rst_n          (rst_n),
      .solve_row_valid(solve_row_valid),
      .solve_row_index(solve_row_index),
      .solve_row_bits (solve_row_bits),
      .solve_page     (solve_page),
      .mux_rd_hi_en   (mux_rd_hi_en),
      .mux_rd_lo_en   (mux_rd_lo_en),
      .mux_rd_page    (mux_rd_page),
      .mux_rd_base    (mux_rd_base),
      .mux_rd_cgrp    (mux_rd_cgrp),
      .mux_rd_col_hi  (mux_rd_col_hi),
      .mux_rd_col_lo  (mux_rd_col_lo),
      .par_rd_word    (par_rd_word)
  );

  // ===========================================================================
  // Delay buffer and FEC mux
  // ===========================================================================

  wire         buf_out_valid;
  wire         buf_out_sfs;
  wire         buf_out_fec_en;
  wire [255:0] buf_out_data;

  sx_enc_buf u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .enc_in_valid  (enc_in_valid_s0),
      .enc_in_data   (enc_in_data_s0),
      .enc_in_sfs    (enc_in_sfs_s0),
      .enc_in_fec_en (enc_in_fec_en_s0),
      .buf_out_valid (buf_out_valid),
      .buf_out_sfs   (buf_out_sfs),
      .buf_out_fec_en(buf_out_fec_en),
      .buf_out_data  (buf_out_data)
  );

  sx_enc_mux u_mux (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_out_valid (buf_out_valid),
      .buf_out_sfs   (buf_out_sfs),
      .buf_out_fec_en(buf_out_fec_en),
      .buf_out_data  (buf_out_data),
      .par_rd_word   (par_rd_word),
      .mux_rd_hi_en  (mux_rd_hi_en),
      .mux_rd_lo_en  (mux_rd_lo_en),
      .mux_rd_page   (mux_rd_page),
      .mux_rd_base   (mux_rd_base),
      .mux_rd_cgrp   (mux_rd_cgrp),
      .mux_rd_col_hi (mux_rd_col_hi),
      .mux_rd_col_lo (mux_rd_col_lo),
      .line_tx_valid (line_tx_valid),
      .line_tx_data  (line_tx_data)
  );

endmodule
