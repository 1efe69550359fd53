// =============================================================================
// sx_lif_tx_start_chk.sv : transmit lane side starts at eight entries
// =============================================================================

module sx_lif_tx_start_chk #(
    parameter START = 8
) (
    input logic       tx_lane_clk,
    input logic       tx_lane_rst_n,
    input logic [4:0] txl_rd_level,
    input logic       txl_run_q
);

  // The level is the lane side's own view of the FIFO, so the rule is
  // checked on the edge that sees it.
  a_start_at_level :
  assert property (@(posedge tx_lane_clk) disable iff (!tx_lane_rst_n)
      (!txl_run_q && int'(txl_rd_level) >= START) |=> txl_run_q)
  else $error("a_start_at_level: lane side waits with %0d entries", $past(txl_rd_level));

  a_no_early_start :
  assert property (@(posedge tx_lane_clk) disable iff (!tx_lane_rst_n)
      (!txl_run_q && int'(txl_rd_level) < START) |=> !txl_run_q)
  else $error("a_no_early_start: lane side starts with %0d entries", $past(txl_rd_level));

endmodule

bind sx_lif_tx_lane sx_lif_tx_start_chk u_sx_lif_tx_start_chk (
    .tx_lane_clk  (tx_lane_clk),
    .tx_lane_rst_n(tx_lane_rst_n),
    .txl_rd_level (txl_rd_level),
    .txl_run_q    (txl_run_q)
);
