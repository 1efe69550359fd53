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

  // ---------------------------------------------------------------------------
  // Stages 1 to 7: error locator
  // ---------------------------------------------------------------------------

  wire             bdc_valid_s7;
  wire             bdc_code_s7;
  wire [TAG_W-1:0] bdc_tag_s7;
  wire [      1:0] bdc_res_s7;
  wire [     29:0] bdc_x_s7;
  wire [      1:0] bdc_roots_s7;
  wire             bdc_roots_ok_s7;

  sx_bdc_loc #(
      .TAG_W(TAG_W)
  ) u_loc (
      .clk             (clk),
      .rst_n           (rst_n),
      .loc_in_valid    (bdc_in_valid),
      .loc_in_code     (bdc_in_code),
      .loc_in_syn      (bdc_in_syn),
      .loc_in_tag      (bdc_in_tag),
      .loc_out_valid   (bdc_valid_s7),
      .loc_out_code    (bdc_code_s7),
      .loc_out_tag     (bdc_tag_s7),
      .loc_out_res     (bdc_res_s7),
      .loc_out_x       (bdc_x_s7),
      .loc_out_roots   (bdc_roots_s7),
      .loc_out_roots_ok(bdc_roots_ok_s7)
  );

  // ---------------------------------------------------------------------------
  // Stages 8 to 12: positions, residue check, contribution words
  // ---------------------------------------------------------------------------

  sx_bdc_pos #(
      .TAG_W(TAG_W)
  ) u_pos (
      .clk            (clk),
      .rst_n          (rst_n),
      .pos_in_valid   (bdc_valid_s7),
      .pos_in_code    (bdc_code_s7),
      .pos_in_tag     (bdc_tag_s7),
      .pos_in_res     (bdc_res_s7),
      .pos_in_x       (bdc_x_s7),
      .pos_in_roots   (bdc_roots_s7),
      .pos_in_roots_ok(bdc_roots_ok_s7),
      .pos_out_valid  (bdc_out_valid),
      .pos_out_tag    (bdc_out_tag),
      .pos_out_code   (bdc_out_code),
      .pos_out_fail   (bdc_out_fail),
      .pos_out_cnt    (bdc_out_cnt),
      .pos_out_pos    (bdc_out_pos),
      .pos_out_own    (bdc_out_own),
      .pos_out_cross  (bdc_out_cross)
  );

endmodule
