// =============================================================================
// sx_syn_chk.sv : syndrome store port and set assertions
// =============================================================================

module sx_syn_chk #(
    parameter MODE = 0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            ilv_seg_valid,
    input logic            ilv_seg_set,
    input logic            ilv_seg_first,
    input logic            ilv_seg_last,
    input logic [     8:0] ilv_seg_hor_row,
    input logic [     8:0] ilv_seg_slp_row,
    input logic            syn_done,
    input logic            syn_done_set,
    input logic            syn_set,
    input logic [    31:0] syn_rd_req,
    input logic [32*9-1:0] syn_rd_row,
    input logic [    31:0] syn_wb_req,
    input logic [32*9-1:0] syn_wb_row,
    input logic [    31:0] syn_xu_req,
    input logic [32*9-1:0] syn_xu_row
);

  localparam DONE_LAT = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Horner port
  // ===========================================================================

  a_seg_rows :
  assert property (ilv_seg_valid |-> ilv_seg_hor_row[3:0] == 0 && ilv_seg_slp_row[3:0] == 0);

  a_done_after_last :
  assert property (ilv_seg_valid && ilv_seg_last |-> ##DONE_LAT syn_done && syn_done_set == $past(
      ilv_seg_set, DONE_LAT
  ));
  a_done_only_last :
  assert property (syn_done |-> $past(ilv_seg_valid && ilv_seg_last, DONE_LAT));

  // ===========================================================================
  // Iteration ports
  // ===========================================================================

  a_rd_xu_apart :
  assert property ((syn_rd_req & syn_xu_req) == 0);
  a_wb_xu_apart :
  assert property ((syn_wb_req & syn_xu_req) == 0);

  if (MODE != 0) begin : g_rem
    a_rem_read_only :
    assert property (syn_wb_req == 0 && syn_xu_req == 0);
  end

  for (genvar lane = 0; lane < 32; lane++) begin : g_lane
    localparam logic [3:0] BANK = lane % 16;
    a_rd_bank :
    assert property (syn_rd_req[lane] |-> syn_rd_row[9*lane+:4] == BANK);
    a_wb_bank :
    assert property (syn_wb_req[lane] |-> syn_wb_row[9*lane+:4] == BANK);
    a_xu_bank :
    assert property (syn_xu_req[lane] |-> syn_xu_row[9*lane+:4] == BANK);
  end

  // ===========================================================================
  // Set exclusivity
  // ===========================================================================

  // Accumulation runs from the first segment to the last row written
  logic accumulating;
  logic accumulating_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulating     <= 1'b0;
      accumulating_set <= 1'b0;
    end else if (ilv_seg_valid && ilv_seg_first) begin
      accumulating     <= 1'b1;
      accumulating_set <= ilv_seg_set;
    end else if (syn_done) begin
      accumulating <= 1'b0;
    end
  end

  a_set_exclusive :
  assert property (accumulating && (syn_rd_req != 0 || syn_wb_req != 0 || syn_xu_req != 0) |->
                   syn_set != accumulating_set);

endmodule

bind sx_syn sx_syn_chk #(.MODE(MODE)) u_sx_syn_chk (.*);
