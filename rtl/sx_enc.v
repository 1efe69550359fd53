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
    output wire [255:0] line_tx_data,
    output wire         enc_tx_late
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam SYN_LANES = 2 * SX_BANKS;
  localparam SEG_BITS = SX_LANES * SX_SYN_W;
  localparam integer WORD_MAX = SX_SF_WORDS - 1;
  localparam [SX_SF_WORD_W-1:0] WORD_LAST = WORD_MAX[SX_SF_WORD_W-1:0];
  localparam TAIL_W = 8;
  localparam integer TAIL_LOAD_AT = SX_ENC_TAIL - 3;
  localparam [TAIL_W-1:0] TAIL_LOAD = TAIL_LOAD_AT[TAIL_W-1:0];

  // Frame starts travel inside the data, and the set rule is fixed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Input register
  // ===========================================================================

  reg                     enc_in_valid_s0;
  reg                     enc_in_sfs_s0;
  reg                     enc_in_last_s0;
  reg                     enc_in_fec_en_s0;
  reg  [SX_WORD_BITS-1:0] enc_in_data_s0;

  // Word count of the superframe in progress
  reg                     enc_sf_open_q;
  reg  [SX_SF_WORD_W-1:0] enc_word_q;

  wire                    in_sf_word = aln_tx_valid && (aln_tx_sfs || enc_sf_open_q);
  wire [SX_SF_WORD_W-1:0] in_word = aln_tx_sfs ? {SX_SF_WORD_W{1'b0}} : enc_word_q;
  wire                    in_last = in_sf_word && (in_word == WORD_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_in_valid_s0  <= 1'b0;
      enc_in_sfs_s0    <= 1'b0;
      enc_in_last_s0   <= 1'b0;
      enc_in_fec_en_s0 <= 1'b0;
      enc_sf_open_q    <= 1'b0;
      enc_word_q       <= {SX_SF_WORD_W{1'b0}};
    end else begin
      enc_in_valid_s0  <= aln_tx_valid;
      enc_in_sfs_s0    <= aln_tx_valid && aln_tx_sfs;
      enc_in_last_s0   <= in_last;
      enc_in_fec_en_s0 <= csr_tx_fec_en;
      if (in_sf_word) begin
        enc_sf_open_q <= !in_last;
        enc_word_q    <= in_word + 1'b1;
      end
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
  // Encoder tail
  // ===========================================================================

  // The solve starts SX_ENC_TAIL edges after the input register samples the
  // last word, whenever syn_done came, so that the page is complete a fixed
  // time after the last word. The solver takes this start on its syn_done
  // port, with the set of the last syn_done. The input register, the load
  // and the start register take three of the tail edges.
  reg              enc_tail_on_q;
  reg [TAIL_W-1:0] enc_tail_cnt_q;
  reg              enc_solve_start_q;
  reg              enc_rem_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_tail_on_q     <= 1'b0;
      enc_tail_cnt_q    <= {TAIL_W{1'b0}};
      enc_solve_start_q <= 1'b0;
      enc_rem_set_q     <= 1'b0;
    end else begin
      enc_solve_start_q <= enc_tail_on_q && (enc_tail_cnt_q == {TAIL_W{1'b0}});
      if (enc_in_last_s0) begin
        enc_tail_on_q  <= 1'b1;
        enc_tail_cnt_q <= TAIL_LOAD;
      end else if (enc_tail_on_q) begin
        enc_tail_cnt_q <= enc_tail_cnt_q - 1'b1;
        if (enc_tail_cnt_q == {TAIL_W{1'b0}}) begin
          enc_tail_on_q <= 1'b0;
        end
      end
      if (syn_done) begin
        enc_rem_set_q <= syn_done_set;
      end
    end
  end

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
      .syn_done       (enc_solve_start_q),
      .syn_done_set   (enc_rem_set_q),
      .solve_set      (solve_set),
      .solve_rd_req   (solve_rd_req),
      .solve_rd_row   (solve_rd_row),
      .syn_rd_data    (syn_rd_data),
      .solve_row_valid(solve_row_valid),
      .solve_row_index(solve_row_index),
      .solve_row_bits (solve_row_bits),
      .solve_page     (solve_page)
  );

  wire [  1:0] par_page_ready;
  wire         mux_page_done;
  wire         mux_done_page;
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
      .mux_page_done  (mux_page_done),
      .mux_done_page  (mux_done_page),
      .par_page_ready (par_page_ready),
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
      .par_page_ready(par_page_ready),
      .mux_page_done (mux_page_done),
      .mux_done_page (mux_done_page),
      .mux_rd_hi_en  (mux_rd_hi_en),
      .mux_rd_lo_en  (mux_rd_lo_en),
      .mux_rd_page   (mux_rd_page),
      .mux_rd_base   (mux_rd_base),
      .mux_rd_cgrp   (mux_rd_cgrp),
      .mux_rd_col_hi (mux_rd_col_hi),
      .mux_rd_col_lo (mux_rd_col_lo),
      .line_tx_valid (line_tx_valid),
      .line_tx_data  (line_tx_data),
      .mux_tx_late   (enc_tx_late)
  );

endmodule
