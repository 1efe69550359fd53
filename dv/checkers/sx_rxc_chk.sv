// =============================================================================
// sx_rxc_chk.sv : receive core cross-unit assertions
// =============================================================================

module sx_rxc_chk (
    input logic clk,
    input logic rst_n,
    input logic ilv_sf_start,
    input logic dat_sf_start,
    input logic aln_rx_valid,
    input logic sys_rx_valid
);

  `include "sx_params.vh"

  // Superframe opened together
  a_sf_start_agree :
  assert property (@(posedge clk) disable iff (!rst_n) ilv_sf_start == dat_sf_start)
  else $error("sx_rxc: interleaver and data buffer disagree on a superframe start");

  // Output valid is input valid delayed
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sys_rx_valid == $past(aln_rx_valid, SX_DAT_DELAY))
  else $error("sx_rxc: output valid differs from input valid delayed");

endmodule

bind sx_rxc sx_rxc_chk u_sx_rxc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ilv_sf_start(ilv_sf_start),
    .dat_sf_start(dat_sf_start),
    .aln_rx_valid(aln_rx_valid),
    .sys_rx_valid(sys_rx_valid)
);
