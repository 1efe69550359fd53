// =============================================================================
// sx_itr_map.v : correction to crossing row and data address
// =============================================================================

module sx_itr_map #(
    parameter ROWS = 512
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        map_in_valid,
    input  wire        map_in_code,
    input  wire [ 8:0] map_in_row,
    input  wire [ 9:0] map_in_col,
    input  wire [31:0] map_in_delta,
    output wire        map_out_valid,
    output wire        map_out_code,
    output wire [ 8:0] map_out_cross_row,
    output wire [31:0] map_out_delta,
    output wire [10:0] map_out_word,
    output wire [ 7:0] map_out_bit,
    output wire [ 4:0] map_out_queue
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sx_geom.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sub-blocks of 32 rows, OTU rows of 255 half-words and 128-bit half-words
  // verilog_format: off
  localparam ROW_BITS   = $clog2(ROWS);
  localparam SBLK_BITS  = ROW_BITS - $clog2(SX_SBLK_ROWS);
  localparam [3:0] SBLK_MASK = (1 << SBLK_BITS) - 1;
  localparam HALF_LOG   = 7;
  localparam HW_W       = $clog2(ROWS / SX_SBLK_ROWS * SX_OTU_ROW_HALVES);
  localparam OTU_ROW_W  = (ROWS > SX_SBLK_ROWS) ? $clog2(ROWS / SX_SBLK_ROWS) : 1;
  localparam INFO_K_W   = SX_COL_W + ROW_BITS;
  localparam FEC_K_W    = 6 + ROW_BITS;
  localparam FEC_M_W    = FEC_K_W - HALF_LOG;
  localparam FEC_HALF_W = OTU_ROW_W + 8;
  // verilog_format: on

  // Reciprocal of 239 as 4388 / 2^20, exact for every half-word index below 3824
  // verilog_format: off
  localparam RECIP_239   = 4388;
  localparam RECIP_SHIFT = 20;
  localparam PROD_W      = HW_W + 13;
  // verilog_format: on

  // verilog_format: off
  localparam [9:0] INFO_TOP_COL = SX_CODE_LEN - 1;
  localparam [9:0] FEC_COLS     = 2 * SX_GROUP_COLS;
  // verilog_format: on

  // ===========================================================================
  // Stage 1: horizontal row, crossing row, half-word index
  // ===========================================================================

  wire [         8:0] hor_row_m0;
  wire [         8:0] slp_row_m0;
  wire                fec_m0;
  wire [         9:0] info_col_m0;
  wire [         5:0] fec_col_m0;
  wire [INFO_K_W-1:0] info_k_m0;
  wire [ FEC_K_W-1:0] fec_k_m0;
  wire [    HW_W-1:0] info_hw_m0;
  wire [ FEC_M_W-1:0] fec_m_m0;
  wire [         6:0] low_m0;

  // Slope map and its inverse, per code definition section 3, with the
  // sub-block difference taken modulo the sub-block count
  assign slp_row_m0[8:5] = (map_in_row[8:5] - map_in_col[9:6]) & SBLK_MASK;
  assign slp_row_m0[4:0] = map_in_row[4:0] - map_in_col[4:0] - 5'd1;

  assign hor_row_m0[8:5] = (map_in_code == SX_CODE_HOR) ? map_in_row[8:5] :
      (map_in_row[8:5] + map_in_col[9:6]) & SBLK_MASK;
  assign hor_row_m0[4:0] = (map_in_code == SX_CODE_HOR) ? map_in_row[4:0] :
      map_in_row[4:0] + map_in_col[4:0] + 5'd1;

  // Bit k of a field in transmission order is row k mod ROWS, so the
  // half-word is k / 128 and the row within it k mod 128
  assign fec_m0 = map_in_col < FEC_COLS;
  assign info_col_m0 = INFO_TOP_COL - map_in_col;
  assign fec_col_m0 = ~map_in_col[5:0];
  assign info_k_m0 = {info_col_m0, hor_row_m0[ROW_BITS-1:0]};
  assign fec_k_m0 = {fec_col_m0, hor_row_m0[ROW_BITS-1:0]};
  assign info_hw_m0 = info_k_m0[INFO_K_W-1:HALF_LOG];
  assign fec_m_m0 = fec_k_m0[FEC_K_W-1:HALF_LOG];
  assign low_m0 = fec_m0 ? fec_k_m0[HALF_LOG-1:0] : info_k_m0[HALF_LOG-1:0];

  reg               valid_m1;
  reg               code_m1;
  reg [        8:0] cross_row_m1;
  reg [       31:0] delta_m1;
  reg [        6:0] low_m1;
  reg               fec_m1;
  reg [   HW_W-1:0] info_hw_m1;
  reg [FEC_M_W-1:0] fec_m_m1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
    end else begin
      valid_m1 <= map_in_valid;
    end
  end

  always @(posedge clk) begin
    if (map_in_valid) begin
      code_m1      <= map_in_code;
      cross_row_m1 <= (map_in_code == SX_CODE_HOR) ? slp_row_m0 : hor_row_m0;
      delta_m1     <= map_in_delta;
      low_m1       <= low_m0;
      fec_m1       <= fec_m0;
      info_hw_m1   <= info_hw_m0;
      fec_m_m1     <= fec_m_m0;
    end
  end

  // ===========================================================================
  // Stage 2: OTU row, half-word of the superframe, word and bit
  // ===========================================================================

  // Only the OTU row bits of the product are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    PROD_W-1:0] info_prod_m1;
  wire [   FEC_M_W+3:0] fec_m_wide_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ OTU_ROW_W-1:0] info_otu_row_m1;
  wire [      HW_W-1:0] info_half_m1;
  wire [ OTU_ROW_W-1:0] fec_otu_row_m1;
  wire [           3:0] fec_pos_m1;
  wire [FEC_HALF_W-1:0] fec_half_m1;
  wire [      HW_W-1:0] half_m1;

  assign info_prod_m1 = info_hw_m1 * RECIP_239[12:0];
  assign info_otu_row_m1 = info_prod_m1[RECIP_SHIFT+:OTU_ROW_W];
  assign info_half_m1 = info_hw_m1 + {{(HW_W - OTU_ROW_W - 4) {1'b0}}, info_otu_row_m1, 4'd0};

  // FEC half-word m of the superframe is position m mod 16 of OTU row m / 16
  assign fec_m_wide_m1 = {4'd0, fec_m_m1};
  assign fec_otu_row_m1 = fec_m_wide_m1[4+:OTU_ROW_W];
  assign fec_pos_m1 = fec_m_m1[3:0];
  assign fec_half_m1     = {fec_otu_row_m1, 8'd0} - {8'd0, fec_otu_row_m1} +
      SX_INFO_HALVES[FEC_HALF_W-1:0] + {{(FEC_HALF_W - 4) {1'b0}}, fec_pos_m1};

  assign half_m1 = fec_m1 ? fec_half_m1[HW_W-1:0] : info_half_m1;

  reg        valid_m2;
  reg        code_m2;
  reg [ 8:0] cross_row_m2;
  reg [31:0] delta_m2;
  reg [10:0] word_m2;
  reg [ 7:0] bit_m2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m2 <= 1'b0;
    end else begin
      valid_m2 <= valid_m1;
    end
  end

  // Bit 255 carries the lowest row of the first half-word
  always @(posedge clk) begin
    if (valid_m1) begin
      code_m2      <= code_m1;
      cross_row_m2 <= cross_row_m1;
      delta_m2     <= delta_m1;
      word_m2      <= half_m1[HW_W-1:1];
      bit_m2       <= {~half_m1[0], ~low_m1};
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign map_out_valid     = valid_m2;
  assign map_out_code      = code_m2;
  assign map_out_cross_row = cross_row_m2;
  assign map_out_delta     = delta_m2;
  assign map_out_word      = word_m2;
  assign map_out_bit       = bit_m2;
  assign map_out_queue     = {word_m2[10:7], word_m2[0]};

endmodule
