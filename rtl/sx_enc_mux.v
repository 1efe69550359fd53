// =============================================================================
// sx_enc_mux.v : superframe position and FEC field mux
// =============================================================================

module sx_enc_mux (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         buf_out_valid,
    input  wire         buf_out_sfs,
    input  wire         buf_out_fec_en,
    input  wire [255:0] buf_out_data,
    input  wire [255:0] par_rd_word,
    input  wire [  1:0] par_page_ready,
    output wire         mux_page_done,
    output wire         mux_done_page,
    output wire         mux_rd_hi_en,
    output wire         mux_rd_lo_en,
    output wire         mux_rd_page,
    output wire [  1:0] mux_rd_base,
    output wire [  2:0] mux_rd_cgrp,
    output wire [  2:0] mux_rd_col_hi,
    output wire [  2:0] mux_rd_col_lo,
    output wire         line_tx_valid,
    output wire [255:0] line_tx_data,
    output wire         mux_tx_late
);

  `include "sx_geom.vh"

  localparam POS_W = 8;
  localparam OTU_ROW_W = 4;
  localparam FEC_IDX_W = 4;
  localparam COL_W = 6;
  localparam CGRP_W = 3;
  localparam COL_SEL_W = 3;
  localparam BASE_W = 2;
  localparam [BASE_W-1:0] BASE_ONE = 1;
  localparam [POS_W-1:0] POS_FEC_FIRST = SX_INFO_HALVES;
  localparam [POS_W-1:0] POS_LO_FEC_FIRST = SX_INFO_HALVES - 1;
  localparam [POS_W-1:0] POS_LAST = SX_OTU_ROW_HALVES - 1;
  localparam [POS_W-1:0] POS_SF_LAST = SX_OTU_ROW_HALVES - 2;
  localparam [POS_W:0] POS_WRAP = SX_OTU_ROW_HALVES;
  localparam integer OTU_ROW_MAX = SX_SF_OTU_ROWS - 1;
  localparam [OTU_ROW_W-1:0] OTU_ROW_LAST = OTU_ROW_MAX[OTU_ROW_W-1:0];
  localparam [POS_W:0] POS_STEP = 2;

  // ===========================================================================
  // Position of the next word
  // ===========================================================================

  reg mux_active_q;
  reg [POS_W-1:0] mux_pos_q;
  reg [OTU_ROW_W-1:0] mux_otu_row_q;
  reg mux_page_q;
  reg mux_fec_en_q;

  reg mux_hi_fec_q;
  reg mux_lo_fec_q;
  reg mux_first_fec_q;
  reg [BASE_W-1:0] mux_base_q;
  reg [CGRP_W-1:0] mux_cgrp_q;
  reg [COL_SEL_W-1:0] mux_col_hi_q;
  reg [COL_SEL_W-1:0] mux_col_lo_q;

  // A superframe start is position zero, which is never a FEC half-word.
  // The page register resets to one, like the solver's, so the first
  // superframe reads page zero.
  wire word_active = buf_out_sfs || mux_active_q;
  wire [POS_W-1:0] word_pos = buf_out_sfs ? {POS_W{1'b0}} : mux_pos_q;
  wire [OTU_ROW_W-1:0] word_otu_row = buf_out_sfs ? {OTU_ROW_W{1'b0}} : mux_otu_row_q;
  wire word_page = buf_out_sfs ? ~mux_page_q : mux_page_q;
  wire word_fec_en = buf_out_sfs ? buf_out_fec_en : mux_fec_en_q;
  wire word_last = (word_otu_row == OTU_ROW_LAST) && (word_pos == POS_SF_LAST);
  wire word_in_sf = buf_out_valid && !buf_out_sfs && mux_active_q;
  wire word_hi_fec = word_in_sf && mux_hi_fec_q;
  wire word_lo_fec = word_in_sf && mux_lo_fec_q;
  wire word_first_fec = word_in_sf && mux_first_fec_q;

  // Advance by two half-words
  wire [POS_W:0] pos_sum = {1'b0, word_pos} + POS_STEP;
  wire pos_wrap = pos_sum >= POS_WRAP;
  wire [    POS_W-1:0] next_pos = pos_wrap ? pos_sum[POS_W-1:0] - POS_WRAP[POS_W-1:0] :
      pos_sum[POS_W-1:0];
  wire [OTU_ROW_W-1:0] next_otu_row = pos_wrap ? word_otu_row + 1'b1 : word_otu_row;

  // FEC fields of the next word
  wire next_hi_fec = next_pos >= POS_FEC_FIRST;
  wire next_lo_fec = (next_pos >= POS_LO_FEC_FIRST) && (next_pos != POS_LAST);
  wire next_first_fec = (next_otu_row == {OTU_ROW_W{1'b0}}) && (next_pos == POS_LO_FEC_FIRST);
  wire [FEC_IDX_W-1:0] hi_fec_idx = next_pos[FEC_IDX_W-1:0] - POS_FEC_FIRST[FEC_IDX_W-1:0];
  wire [FEC_IDX_W-1:0] lo_fec_idx = next_pos[FEC_IDX_W-1:0] - POS_LO_FEC_FIRST[FEC_IDX_W-1:0];
  // Column 63 - (4 * OTU row + index / 4) is the complement of the
  // concatenation, because the sum never exceeds 63.
  wire [COL_W-1:0] hi_col = ~{next_otu_row, hi_fec_idx[FEC_IDX_W-1:BASE_W]};
  wire [COL_W-1:0] lo_col = ~{next_otu_row, lo_fec_idx[FEC_IDX_W-1:BASE_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_active_q    <= 1'b0;
      mux_pos_q       <= {POS_W{1'b0}};
      mux_otu_row_q   <= {OTU_ROW_W{1'b0}};
      mux_page_q      <= 1'b1;
      mux_fec_en_q    <= 1'b0;
      mux_hi_fec_q    <= 1'b0;
      mux_lo_fec_q    <= 1'b0;
      mux_first_fec_q <= 1'b0;
      mux_base_q      <= {BASE_W{1'b0}};
      mux_cgrp_q      <= {CGRP_W{1'b0}};
      mux_col_hi_q    <= {COL_SEL_W{1'b0}};
      mux_col_lo_q    <= {COL_SEL_W{1'b0}};
    end else if (buf_out_valid) begin
      mux_active_q    <= word_active && !word_last;
      mux_pos_q       <= next_pos;
      mux_otu_row_q   <= next_otu_row;
      mux_page_q      <= word_page;
      mux_fec_en_q    <= word_fec_en;
      mux_hi_fec_q    <= next_hi_fec;
      mux_lo_fec_q    <= next_lo_fec;
      mux_first_fec_q <= next_first_fec;
      // A word whose upper half is information takes the lower half as its
      // second half-word, so the base index is one below the lower one.
      mux_base_q      <= next_hi_fec ? hi_fec_idx[BASE_W-1:0] : lo_fec_idx[BASE_W-1:0] - BASE_ONE;
      mux_cgrp_q      <= next_hi_fec ? hi_col[COL_W-1:COL_SEL_W] : lo_col[COL_W-1:COL_SEL_W];
      mux_col_hi_q    <= hi_col[COL_SEL_W-1:0];
      mux_col_lo_q    <= lo_col[COL_SEL_W-1:0];
    end
  end

  // Copies of the page read controls for the 48 register-file pins. They
  // have no reset, so they map to strong flops, and they load the next state
  // every cycle, so they never hold a value of their own.
  reg              mux_rd_page_q;
  reg [BASE_W-1:0] mux_rd_base_q;
  reg [CGRP_W-1:0] mux_rd_cgrp_q;

  always @(posedge clk) begin
    if (buf_out_valid) begin
      mux_rd_page_q <= word_page;
      mux_rd_base_q <= next_hi_fec ? hi_fec_idx[BASE_W-1:0] : lo_fec_idx[BASE_W-1:0] - BASE_ONE;
      mux_rd_cgrp_q <= next_hi_fec ? hi_col[COL_W-1:COL_SEL_W] : lo_col[COL_W-1:COL_SEL_W];
    end else begin
      mux_rd_page_q <= mux_page_q;
      mux_rd_base_q <= mux_base_q;
      mux_rd_cgrp_q <= mux_cgrp_q;
    end
  end

  // ===========================================================================
  // Page readiness
  // ===========================================================================

  // The flag of the page in use is sampled every cycle. The sample taken
  // before the first FEC field decides for the whole superframe, and a late
  // superframe reads nothing from its page.
  reg  mux_ready_q;
  reg  mux_late_q;
  reg  mux_page_done_q;
  reg  mux_done_page_q;

  wire word_par_ok = mux_first_fec_q ? mux_ready_q : !mux_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_ready_q     <= 1'b0;
      mux_late_q      <= 1'b0;
      mux_page_done_q <= 1'b0;
      mux_done_page_q <= 1'b0;
    end else begin
      mux_ready_q <= par_page_ready[mux_page_q];
      if (word_first_fec) begin
        mux_late_q <= !mux_ready_q;
      end
      mux_page_done_q <= word_in_sf && word_last;
      mux_done_page_q <= mux_page_q;
    end
  end

  assign mux_page_done = mux_page_done_q;
  assign mux_done_page = mux_done_page_q;

  assign mux_rd_hi_en  = word_hi_fec && word_par_ok;
  assign mux_rd_lo_en  = word_lo_fec && word_par_ok;
  assign mux_rd_page   = mux_rd_page_q;
  assign mux_rd_base   = mux_rd_base_q;
  assign mux_rd_cgrp   = mux_rd_cgrp_q;
  assign mux_rd_col_hi = mux_col_hi_q;
  assign mux_rd_col_lo = mux_col_lo_q;

  // ===========================================================================
  // Field flags to the mux stage
  // ===========================================================================

  reg mux_valid_s2;
  reg mux_hi_fec_s2;
  reg mux_lo_fec_s2;
  reg mux_par_en_s2;
  reg mux_late_s2;
  reg mux_late_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_valid_s2  <= 1'b0;
      mux_hi_fec_s2 <= 1'b0;
      mux_lo_fec_s2 <= 1'b0;
      mux_par_en_s2 <= 1'b0;
      mux_late_s2   <= 1'b0;
      mux_late_s3   <= 1'b0;
    end else begin
      mux_valid_s2  <= buf_out_valid;
      mux_hi_fec_s2 <= word_hi_fec;
      mux_lo_fec_s2 <= word_lo_fec;
      mux_par_en_s2 <= word_fec_en && word_par_ok;
      mux_late_s2   <= word_first_fec && !mux_ready_q;
      mux_late_s3   <= mux_late_s2;
    end
  end

  // One-hot half-word selects, each driving one half of the output register.
  // The lower half keeps its word on a low load flag rather than a high hold
  // flag, so that synthesis cannot merge the two and double the fanout.
  reg mux_hi_par_s3;
  reg mux_hi_buf_s3;
  reg mux_hi_hold_s3;
  reg mux_lo_par_s3;
  reg mux_lo_buf_s3;
  reg mux_lo_load_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_hi_par_s3  <= 1'b0;
      mux_hi_buf_s3  <= 1'b0;
      mux_hi_hold_s3 <= 1'b1;
      mux_lo_par_s3  <= 1'b0;
      mux_lo_buf_s3  <= 1'b0;
      mux_lo_load_s3 <= 1'b0;
    end else begin
      mux_hi_par_s3  <= mux_valid_s2 && mux_hi_fec_s2 && mux_par_en_s2;
      mux_hi_buf_s3  <= mux_valid_s2 && !mux_hi_fec_s2;
      mux_hi_hold_s3 <= !mux_valid_s2;
      mux_lo_par_s3  <= mux_valid_s2 && mux_lo_fec_s2 && mux_par_en_s2;
      mux_lo_buf_s3  <= mux_valid_s2 && !mux_lo_fec_s2;
      mux_lo_load_s3 <= mux_valid_s2;
    end
  end

  // ===========================================================================
  // FEC mux and output register
  // ===========================================================================

  reg mux_out_valid_q;
  reg mux_out_late_q;
  reg [SX_WORD_BITS-1:0] mux_out_data_q;

  // A FEC half-word with FEC off or a late page selects nothing and leaves
  // zeros
  wire [SX_HALF_BITS-1:0] out_hi = ({SX_HALF_BITS{mux_hi_par_s3}} &
                                    par_rd_word[2*SX_HALF_BITS-1:SX_HALF_BITS]) |
      ({SX_HALF_BITS{mux_hi_buf_s3}} & buf_out_data[2*SX_HALF_BITS-1:SX_HALF_BITS]) |
      ({SX_HALF_BITS{mux_hi_hold_s3}} & mux_out_data_q[2*SX_HALF_BITS-1:SX_HALF_BITS]);
  wire [SX_HALF_BITS-1:0] out_lo = ({SX_HALF_BITS{mux_lo_par_s3}} &
                                    par_rd_word[SX_HALF_BITS-1:0]) |
      ({SX_HALF_BITS{mux_lo_buf_s3}} & buf_out_data[SX_HALF_BITS-1:0]) |
      ({SX_HALF_BITS{!mux_lo_load_s3}} & mux_out_data_q[SX_HALF_BITS-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mux_out_valid_q <= 1'b0;
      mux_out_late_q  <= 1'b0;
      mux_out_data_q  <= {SX_WORD_BITS{1'b0}};
    end else begin
      mux_out_valid_q <= mux_lo_load_s3;
      mux_out_late_q  <= mux_late_s3;
      mux_out_data_q  <= {out_hi, out_lo};
    end
  end

  assign line_tx_valid = mux_out_valid_q;
  assign line_tx_data  = mux_out_data_q;
  assign mux_tx_late   = mux_out_late_q;

endmodule
