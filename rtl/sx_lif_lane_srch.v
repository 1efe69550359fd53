// =============================================================================
// sx_lif_lane_srch.v : lane marker search over 64 bit offsets
// =============================================================================

module sx_lif_lane_srch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rxq_valid,
    input  wire [63:0] rxq_data,
    input  wire [11:0] srch_lock_sel,
    output wire        srch_valid,
    output wire        srch_hit,
    output wire [ 5:0] srch_hit_offset,
    output wire [ 7:0] srch_hit_mfas,
    output wire [63:0] srch_data
);

  `include "sx_lif_params.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam OFFSETS = SX_LIF_OFFSETS;
  localparam OFFSET_W = SX_LIF_OFFSET_W;
  localparam FAS_W = SX_LIF_FAS_BITS;
  localparam MFAS_W = 8;
  localparam DATA_FIELD_W = OFFSETS - 1 + LANE_W;
  localparam MFAS_FIELD_W = OFFSETS - 1 + MFAS_W;
  localparam MFAS_FIELD_TOP = DATA_FIELD_W - 1 - FAS_W;
  localparam DIGIT_W = 2;
  localparam DIGITS = OFFSET_W / DIGIT_W;
  localparam SEL_W = 1 << DIGIT_W;

  genvar o;
  genvar k;

  // ---------------------------------------------------------------------------
  // Stage 1 window
  // ---------------------------------------------------------------------------

  // Hits are masked until the previous word of the window is a word taken
  // since reset, so the window registers need no reset.
  reg                     srch_valid_q1;
  reg                     srch_word_ok_q1;
  reg                     srch_prev_ok_q1;
  reg  [      LANE_W-1:0] srch_word_q1;
  reg  [      LANE_W-1:0] srch_prev_q1;

  wire [DATA_FIELD_W-1:0] srch_window_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_q1   <= 1'b0;
      srch_word_ok_q1 <= 1'b0;
      srch_prev_ok_q1 <= 1'b0;
    end else begin
      srch_valid_q1 <= rxq_valid;
      if (rxq_valid) begin
        srch_word_ok_q1 <= 1'b1;
        srch_prev_ok_q1 <= srch_word_ok_q1;
      end
    end
  end

  always @(posedge clk) begin
    if (rxq_valid) begin
      srch_word_q1 <= rxq_data;
      srch_prev_q1 <= srch_word_q1;
    end
  end

  // Bit 0 of the current word starts an aligned word only once it is the
  // previous word, so the window stops at bit 1.
  assign srch_window_s1 = {srch_prev_q1, srch_word_q1[LANE_W-1:1]};

  // ---------------------------------------------------------------------------
  // Exact FAS compare
  // ---------------------------------------------------------------------------

  wire [OFFSETS-1:0] srch_hit_s1;

  generate
    for (o = 0; o < OFFSETS; o = o + 1) begin : g_offset
      assign srch_hit_s1[o] = srch_prev_ok_q1 &&
          (srch_window_s1[DATA_FIELD_W-1-o-:FAS_W] == SX_LIF_FAS);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2 hits and window
  // ---------------------------------------------------------------------------

  // The window changes only with a new word, so the data registers of
  // stages 2 and 3 load every cycle without an enable. They are read only
  // with the valid of their stage.
  reg                    srch_valid_q2;
  reg [     OFFSETS-1:0] srch_hit_q2;
  reg [DATA_FIELD_W-1:0] srch_window_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_q2 <= 1'b0;
    end else begin
      srch_valid_q2 <= srch_valid_q1;
    end
  end

  always @(posedge clk) begin
    srch_hit_q2    <= srch_hit_s1;
    srch_window_q2 <= srch_window_s1;
  end

  // ---------------------------------------------------------------------------
  // Lowest hit offset
  // ---------------------------------------------------------------------------

  // The hit flags of every aligned group are formed in parallel, so each
  // offset bit costs one mux after the bit above it and the MFAS shifter can
  // start on bit 5.
  wire [ OFFSETS/2-1:0] srch_any_2_s2;
  wire [ OFFSETS/4-1:0] srch_any_4_s2;
  wire [ OFFSETS/8-1:0] srch_any_8_s2;
  wire [OFFSETS/16-1:0] srch_any_16_s2;
  wire [OFFSETS/32-1:0] srch_any_32_s2;

  generate
    for (o = 0; o < OFFSETS / 2; o = o + 1) begin : g_any_2
      assign srch_any_2_s2[o] = |srch_hit_q2[2*o+:2];
    end
    for (o = 0; o < OFFSETS / 4; o = o + 1) begin : g_any_4
      assign srch_any_4_s2[o] = |srch_any_2_s2[2*o+:2];
    end
    for (o = 0; o < OFFSETS / 8; o = o + 1) begin : g_any_8
      assign srch_any_8_s2[o] = |srch_any_4_s2[2*o+:2];
    end
    for (o = 0; o < OFFSETS / 16; o = o + 1) begin : g_any_16
      assign srch_any_16_s2[o] = |srch_any_8_s2[2*o+:2];
    end
    for (o = 0; o < OFFSETS / 32; o = o + 1) begin : g_any_32
      assign srch_any_32_s2[o] = |srch_any_16_s2[2*o+:2];
    end
  endgenerate

  wire                srch_any_s2;
  wire                srch_lowest_5_s2;
  wire                srch_lowest_4_s2;
  wire                srch_lowest_3_s2;
  wire                srch_lowest_2_s2;
  wire                srch_lowest_1_s2;
  wire                srch_lowest_0_s2;
  wire [OFFSET_W-1:0] srch_lowest_s2;

  assign srch_any_s2 = |srch_any_32_s2;

  assign srch_lowest_5_s2 = !srch_any_32_s2[0];
  assign srch_lowest_4_s2 = !srch_any_16_s2[{srch_lowest_5_s2, 1'b0}];
  assign srch_lowest_3_s2 = !srch_any_8_s2[{srch_lowest_5_s2, srch_lowest_4_s2, 1'b0}];
  assign srch_lowest_2_s2 = !srch_any_4_s2[{
    srch_lowest_5_s2, srch_lowest_4_s2, srch_lowest_3_s2, 1'b0
  }];
  assign srch_lowest_1_s2 = !srch_any_2_s2[{
    srch_lowest_5_s2, srch_lowest_4_s2, srch_lowest_3_s2, srch_lowest_2_s2, 1'b0
  }];
  assign srch_lowest_0_s2 = !srch_hit_q2[{
    srch_lowest_5_s2, srch_lowest_4_s2, srch_lowest_3_s2, srch_lowest_2_s2, srch_lowest_1_s2, 1'b0
  }];
  assign srch_lowest_s2 = {
    srch_lowest_5_s2,
    srch_lowest_4_s2,
    srch_lowest_3_s2,
    srch_lowest_2_s2,
    srch_lowest_1_s2,
    srch_lowest_0_s2
  };

  // ---------------------------------------------------------------------------
  // Offset shifters
  // ---------------------------------------------------------------------------

  // The MFAS of the hit takes the encoder bits as they settle, bit 5 first.
  // The data word takes the locked offset as three one-hot base-4 digits,
  // which maps to about half the cells of a binary shifter.
  wire [MFAS_FIELD_W-1:0] srch_mfas_shift_s2[0:OFFSET_W];
  wire [DATA_FIELD_W-1:0] srch_data_shift_s2[  0:DIGITS];

  assign srch_mfas_shift_s2[OFFSET_W] = srch_window_q2[MFAS_FIELD_TOP-:MFAS_FIELD_W];
  assign srch_data_shift_s2[DIGITS]   = srch_window_q2;

  generate
    for (k = OFFSET_W - 1; k >= 0; k = k - 1) begin : g_mfas_shift
      assign srch_mfas_shift_s2[k] = srch_lowest_s2[k] ?
          (srch_mfas_shift_s2[k+1] << (1 << k)) : srch_mfas_shift_s2[k+1];
    end

    for (k = DIGITS - 1; k >= 0; k = k - 1) begin : g_data_shift
      wire [       SEL_W-1:0] sel = srch_lock_sel[SEL_W*k+:SEL_W];
      wire [DATA_FIELD_W-1:0] in = srch_data_shift_s2[k+1];

      assign srch_data_shift_s2[k] = ({DATA_FIELD_W{sel[0]}} & in) |
          ({DATA_FIELD_W{sel[1]}} & (in << (1 << (DIGIT_W * k)))) |
          ({DATA_FIELD_W{sel[2]}} & (in << (2 << (DIGIT_W * k)))) |
          ({DATA_FIELD_W{sel[3]}} & (in << (3 << (DIGIT_W * k))));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 3 outputs
  // ---------------------------------------------------------------------------

  reg                srch_valid_q3;
  reg                srch_hit_q3;
  reg [OFFSET_W-1:0] srch_offset_q3;
  reg [  MFAS_W-1:0] srch_mfas_q3;
  reg [  LANE_W-1:0] srch_data_q3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srch_valid_q3 <= 1'b0;
    end else begin
      srch_valid_q3 <= srch_valid_q2;
    end
  end

  always @(posedge clk) begin
    srch_hit_q3    <= srch_any_s2;
    srch_offset_q3 <= srch_lowest_s2;
    srch_mfas_q3   <= srch_mfas_shift_s2[0][MFAS_FIELD_W-1-:MFAS_W];
    srch_data_q3   <= srch_data_shift_s2[0][DATA_FIELD_W-1-:LANE_W];
  end

  assign srch_valid = srch_valid_q3;
  assign srch_hit = srch_hit_q3;
  assign srch_hit_offset = srch_offset_q3;
  assign srch_hit_mfas = srch_mfas_q3;
  assign srch_data = srch_data_q3;

endmodule
