// =============================================================================
// sx_bdc_stub.v : port-only decoder for elaboration runs
// =============================================================================

module sx_bdc #(
    parameter TAG_W = 8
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

  assign bdc_out_valid = 1'b0;
  assign bdc_out_tag   = {TAG_W{1'b0}};
  assign bdc_out_code  = 1'b0;
  assign bdc_out_fail  = 1'b0;
  assign bdc_out_cnt   = 2'd0;
  assign bdc_out_pos   = 30'd0;
  assign bdc_out_own   = 96'd0;
  assign bdc_out_cross = 96'd0;

endmodule
