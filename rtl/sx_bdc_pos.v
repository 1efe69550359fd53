// =============================================================================
// sx_bdc_pos.v : error positions, residue check and contribution words
// =============================================================================

module sx_bdc_pos #(
    parameter TAG_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             pos_in_valid,
    input  wire             pos_in_code,
    input  wire [TAG_W-1:0] pos_in_tag,
    input  wire [      1:0] pos_in_res,
    input  wire [     29:0] pos_in_x,
    input  wire [      1:0] pos_in_roots,
    input  wire             pos_in_roots_ok,
    output wire             pos_out_valid,
    output wire [TAG_W-1:0] pos_out_tag,
    output wire             pos_out_code,
    output wire             pos_out_fail,
    output wire [      1:0] pos_out_cnt,
    output wire [     29:0] pos_out_pos,
    output wire [     95:0] pos_out_own,
    output wire [     95:0] pos_out_cross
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
  localparam                  BDC_POS_STAGES   = BDC_STAGES - BDC_LOC_STAGES;
  localparam                  BDC_RANK_W       = 2;

  // Last column of the code
  localparam [BDC_GF_W-1:0]   BDC_POS_LAST     = SX_CODE_LEN - 1;

  // Residues x^j mod e(x), bit 0 is the x^0 coefficient
  localparam [BDC_RES_W-1:0]  BDC_RES_X0       = 2'b01;
  localparam [BDC_RES_W-1:0]  BDC_RES_X1       = 2'b10;
  localparam [BDC_RES_W-1:0]  BDC_RES_X2       = 2'b11;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Residue and slot functions
  // ---------------------------------------------------------------------------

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

  reg [      BDC_POS_STAGES-1:0] bdc_valid_pipe;
  reg [      BDC_POS_STAGES-1:0] bdc_code_pipe;
  reg [BDC_POS_STAGES*TAG_W-1:0] bdc_tag_pipe;
  reg [           BDC_RES_W-1:0] bdc_res_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdc_valid_pipe <= {BDC_POS_STAGES{1'b0}};
    end else begin
      bdc_valid_pipe <= {bdc_valid_pipe[BDC_POS_STAGES-2:0], pos_in_valid};
    end
  end

  always @(posedge clk) begin
    bdc_code_pipe <= {bdc_code_pipe[BDC_POS_STAGES-2:0], pos_in_code};
    bdc_tag_pipe  <= {bdc_tag_pipe[(BDC_POS_STAGES-1)*TAG_W-1:0], pos_in_tag};
    bdc_res_s8    <= pos_in_res;
  end

  wire bdc_code_s8 = bdc_code_pipe[0];
  wire bdc_code_s9 = bdc_code_pipe[1];

  // ---------------------------------------------------------------------------
  // Stage 8: error positions
  // ---------------------------------------------------------------------------

  wire [BDC_SLOTS*BDC_GF_W-1:0] bdc_j_s7;

  genvar k;

  generate
    for (k = 0; k < BDC_SLOTS; k = k + 1) begin : g_log_j
      assign bdc_j_s7[k*BDC_GF_W+:BDC_GF_W] = sx_gf_log(pos_in_x[k*BDC_GF_W+:BDC_GF_W]);
    end
  endgenerate

  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s8;
  reg [BDC_SLOTS*BDC_GF_W-1:0] bdc_j_s8;
  reg [         BDC_CNT_W-1:0] bdc_roots_s8;
  reg                          bdc_roots_ok_s8;

  always @(posedge clk) begin
    bdc_x_s8        <= pos_in_x;
    bdc_j_s8        <= bdc_j_s7;
    bdc_roots_s8    <= pos_in_roots;
    bdc_roots_ok_s8 <= pos_in_roots_ok;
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
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_x3_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_x5_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_mirror_s9;
  reg [  BDC_SLOTS*BDC_GF_W-1:0] bdc_cross1_s9;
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
      wire [BDC_GF_W-1:0] bdc_x_s8_k = bdc_x_s8[k*BDC_GF_W+:BDC_GF_W];
      wire [BDC_GF_W-1:0] bdc_x2_s8_k = bdc_gf_sq(bdc_x_s8_k);
      wire [BDC_GF_W-1:0] bdc_mirror_s8_k = BDC_POS_LAST - bdc_j_s8_k;

      // Own powers by multiplication, the cross position by its table
      always @(posedge clk) begin
        bdc_x3_s9[k*BDC_GF_W+:BDC_GF_W]     <= bdc_gf_mul(bdc_x2_s8_k, bdc_x_s8_k);
        bdc_x5_s9[k*BDC_GF_W+:BDC_GF_W]     <= bdc_gf_mul(bdc_gf_sq(bdc_x2_s8_k), bdc_x_s8_k);
        bdc_mirror_s9[k*BDC_GF_W+:BDC_GF_W] <= bdc_mirror_s8_k;
        bdc_cross1_s9[k*BDC_GF_W+:BDC_GF_W] <= sx_gf_exp(bdc_mirror_s8_k);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 10: column order
  // ---------------------------------------------------------------------------

  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_col_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_x_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_x3_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_x5_s10;
  reg [ BDC_SLOTS*BDC_GF_W-1:0] bdc_cross1_s10;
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
      wire [ BDC_GF_W-1:0] bdc_x3_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_x3_s9);
      wire [ BDC_GF_W-1:0] bdc_x5_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_x5_s9);
      wire [ BDC_GF_W-1:0] bdc_mirror_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_mirror_s9);
      wire [ BDC_GF_W-1:0] bdc_cross1_s9_k = bdc_pick_gf(bdc_pick_s9_k, bdc_cross1_s9);
      wire [BDC_RES_W-1:0] bdc_own_res_s9_k = bdc_pick_res(bdc_pick_s9_k, bdc_own_res_s9);
      wire [BDC_RES_W-1:0] bdc_cross_res_s9_k = bdc_pick_res(bdc_pick_s9_k, bdc_cross_res_s9);

      assign bdc_pick_s9_k[0] = (bdc_rank_s9[0+:BDC_RANK_W] == k);
      assign bdc_pick_s9_k[1] = (bdc_rank_s9[BDC_RANK_W+:BDC_RANK_W] == k);
      assign bdc_pick_s9_k[2] = (bdc_rank_s9[2*BDC_RANK_W+:BDC_RANK_W] == k);

      always @(posedge clk) begin
        bdc_col_s10[k*BDC_GF_W+:BDC_GF_W]         <= bdc_code_s9 ? bdc_mirror_s9_k : bdc_j_s9_k;
        bdc_x_s10[k*BDC_GF_W+:BDC_GF_W]           <= bdc_x_s9_k;
        bdc_x3_s10[k*BDC_GF_W+:BDC_GF_W]          <= bdc_x3_s9_k;
        bdc_x5_s10[k*BDC_GF_W+:BDC_GF_W]          <= bdc_x5_s9_k;
        bdc_cross1_s10[k*BDC_GF_W+:BDC_GF_W]      <= bdc_cross1_s9_k;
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
      // The cross position 1019 - j gives alpha^(3(1019 - j)) and
      // alpha^(5(1019 - j)) as the cube and fifth power of its own value.
      wire [BDC_GF_W-1:0] bdc_own_s3_s10_k = bdc_x3_s10[k*BDC_GF_W+:BDC_GF_W];
      wire [BDC_GF_W-1:0] bdc_own_s5_s10_k = bdc_x5_s10[k*BDC_GF_W+:BDC_GF_W];
      wire [BDC_GF_W-1:0] bdc_cross_s1_s10_k = bdc_cross1_s10[k*BDC_GF_W+:BDC_GF_W];
      wire [BDC_GF_W-1:0] bdc_cross_sq_s10_k = bdc_gf_sq(bdc_cross_s1_s10_k);
      wire [BDC_GF_W-1:0] bdc_cross_s3_s10_k = bdc_gf_mul(bdc_cross_sq_s10_k, bdc_cross_s1_s10_k);
      wire [BDC_GF_W-1:0] bdc_cross_s5_s10_k =
          bdc_gf_mul(bdc_gf_sq(bdc_cross_sq_s10_k), bdc_cross_s1_s10_k);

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

  assign pos_out_valid = bdc_valid_pipe[BDC_POS_STAGES-1];
  assign pos_out_tag   = bdc_tag_pipe[(BDC_POS_STAGES-1)*TAG_W+:TAG_W];
  assign pos_out_code  = bdc_code_pipe[BDC_POS_STAGES-1];
  assign pos_out_fail  = bdc_fail_s12;
  assign pos_out_cnt   = bdc_cnt_s12;
  assign pos_out_pos   = bdc_pos_s12;
  assign pos_out_own   = bdc_own_s12;
  assign pos_out_cross = bdc_cross_s12;

endmodule
