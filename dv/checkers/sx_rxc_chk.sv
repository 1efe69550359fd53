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

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // Base pair follows the interleaver's start by one cycle
  a_sf_start_agree :
  assert property (@(posedge clk) disable iff (!rst_n) $past(ilv_sf_start) == dat_sf_start)
  else $error("sx_rxc: data buffer start is not one cycle after the interleaver start");

  // Output valid is input valid delayed, once the delay line holds only
  // words sampled after reset
  int unsigned since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < SX_DAT_DELAY) since_reset <= since_reset + 1;
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   since_reset >= SX_DAT_DELAY |-> sys_rx_valid == $past(aln_rx_valid, SX_DAT_DELAY))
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
