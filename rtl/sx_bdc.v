// =============================================================================
// sx_bdc.v : pipelined t=3 BCH syndrome decoder
// =============================================================================

module sx_bdc #(
    parameter TAG_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             bdc_in_valid,
    input  wire             bdc_in_code,
    input  wire [     31:0] bdc_in_syn,
    input  wire [TAG_W-1:0] bdc_in_tag,
    output wire             bdc_out_valid,
    output wire [TAG_W-1:0] bdc_out_tag,
    output wire             bdc_out_code,
    output wire             bdc_out_fail,
    output wire [      1:0] bdc_out_cnt,
    output wire [     29:0] bdc_out_pos,
    output wire [     95:0] bdc_out_own,
    output wire [     95:0] bdc_out_cross
);

  `include "sx_geom.vh"
  `include "sx_field.vh"
  `include "sx_params.vh"
  `include "sx_gf_tables.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  // verilog_format: off
  localparam                  BDC_STAGES       = 12;
  localparam                  BDC_CHECK_STAGE  = 8;
  localparam                  BDC_SLOTS        = 3;
  localparam                  BDC_GF_W         = SX_GF_M;
  localparam                  BDC_RES_W        = SX_SYN_W - SX_RES_LSB;
  localparam                  BDC_CNT_W        = 2;
  localparam                  BDC_RANK_W       = 2;
  localparam                  BDC_DCUB_CNT_LSB = 3 * BDC_GF_W;
  localparam [2*BDC_GF_W-2:0] BDC_POLY_WIDE    = {{(BDC_GF_W - 2){1'b0}}, SX_GF_POLY};

  // Column arithmetic modulo the field order
  localparam [BDC_GF_W-1:0]   BDC_POS_LAST     = SX_CODE_LEN - 1;
  localparam [BDC_GF_W-1:0]   BDC_MIRROR3      = (3 * (SX_CODE_LEN - 1)) % SX_GF_ORDER;
  localparam [BDC_GF_W-1:0]   BDC_MIRROR5      = (5 * (SX_CODE_LEN - 1)) % SX_GF_ORDER;

  // Primitive cube root of unity (alpha^341)
  localparam [BDC_GF_W-1:0]   BDC_OMEGA        = 10'h0ed;

  // Residues x^j mod e(x), bit 0 is the x^0 coefficient
  localparam [BDC_RES_W-1:0]  BDC_RES_X0       = 2'b01;
  localparam [BDC_RES_W-1:0]  BDC_RES_X1       = 2'b10;
  localparam [BDC_RES_W-1:0]  BDC_RES_X2       = 2'b11;

  // Locator cases
  localparam                  BDC_CASE_W       = 3;
  localparam [BDC_CASE_W-1:0] BDC_CASE_CLEAN   = 3'd0;
  localparam [BDC_CASE_W-1:0] BDC_CASE_SINGLE  = 3'd1;
  localparam [BDC_CASE_W-1:0] BDC_CASE_DOUBLE  = 3'd2;
  localparam [BDC_CASE_W-1:0] BDC_CASE_CUBE    = 3'd3;
  localparam [BDC_CASE_W-1:0] BDC_CASE_CUBIC   = 3'd4;
  localparam [BDC_CASE_W-1:0] BDC_CASE_FAIL    = 3'd5;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Field and index functions
  // ---------------------------------------------------------------------------

  function automatic [BDC_GF_W-1:0] bdc_gf_reduce;
    input [2*BDC_GF_W-2:0] product;
    reg     [2*BDC_GF_W-2:0] work;
    integer                  i;
    begin
      work = product;
      for (i = 2 * BDC_GF_W - 2; i >= BDC_GF_W; i = i - 1) begin
        work = work ^ ({(2 * BDC_GF_W - 1) {work[i]}} & (BDC_POLY_WIDE << (i - BDC_GF_W)));
      end
      bdc_gf_reduce = work[BDC_GF_W-1:0];
    end
  endfunction

  function automatic [BDC_GF_W-1:0] bdc_gf_mul;
    input [BDC_GF_W-1:0] a;
    input [BDC_GF_W-1:0] b;
    reg     [2*BDC_GF_W-2:0] product;
    integer                  i;
    begin
      product = {(2 * BDC_GF_W - 1) {1'b0}};
      for (i = 0; i < BDC_GF_W; i = i + 1) begin
        product = product ^ ({(2 * BDC_GF_W - 1) {b[i]}} & ({{(BDC_GF_W - 1) {1'b0}}, a} << i));
      end
      bdc_gf_mul = bdc_gf_reduce(product);
    end
  endfunction

  function automatic [BDC_GF_W-1:0] bdc_gf_sq;
    input [BDC_GF_W-1:0] a;
    reg     [2*BDC_GF_W-2:0] spread;
    integer                  i;
    begin
      spread = {(2 * BDC_GF_W - 1) {1'b0}};
      for (i = 0; i < BDC_GF_W; i = i + 1) begin
        spread[2*i] = a[i];
      end
      bdc_gf_sq = bdc_gf_reduce(spread);
    end
  endfunction

  // Sum modulo 1023 with end-around carry. All ones stands for zero, which
  // the exp table accepts, so the result is never folded to 0.
  function automatic [BDC_GF_W-1:0] bdc_log_add;
    input [BDC_GF_W-1:0] a;
    input [BDC_GF_W-1:0] b;
    reg [BDC_GF_W:0] sum;
    begin
      sum         = {1'b0, a} + {1'b0, b};
      bdc_log_add = sum[BDC_GF_W-1:0] + {{(BDC_GF_W - 1) {1'b0}}, sum[BDC_GF_W]};
    end
  endfunction

  function automatic [BDC_GF_W-1:0] bdc_log_sub;
    input [BDC_GF_W-1:0] a;
    input [BDC_GF_W-1:0] b;
    begin
      bdc_log_sub = bdc_log_add(a, ~b);
    end
  endfunction

  function automatic [BDC_GF_W-1:0] bdc_log_x2;
    input [BDC_GF_W-1:0] a;
    begin
      bdc_log_x2 = {a[BDC_GF_W-2:0], a[BDC_GF_W-1]};
    end
  endfunction

  function automatic [BDC_GF_W-1:0] bdc_log_x4;
    input [BDC_GF_W-1:0] a;
    begin
      bdc_log_x4 = {a[BDC_GF_W-3:0], a[BDC_GF_W-1:BDC_GF_W-2]};
    end
  endfunction

  // Halving modulo 1023 is multiplication by 512
  function automatic [BDC_GF_W-1:0] bdc_log_half;
    input [BDC_GF_W-1:0] a;
    begin
      bdc_log_half = {a[0], a[BDC_GF_W-1:1]};
    end
  endfunction

  // Horner step r = (2r + bit) mod 3, where doubling swaps the two bits
  function automatic [1:0] bdc_mod3;
    input [BDC_GF_W-1:0] value;
    reg     [1:0] remainder;
    reg     [1:0] doubled;
    integer       i;
    begin
      remainder = 2'd0;
      for (i = BDC_GF_W - 1; i >= 0; i = i - 1) begin
        doubled   = {remainder[0], remainder[1]};
        remainder = value[i] ? {doubled[0], ~|doubled} : doubled;
      end
      bdc_mod3 = remainder;
    end
  endfunction

  // x^j mod (x^2+x+1) from j mod 3
  function automatic [BDC_RES_W-1:0] bdc_res_hor;
    input [1:0] position_mod3;
    begin
      case (position_mod3)
        2'd1:    bdc_res_hor = BDC_RES_X1;
        2'd2:    bdc_res_hor = BDC_RES_X2;
        default: bdc_res_hor = BDC_RES_X0;
      endcase
    end
  endfunction

  // x^j mod (x^2+1) from j mod 2
  function automatic [BDC_RES_W-1:0] bdc_res_slp;
    input position_odd;
    begin
      bdc_res_slp = position_odd ? BDC_RES_X1 : BDC_RES_X0;
    end
  endfunction

  // One-hot slot select
  function automatic [BDC_GF_W-1:0] bdc_pick_gf;
    input [BDC_SLOTS-1:0] pick;
    input [BDC_SLOTS*BDC_GF_W-1:0] slots;
    integer i;
    begin
      bdc_pick_gf = {BDC_GF_W{1'b0}};
      for (i = 0; i < BDC_SLOTS; i = i + 1) begin
        bdc_pick_gf = bdc_pick_gf | ({BDC_GF_W{pick[i]}} & slots[i*BDC_GF_W+:BDC_GF_W]);
      end
    end
  endfunction

  function automatic [BDC_RES_W-1:0] bdc_pick_res;
    input [BDC_SLOTS-1:0] pick;
    input [BDC_SLOTS*BDC_RES_W-1:0] slots;
    integer i;
    begin
      bdc_pick_res = {BDC_RES_W{1'b0}};
      for (i = 0; i < BDC_SLOTS; i = i + 1) begin
        bdc_pick_res = bdc_pick_res | ({BDC_RES_W{pick[i]}} & slots[i*BDC_RES_W+:BDC_RES_W]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------

  reg [               BDC_STAGES-1:0] bdc_valid_pipe;
  reg [               BDC_STAGES-1:0] bdc_code_pipe;
  reg [         BDC_STAGES*TAG_W-1:0] bdc_tag_pipe;
  reg [BDC_CHECK_STAGE*BDC_RES_W-1:0] bdc_res_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdc_valid_pipe <= {BDC_STAGES{1'b0}};
    end else begin
      bdc_valid_pipe <= {bdc_valid_pipe[BDC_STAGES-2:0], bdc_in_valid};
    end
  end

  always @(posedge clk) begin
    bdc_code_pipe <= {bdc_code_pipe[BDC_STAGES-2:0], bdc_in_code};
    bdc_tag_pipe <= {bdc_tag_pipe[(BDC_STAGES-1)*TAG_W-1:0], bdc_in_tag};
    bdc_res_pipe <= {
      bdc_res_pipe[(BDC_CHECK_STAGE-1)*BDC_RES_W-1:0], bdc_in_syn[SX_RES_LSB+:BDC_RES_W]
    };
  end

  wire                 bdc_code_s8 = bdc_code_pipe[BDC_CHECK_STAGE-1];
  wire                 bdc_code_s9 = bdc_code_pipe[BDC_CHECK_STAGE];
  wire [BDC_RES_W-1:0] bdc_res_s8 = bdc_res_pipe[(BDC_CHECK_STAGE-1)*BDC_RES_W+:BDC_RES_W];

  // ---------------------------------------------------------------------------
  // Stage 1: syndrome products
  // ---------------------------------------------------------------------------

  wire [BDC_GF_W-1:0] bdc_s1_s0 = bdc_in_syn[SX_S1_LSB+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_s3_s0 = bdc_in_syn[SX_S3_LSB+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_s5_s0 = bdc_in_syn[SX_S5_LSB+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_s1p2_s0 = bdc_gf_sq(bdc_s1_s0);
  wire [BDC_GF_W-1:0] bdc_s1p4_s0 = bdc_gf_sq(bdc_s1p2_s0);

  reg [BDC_GF_W-1:0] bdc_s1_s1;
  reg [BDC_GF_W-1:0] bdc_d_s1;
  reg [BDC_GF_W-1:0] bdc_n_s1;
  reg [BDC_GF_W-1:0] bdc_e_s1;
  reg                bdc_clean_s1;

  // D = S1^3 + S3, N = S5 + S1^2 S3, E = S5 + S1^5
  always @(posedge clk) begin
    bdc_s1_s1    <= bdc_s1_s0;
    bdc_d_s1     <= bdc_gf_mul(bdc_s1p2_s0, bdc_s1_s0) ^ bdc_s3_s0;
    bdc_n_s1     <= bdc_gf_mul(bdc_s1p2_s0, bdc_s3_s0) ^ bdc_s5_s0;
    bdc_e_s1     <= bdc_gf_mul(bdc_s1p4_s0, bdc_s1_s0) ^ bdc_s5_s0;
    bdc_clean_s1 <= ~|bdc_in_syn[SX_RES_LSB-1:0];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: logarithms and locator degree
  // ---------------------------------------------------------------------------

  // With D nonzero, sigma3 = D + S1 N / D vanishes exactly when D^2 = S1 N.
  wire bdc_d_zero_s1 = ~|bdc_d_s1;
  wire bdc_e_zero_s1 = ~|bdc_e_s1;
  wire bdc_s1_zero_s1 = ~|bdc_s1_s1;
  wire bdc_sigma3_zero_s1 = (bdc_gf_sq(bdc_d_s1) == bdc_gf_mul(bdc_s1_s1, bdc_n_s1));

  reg [BDC_CASE_W-1:0] bdc_case_s1;

  always @* begin
    if (bdc_clean_s1) begin
      bdc_case_s1 = BDC_CASE_CLEAN;
    end else if (bdc_d_zero_s1) begin
      bdc_case_s1 = (!bdc_s1_zero_s1 && bdc_e_zero_s1) ? BDC_CASE_SINGLE : BDC_CASE_FAIL;
    end else if (bdc_sigma3_zero_s1) begin
      bdc_case_s1 = BDC_CASE_DOUBLE;
    end else if (bdc_e_zero_s1) begin
      bdc_case_s1 = BDC_CASE_CUBE;
    end else begin
      bdc_case_s1 = BDC_CASE_CUBIC;
    end
  end

  // Table functions are called from continuous assignments only. Their
  // generated bodies are static, and a call inside more than one clocked
  // block gives their input variable conflicting flop drivers in synthesis.
  wire [BDC_GF_W-1:0] bdc_log_s1_s1 = sx_gf_log(bdc_s1_s1);
  wire [BDC_GF_W-1:0] bdc_log_d_s1 = sx_gf_log(bdc_d_s1);
  wire [BDC_GF_W-1:0] bdc_log_n_s1 = sx_gf_log(bdc_n_s1);
  wire [BDC_GF_W-1:0] bdc_log_e_s1 = sx_gf_log(bdc_e_s1);
  wire [  BDC_GF_W:0] bdc_cbrt_s1 = sx_gf_cbrt(bdc_d_s1);

  reg [  BDC_GF_W-1:0] bdc_s1_s2;
  reg [  BDC_GF_W-1:0] bdc_log_s1_s2;
  reg [  BDC_GF_W-1:0] bdc_log_d_s2;
  reg [  BDC_GF_W-1:0] bdc_log_n_s2;
  reg [  BDC_GF_W-1:0] bdc_log_e_s2;
  reg [    BDC_GF_W:0] bdc_cbrt_s2;
  reg [BDC_CASE_W-1:0] bdc_case_s2;

  always @(posedge clk) begin
    bdc_s1_s2     <= bdc_s1_s1;
    bdc_log_s1_s2 <= bdc_log_s1_s1;
    bdc_log_d_s2  <= bdc_log_d_s1;
    bdc_log_n_s2  <= bdc_log_n_s1;
    bdc_log_e_s2  <= bdc_log_e_s1;
    bdc_cbrt_s2   <= bdc_cbrt_s1;
    bdc_case_s2   <= bdc_case_s1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: exponent sums, roots of y^3 = D
  // ---------------------------------------------------------------------------

  // Without the linear term the roots are S1 + y w^k, and w^2 = w + 1.
  wire                bdc_cbrt_ok_s2 = bdc_cbrt_s2[BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_cbrt_y_s2 = bdc_cbrt_s2[BDC_GF_W-1:0];
  wire [BDC_GF_W-1:0] bdc_cbrt_yw_s2 = bdc_gf_mul(bdc_cbrt_y_s2, BDC_OMEGA);

  wire [BDC_SLOTS*BDC_GF_W-1:0] bdc_cube_x_s2 = {
    bdc_cbrt_yw_s2 ^ bdc_cbrt_y_s2 ^ bdc_s1_s2,
    bdc_cbrt_yw_s2 ^ bdc_s1_s2,
    bdc_cbrt_y_s2 ^ bdc_s1_s2
  };

  reg [          BDC_GF_W-1:0] bdc_s1_s3;
  reg [          BDC_GF_W-1:0] bdc_log_d5_s3;
  reg [          BDC_GF_W-1:0] bdc_log_e3_s3;
  reg [          BDC_GF_W-1:0] bdc_log_n_d_s3;
  reg [          BDC_GF_W-1:0] bdc_log_s1p2_s3;
  reg [          BDC_GF_W-1:0] bdc_idx_sqrtp_s3;
  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_cube_x_s3;
  reg                          bdc_cbrt_ok_s3;
  reg [        BDC_CASE_W-1:0] bdc_case_s3;

  // p = E / D is the linear coefficient after x = y + S1
  always @(posedge clk) begin
    bdc_s1_s3        <= bdc_s1_s2;
    bdc_log_d5_s3    <= bdc_log_add(bdc_log_x4(bdc_log_d_s2), bdc_log_d_s2);
    bdc_log_e3_s3    <= bdc_log_add(bdc_log_x2(bdc_log_e_s2), bdc_log_e_s2);
    bdc_log_n_d_s3   <= bdc_log_sub(bdc_log_n_s2, bdc_log_d_s2);
    bdc_log_s1p2_s3  <= bdc_log_x2(bdc_log_s1_s2);
    bdc_idx_sqrtp_s3 <= bdc_log_half(bdc_log_sub(bdc_log_e_s2, bdc_log_d_s2));
    bdc_cube_x_s3    <= bdc_cube_x_s2;
    bdc_cbrt_ok_s3   <= bdc_cbrt_ok_s2;
    bdc_case_s3      <= bdc_case_s2;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: table indices
  // ---------------------------------------------------------------------------

  reg [          BDC_GF_W-1:0] bdc_s1_s4;
  reg [          BDC_GF_W-1:0] bdc_idx_d_s4;
  reg [          BDC_GF_W-1:0] bdc_idx_c_s4;
  reg [          BDC_GF_W-1:0] bdc_idx_sqrtp_s4;
  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_cube_x_s4;
  reg                          bdc_cbrt_ok_s4;
  reg [        BDC_CASE_W-1:0] bdc_case_s4;

  // d = D^(5/2) / E^(3/2) for z^3 + z + d, c = N / (D S1^2) for z^2 + z + c
  always @(posedge clk) begin
    bdc_s1_s4        <= bdc_s1_s3;
    bdc_idx_d_s4     <= bdc_log_half(bdc_log_sub(bdc_log_d5_s3, bdc_log_e3_s3));
    bdc_idx_c_s4     <= bdc_log_sub(bdc_log_n_d_s3, bdc_log_s1p2_s3);
    bdc_idx_sqrtp_s4 <= bdc_idx_sqrtp_s3;
    bdc_cube_x_s4    <= bdc_cube_x_s3;
    bdc_cbrt_ok_s4   <= bdc_cbrt_ok_s3;
    bdc_case_s4      <= bdc_case_s3;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: antilogarithms
  // ---------------------------------------------------------------------------

  wire [BDC_GF_W-1:0] bdc_d_s4 = sx_gf_exp(bdc_idx_d_s4);
  wire [BDC_GF_W-1:0] bdc_c_s4 = sx_gf_exp(bdc_idx_c_s4);
  wire [BDC_GF_W-1:0] bdc_sqrtp_s4 = sx_gf_exp(bdc_idx_sqrtp_s4);

  reg [          BDC_GF_W-1:0] bdc_s1_s5;
  reg [          BDC_GF_W-1:0] bdc_d_s5;
  reg [          BDC_GF_W-1:0] bdc_c_s5;
  reg [          BDC_GF_W-1:0] bdc_sqrtp_s5;
  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_cube_x_s5;
  reg                          bdc_cbrt_ok_s5;
  reg [        BDC_CASE_W-1:0] bdc_case_s5;

  always @(posedge clk) begin
    bdc_s1_s5      <= bdc_s1_s4;
    bdc_d_s5       <= bdc_d_s4;
    bdc_c_s5       <= bdc_c_s4;
    bdc_sqrtp_s5   <= bdc_sqrtp_s4;
    bdc_cube_x_s5  <= bdc_cube_x_s4;
    bdc_cbrt_ok_s5 <= bdc_cbrt_ok_s4;
    bdc_case_s5    <= bdc_case_s4;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: normalized roots
  // ---------------------------------------------------------------------------

  wire [      31:0] bdc_dcub_s5 = sx_gf_dcub(bdc_d_s5);
  wire [BDC_GF_W:0] bdc_qsolve_s5 = sx_gf_qsolve(bdc_c_s5);

  reg [          BDC_GF_W-1:0] bdc_s1_s6;
  reg [          BDC_GF_W-1:0] bdc_sqrtp_s6;
  reg [                  31:0] bdc_dcub_s6;
  reg [            BDC_GF_W:0] bdc_qsolve_s6;
  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_cube_x_s6;
  reg                          bdc_cbrt_ok_s6;
  reg [        BDC_CASE_W-1:0] bdc_case_s6;

  always @(posedge clk) begin
    bdc_s1_s6      <= bdc_s1_s5;
    bdc_sqrtp_s6   <= bdc_sqrtp_s5;
    bdc_dcub_s6    <= bdc_dcub_s5;
    bdc_qsolve_s6  <= bdc_qsolve_s5;
    bdc_cube_x_s6  <= bdc_cube_x_s5;
    bdc_cbrt_ok_s6 <= bdc_cbrt_ok_s5;
    bdc_case_s6    <= bdc_case_s5;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: error locators
  // ---------------------------------------------------------------------------

  wire [          BDC_GF_W-1:0] bdc_pair_x0_s6 = bdc_gf_mul(bdc_s1_s6, bdc_qsolve_s6[BDC_GF_W-1:0]);
  wire [BDC_SLOTS*BDC_GF_W-1:0] bdc_cubic_x_s6;

  genvar k;
  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_cubic
      assign bdc_cubic_x_s6[k*BDC_GF_W+:BDC_GF_W] = bdc_gf_mul(
          bdc_sqrtp_s6, bdc_dcub_s6[k*BDC_GF_W+:BDC_GF_W]
      ) ^ bdc_s1_s6;
    end
  endgenerate

  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s6;
  reg [         BDC_CNT_W-1:0] bdc_roots_s6;
  reg                          bdc_roots_ok_s6;

  always @* begin
    bdc_x_s6        = {(BDC_SLOTS * BDC_GF_W) {1'b0}};
    bdc_roots_s6    = 2'd0;
    bdc_roots_ok_s6 = 1'b1;
    case (bdc_case_s6)
      BDC_CASE_CLEAN: begin
        bdc_roots_s6 = 2'd0;
      end
      BDC_CASE_SINGLE: begin
        bdc_x_s6[0+:BDC_GF_W] = bdc_s1_s6;
        bdc_roots_s6          = 2'd1;
      end
      BDC_CASE_DOUBLE: begin
        bdc_x_s6[0+:2*BDC_GF_W] = {bdc_pair_x0_s6 ^ bdc_s1_s6, bdc_pair_x0_s6};
        bdc_roots_s6            = 2'd2;
        bdc_roots_ok_s6         = bdc_qsolve_s6[BDC_GF_W];
      end
      BDC_CASE_CUBE: begin
        bdc_x_s6        = bdc_cube_x_s6;
        bdc_roots_s6    = 2'd3;
        bdc_roots_ok_s6 = bdc_cbrt_ok_s6;
      end
      BDC_CASE_CUBIC: begin
        bdc_x_s6        = bdc_cubic_x_s6;
        bdc_roots_s6    = 2'd3;
        bdc_roots_ok_s6 = (bdc_dcub_s6[BDC_DCUB_CNT_LSB+:BDC_CNT_W] == 2'd3);
      end
      default: begin
        bdc_roots_ok_s6 = 1'b0;
      end
    endcase
  end

  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s7;
  reg [         BDC_CNT_W-1:0] bdc_roots_s7;
  reg                          bdc_roots_ok_s7;

  always @(posedge clk) begin
    bdc_x_s7        <= bdc_x_s6;
    bdc_roots_s7    <= bdc_roots_s6;
    bdc_roots_ok_s7 <= bdc_roots_ok_s6;
  end

  // ---------------------------------------------------------------------------
  // Stage 8: error positions
  // ---------------------------------------------------------------------------

  wire [BDC_SLOTS*BDC_GF_W-1:0] bdc_j_s7;

  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_log_j
      assign bdc_j_s7[k*BDC_GF_W+:BDC_GF_W] = sx_gf_log(bdc_x_s7[k*BDC_GF_W+:BDC_GF_W]);
    end
  endgenerate

  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s8;
  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_j_s8;
  reg [         BDC_CNT_W-1:0] bdc_roots_s8;
  reg                          bdc_roots_ok_s8;

  always @(posedge clk) begin
    bdc_x_s8        <= bdc_x_s7;
    bdc_j_s8        <= bdc_j_s7;
    bdc_roots_s8    <= bdc_roots_s7;
    bdc_roots_ok_s8 <= bdc_roots_ok_s7;
  end

  // ---------------------------------------------------------------------------
  // Stage 9: residue check, contribution indices, ranking
  // ---------------------------------------------------------------------------

  wire [          BDC_SLOTS-1:0] bdc_live_s8;
  wire [          BDC_SLOTS-1:0] bdc_short_s8;
  wire [BDC_SLOTS*BDC_RES_W-1:0] bdc_own_res_s8;
  wire [BDC_SLOTS*BDC_RES_W-1:0] bdc_cross_res_s8;
  wire [BDC_SLOTS*BDC_RES_W-1:0] bdc_res_term_s8;

  // The cross position 1019 - j has the opposite parity of j, and its value
  // modulo 3 is 2 - (j mod 3), because 1019 is odd and 1019 mod 3 = 2.
  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_residue
      wire [BDC_GF_W-1:0] bdc_j_s8_k = bdc_j_s8[k*BDC_GF_W+:BDC_GF_W];
      wire [1:0] bdc_mod3_s8_k = bdc_mod3(bdc_j_s8_k);
      wire [1:0] bdc_mirror_mod3_s8_k = (bdc_mod3_s8_k == 2'd0) ? 2'd2 :
                                        (bdc_mod3_s8_k == 2'd1) ? 2'd1 : 2'd0;
      wire [BDC_RES_W-1:0] bdc_hor_res_s8_k = bdc_res_hor(bdc_mod3_s8_k);
      wire [BDC_RES_W-1:0] bdc_slp_res_s8_k = bdc_res_slp(bdc_j_s8_k[0]);
      wire [BDC_RES_W-1:0] bdc_mirror_hor_res_s8_k = bdc_res_hor(bdc_mirror_mod3_s8_k);
      wire [BDC_RES_W-1:0] bdc_mirror_slp_res_s8_k = bdc_res_slp(~bdc_j_s8_k[0]);

      assign bdc_live_s8[k] = (bdc_roots_s8 > k);
      assign bdc_short_s8[k] = bdc_live_s8[k] && (bdc_j_s8_k >= SX_POS_SHORT_LO);
      assign bdc_own_res_s8[k*BDC_RES_W+:BDC_RES_W] =
          bdc_code_s8 ? bdc_slp_res_s8_k : bdc_hor_res_s8_k;
      assign bdc_cross_res_s8[k*BDC_RES_W+:BDC_RES_W] =
          bdc_code_s8 ? bdc_mirror_hor_res_s8_k : bdc_mirror_slp_res_s8_k;
      assign bdc_res_term_s8[k*BDC_RES_W+:BDC_RES_W] =
          {BDC_RES_W{bdc_live_s8[k]}} & bdc_own_res_s8[k*BDC_RES_W+:BDC_RES_W];
    end
  endgenerate

  wire [BDC_RES_W-1:0] bdc_res_sum_s8 = bdc_res_term_s8[0+:BDC_RES_W] ^
                                        bdc_res_term_s8[BDC_RES_W+:BDC_RES_W] ^
                                        bdc_res_term_s8[2*BDC_RES_W+:BDC_RES_W];
  wire bdc_fail_s8 = !bdc_roots_ok_s8 || (|bdc_short_s8) || (bdc_res_sum_s8 != bdc_res_s8);

  // Slope columns run opposite to positions, so the order flips with the code.
  wire [BDC_GF_W-1:0] bdc_j0_s8 = bdc_j_s8[0+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_j1_s8 = bdc_j_s8[BDC_GF_W+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_j2_s8 = bdc_j_s8[2*BDC_GF_W+:BDC_GF_W];
  wire                bdc_after01_s8 = bdc_live_s8[1] && ((bdc_j0_s8 > bdc_j1_s8) ^ bdc_code_s8);
  wire                bdc_after02_s8 = bdc_live_s8[2] && ((bdc_j0_s8 > bdc_j2_s8) ^ bdc_code_s8);
  wire                bdc_after12_s8 = bdc_live_s8[2] && ((bdc_j1_s8 > bdc_j2_s8) ^ bdc_code_s8);

  // Column rank of each slot
  wire [BDC_SLOTS*BDC_RANK_W-1:0] bdc_rank_s8 = {
    {1'b0, !bdc_after02_s8} + {1'b0, !bdc_after12_s8},
    {1'b0, !bdc_after01_s8} + {1'b0, bdc_after12_s8},
    {1'b0, bdc_after01_s8} + {1'b0, bdc_after02_s8}
  };

  reg [BDC_SLOTS*BDC_RANK_W-1:0] bdc_rank_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_j_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_j3_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_j5_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_mirror_s9;
  reg [ BDC_SLOTS*BDC_RES_W-1:0] bdc_own_res_s9;
  reg [ BDC_SLOTS*BDC_RES_W-1:0] bdc_cross_res_s9;
  reg [           BDC_CNT_W-1:0] bdc_cnt_s9;
  reg                            bdc_fail_s9;

  always @(posedge clk) begin
    bdc_rank_s9      <= bdc_rank_s8;
    bdc_x_s9         <= bdc_x_s8;
    bdc_j_s9         <= bdc_j_s8;
    bdc_own_res_s9   <= bdc_own_res_s8;
    bdc_cross_res_s9 <= bdc_cross_res_s8;
    bdc_cnt_s9       <= bdc_fail_s8 ? 2'd0 : bdc_roots_s8;
    bdc_fail_s9      <= bdc_fail_s8;
  end

  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_index
      wire [BDC_GF_W-1:0] bdc_j_s8_k = bdc_j_s8[k*BDC_GF_W+:BDC_GF_W];

      always @(posedge clk) begin
        bdc_j3_s9[k*BDC_GF_W+:BDC_GF_W]     <= bdc_log_add(bdc_log_x2(bdc_j_s8_k), bdc_j_s8_k);
        bdc_j5_s9[k*BDC_GF_W+:BDC_GF_W]     <= bdc_log_add(bdc_log_x4(bdc_j_s8_k), bdc_j_s8_k);
        bdc_mirror_s9[k*BDC_GF_W+:BDC_GF_W] <= BDC_POS_LAST - bdc_j_s8_k;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 10: column order
  // ---------------------------------------------------------------------------

  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_col_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_j3_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_j5_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_mirror_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_mirror3_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_mirror5_s10;
  reg [BDC_SLOTS*BDC_RES_W-1:0] bdc_own_res_s10;
  reg [BDC_SLOTS*BDC_RES_W-1:0] bdc_cross_res_s10;
  reg [          BDC_CNT_W-1:0] bdc_cnt_s10;
  reg                           bdc_fail_s10;

  always @(posedge clk) begin
    bdc_cnt_s10  <= bdc_cnt_s9;
    bdc_fail_s10 <= bdc_fail_s9;
  end

  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_sort
      wire [BDC_SLOTS-1:0] bdc_pick_s9_k;
      wire [ BDC_GF_W-1:0] bdc_x_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_x_s9);
      wire [ BDC_GF_W-1:0] bdc_j_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_j_s9);
      wire [ BDC_GF_W-1:0] bdc_j3_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_j3_s9);
      wire [ BDC_GF_W-1:0] bdc_j5_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_j5_s9);
      wire [ BDC_GF_W-1:0] bdc_mirror_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_mirror_s9);
      wire [BDC_RES_W-1:0] bdc_own_res_s9_k = bdc_pick_res(bdc_pick_s9_k, bdc_own_res_s9);
      wire [BDC_RES_W-1:0] bdc_cross_res_s9_k = bdc_pick_res(bdc_pick_s9_k, bdc_cross_res_s9);

      assign bdc_pick_s9_k[0] = (bdc_rank_s9[0+:BDC_RANK_W] == k);
      assign bdc_pick_s9_k[1] = (bdc_rank_s9[BDC_RANK_W+:BDC_RANK_W] == k);
      assign bdc_pick_s9_k[2] = (bdc_rank_s9[2*BDC_RANK_W+:BDC_RANK_W] == k);

      // 3(1019 - j) = 1011 - 3j and 5(1019 - j) = 1003 - 5j, modulo 1023
      always @(posedge clk) begin
        bdc_col_s10[k*BDC_GF_W+:BDC_GF_W]         <= bdc_code_s9 ? bdc_mirror_s9_k : bdc_j_s9_k;
        bdc_x_s10[k*BDC_GF_W+:BDC_GF_W]           <= bdc_x_s9_k;
        bdc_j3_s10[k*BDC_GF_W+:BDC_GF_W]          <= bdc_j3_s9_k;
        bdc_j5_s10[k*BDC_GF_W+:BDC_GF_W]          <= bdc_j5_s9_k;
        bdc_mirror_s10[k*BDC_GF_W+:BDC_GF_W]      <= bdc_mirror_s9_k;
        bdc_mirror3_s10[k*BDC_GF_W+:BDC_GF_W]     <= bdc_log_sub(BDC_MIRROR3, bdc_j3_s9_k);
        bdc_mirror5_s10[k*BDC_GF_W+:BDC_GF_W]     <= bdc_log_sub(BDC_MIRROR5, bdc_j5_s9_k);
        bdc_own_res_s10[k*BDC_RES_W+:BDC_RES_W]   <= bdc_own_res_s9_k;
        bdc_cross_res_s10[k*BDC_RES_W+:BDC_RES_W] <= bdc_cross_res_s9_k;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 11: contribution words
  // ---------------------------------------------------------------------------

  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_col_s11;
  reg [BDC_SLOTS*SX_SYN_W-1:0] bdc_own_s11;
  reg [BDC_SLOTS*SX_SYN_W-1:0] bdc_cross_s11;
  reg [         BDC_CNT_W-1:0] bdc_cnt_s11;
  reg                          bdc_fail_s11;

  always @(posedge clk) begin
    bdc_col_s11  <= bdc_col_s10;
    bdc_cnt_s11  <= bdc_cnt_s10;
    bdc_fail_s11 <= bdc_fail_s10;
  end

  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_contrib
      wire [BDC_GF_W-1:0] bdc_own_s3_s10_k = sx_gf_exp(bdc_j3_s10[k*BDC_GF_W+:BDC_GF_W]);
      wire [BDC_GF_W-1:0] bdc_own_s5_s10_k = sx_gf_exp(bdc_j5_s10[k*BDC_GF_W+:BDC_GF_W]);
      wire [BDC_GF_W-1:0] bdc_cross_s1_s10_k = sx_gf_exp(bdc_mirror_s10[k*BDC_GF_W+:BDC_GF_W]);
      wire [BDC_GF_W-1:0] bdc_cross_s3_s10_k = sx_gf_exp(bdc_mirror3_s10[k*BDC_GF_W+:BDC_GF_W]);
      wire [BDC_GF_W-1:0] bdc_cross_s5_s10_k = sx_gf_exp(bdc_mirror5_s10[k*BDC_GF_W+:BDC_GF_W]);

      always @(posedge clk) begin
        bdc_own_s11[k*SX_SYN_W+:SX_SYN_W] <= {
          bdc_own_res_s10[k*BDC_RES_W+:BDC_RES_W],
          bdc_own_s5_s10_k,
          bdc_own_s3_s10_k,
          bdc_x_s10[k*BDC_GF_W+:BDC_GF_W]
        };
        bdc_cross_s11[k*SX_SYN_W+:SX_SYN_W] <= {
          bdc_cross_res_s10[k*BDC_RES_W+:BDC_RES_W],
          bdc_cross_s5_s10_k,
          bdc_cross_s3_s10_k,
          bdc_cross_s1_s10_k
        };
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 12: output registers
  // ---------------------------------------------------------------------------

  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_pos_s12;
  reg [BDC_SLOTS*SX_SYN_W-1:0] bdc_own_s12;
  reg [BDC_SLOTS*SX_SYN_W-1:0] bdc_cross_s12;
  reg [         BDC_CNT_W-1:0] bdc_cnt_s12;
  reg                          bdc_fail_s12;

  always @(posedge clk) begin
    bdc_cnt_s12  <= bdc_cnt_s11;
    bdc_fail_s12 <= bdc_fail_s11;
  end

  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_out
      wire bdc_keep_s11_k = (bdc_cnt_s11 > k);

      always @(posedge clk) begin
        bdc_pos_s12[k*BDC_GF_W+:BDC_GF_W] <=
            {BDC_GF_W{bdc_keep_s11_k}} & bdc_col_s11[k*BDC_GF_W+:BDC_GF_W];
        bdc_own_s12[k*SX_SYN_W+:SX_SYN_W] <=
            {SX_SYN_W{bdc_keep_s11_k}} & bdc_own_s11[k*SX_SYN_W+:SX_SYN_W];
        bdc_cross_s12[k*SX_SYN_W+:SX_SYN_W] <=
            {SX_SYN_W{bdc_keep_s11_k}} & bdc_cross_s11[k*SX_SYN_W+:SX_SYN_W];
      end
    end
  endgenerate

  assign bdc_out_valid = bdc_valid_pipe[BDC_STAGES-1];
  assign bdc_out_tag   = bdc_tag_pipe[(BDC_STAGES-1)*TAG_W+:TAG_W];
  assign bdc_out_code  = bdc_code_pipe[BDC_STAGES-1];
  assign bdc_out_fail  = bdc_fail_s12;
  assign bdc_out_cnt   = bdc_cnt_s12;
  assign bdc_out_pos   = bdc_pos_s12;
  assign bdc_out_own   = bdc_own_s12;
  assign bdc_out_cross = bdc_cross_s12;

endmodule
