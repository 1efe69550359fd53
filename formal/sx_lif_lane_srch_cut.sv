// =============================================================================
// sx_lif_lane_srch_cut.sv : marker search stand-in for clean lane input
// =============================================================================

// Stands in for sx_lif_lane_srch in the lane lock proof. It keeps the three
// stages and the valid of the search, and reports a hit only for the window
// that the harness marks as a marker, at the true offset with the marker's
// MFAS as it arrives on the line. The harness values are reached by upward
// references. The data word at the locked offset is the marker at the
// true offset and free elsewhere, from the undriven wire srch_free_data,
// which the script makes a free input.
module sx_lif_lane_srch (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        rxq_valid,
    input  logic [63:0] rxq_data,
    input  logic [11:0] srch_lock_sel,
    output logic        srch_valid,
    output logic        srch_hit,
    output logic [ 5:0] srch_hit_offset,
    output logic [ 7:0] srch_hit_mfas,
    output logic [63:0] srch_data
);

  `include "sx_lif_params.vh"

  localparam [47:0] FAS = SX_LIF_FAS;

  function automatic [11:0] offset_sel(input [5:0] offset);
    integer d;
    begin
      for (d = 0; d < 3; d = d + 1) begin
        offset_sel[4*d+:4] = 4'b0001 << offset[2*d+:2];
      end
    end
  endfunction

  logic        marker_in;
  logic [ 5:0] true_offset;
  logic [ 7:0] line_mfas_in;
  logic [63:0] srch_free_data;

  assign marker_in    = sx_lif_lane_fv.marker_next;
  assign true_offset  = sx_lif_lane_fv.true_offset;
  assign line_mfas_in = sx_lif_lane_fv.line_mfas;

  // ===========================================================================
  // Stages
  // ===========================================================================

  logic       valid_q1;
  logic       valid_q2;
  logic       valid_q3;
  logic       marker_q1;
  logic       marker_q2;
  logic [7:0] mfas_q1;
  logic [7:0] mfas_q2;
  logic       hit_q3;
  logic [7:0] mfas_q3;
  logic [63:0] data_q3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else begin
      valid_q1 <= rxq_valid;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
    end
  end

  // The window holds its last word, so a marker stays in stage 1 until the
  // next word, as in the search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q1 <= 1'b0;
      mfas_q1   <= 8'd0;
    end else if (rxq_valid) begin
      marker_q1 <= marker_in;
      mfas_q1   <= line_mfas_in;
    end
  end

  always @(posedge clk) begin
    marker_q2 <= marker_q1;
    mfas_q2   <= mfas_q1;
    hit_q3    <= marker_q2;
    mfas_q3   <= mfas_q2;
    data_q3   <= (marker_q2 && srch_lock_sel == offset_sel(true_offset)) ?
        {FAS, mfas_q2, srch_free_data[7:0]} : srch_free_data;
  end

  assign srch_valid      = valid_q3;
  assign srch_hit        = hit_q3;
  assign srch_hit_offset = true_offset;
  assign srch_hit_mfas   = mfas_q3;
  assign srch_data       = data_q3;

endmodule
