// =============================================================================
// sx_bdc_loc.v : closed-form t=3 error locator
// =============================================================================

module sx_bdc_loc #(
    parameter TAG_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             loc_in_valid,
    input  wire             loc_in_code,
    input  wire [     31:0] loc_in_syn,
    input  wire [TAG_W-1:0] loc_in_tag,
    output wire             loc_out_valid,
    output wire             loc_out_code,
    output wire [TAG_W-1:0] loc_out_tag,
    output wire [      1:0] loc_out_res,
    output wire [     29:0] loc_out_x,
    output wire [      1:0] loc_out_roots,
    output wire             loc_out_roots_ok
);

  `include "sx_geom.vh"
  `include "sx_field.vh"
  `include "sx_params.vh"
  `include "sx_gf_tables.vh"
  `include "sx_bdc.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  // verilog_format: off
  localparam                  BDC_DCUB_CNT_LSB = 3 * BDC_GF_W;

  // Primitive cube root of unity (alpha^341)
  localparam [BDC_GF_W-1:0]   BDC_OMEGA        = 10'h0ed;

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
  // Control pipeline
  // ---------------------------------------------------------------------------

  reg [          BDC_LOC_STAGES-1:0] bdc_valid_pipe;
  reg [          BDC_LOC_STAGES-1:0] bdc_code_pipe;
  reg [    BDC_LOC_STAGES*TAG_W-1:0] bdc_tag_pipe;
  reg [BDC_LOC_STAGES*BDC_RES_W-1:0] bdc_res_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdc_valid_pipe <= {BDC_LOC_STAGES{1'b0}};
    end else begin
      bdc_valid_pipe <= {bdc_valid_pipe[BDC_LOC_STAGES-2:0], loc_in_valid};
    end
  end

  always @(posedge clk) begin
    bdc_code_pipe <= {bdc_code_pipe[BDC_LOC_STAGES-2:0], loc_in_code};
    bdc_tag_pipe <= {bdc_tag_pipe[(BDC_LOC_STAGES-1)*TAG_W-1:0], loc_in_tag};
    bdc_res_pipe <= {
      bdc_res_pipe[(BDC_LOC_STAGES-1)*BDC_RES_W-1:0], loc_in_syn[SX_RES_LSB+:BDC_RES_W]
    };
  end

  // ---------------------------------------------------------------------------
  // Stage 1: syndrome products
  // ---------------------------------------------------------------------------

  wire [BDC_GF_W-1:0] bdc_s1_s0 = loc_in_syn[SX_S1_LSB+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_s3_s0 = loc_in_syn[SX_S3_LSB+:BDC_GF_W];
  wire [BDC_GF_W-1:0] bdc_s5_s0 = loc_in_syn[SX_S5_LSB+:BDC_GF_W];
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
    bdc_clean_s1 <= ~|loc_in_syn[SX_RES_LSB-1:0];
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

  assign loc_out_valid    = bdc_valid_pipe[BDC_LOC_STAGES-1];
  assign loc_out_code     = bdc_code_pipe[BDC_LOC_STAGES-1];
  assign loc_out_tag      = bdc_tag_pipe[(BDC_LOC_STAGES-1)*TAG_W+:TAG_W];
  assign loc_out_res      = bdc_res_pipe[(BDC_LOC_STAGES-1)*BDC_RES_W+:BDC_RES_W];
  assign loc_out_x        = bdc_x_s7;
  assign loc_out_roots    = bdc_roots_s7;
  assign loc_out_roots_ok = bdc_roots_ok_s7;

endmodule
