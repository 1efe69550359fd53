// =============================================================================
// sx_bdc_cut.sv : decoder cut to free legal corrections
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

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam SLOTS    = 3;
  localparam CODE_LEN = 1020;
  // verilog_format: on

  // ===========================================================================
  // Word, code and tag through the fixed latency
  // ===========================================================================

  reg [SX_BDC_LAT-1:0] valid_q;
  reg [SX_BDC_LAT-1:0] code_q;
  reg [     TAG_W-1:0] tag_q  [0:SX_BDC_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {SX_BDC_LAT{1'b0}};
    end else begin
      valid_q <= {valid_q[SX_BDC_LAT-2:0], bdc_in_valid};
    end
  end

  always @(posedge clk) begin : p_tag
    integer stage;

    code_q   <= {code_q[SX_BDC_LAT-2:0], bdc_in_code};
    tag_q[0] <= bdc_in_tag;
    for (stage = 1; stage < SX_BDC_LAT; stage = stage + 1) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  assign bdc_out_valid = valid_q[SX_BDC_LAT-1];
  assign bdc_out_code  = code_q[SX_BDC_LAT-1];
  assign bdc_out_tag   = tag_q[SX_BDC_LAT-1];

  // ===========================================================================
  // Free result
  // ===========================================================================

  // Any count, any columns of the code in increasing order and any
  // contribution words. The syndrome word read is not looked at.
  (* anyseq *) reg        free_fail;
  (* anyseq *) reg [ 1:0] free_cnt;
  (* anyseq *) reg [29:0] free_pos;
  (* anyseq *) reg [95:0] free_own;
  (* anyseq *) reg [95:0] free_cross;

  always @* begin : p_legal
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (free_cnt > slot) begin
        assume (free_pos[10*slot+:10] < CODE_LEN);
        if (slot > 0) begin
          assume (free_pos[10*(slot-1)+:10] < free_pos[10*slot+:10]);
        end
      end
    end
  end

  assign bdc_out_fail  = free_fail;
  assign bdc_out_cnt   = free_fail ? 2'd0 : free_cnt;
  assign bdc_out_pos   = free_pos;
  assign bdc_out_own   = free_own;
  assign bdc_out_cross = free_cross;

  wire unused_syn;

  assign unused_syn = ^bdc_in_syn;

endmodule
