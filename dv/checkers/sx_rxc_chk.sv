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

  // ---------------------------------------------------------------------------
  // Output valid is input valid delayed
  // ---------------------------------------------------------------------------

  // The core has no reset synchronizer, so inputs count from the first edge
  // with rst_n high. The ring is cleared in reset, so the first
  // SX_DAT_DELAY edges are checked as quiet.
  localparam int RING   = 8192;
  localparam int RING_W = 13;

  logic [RING-1:0]   valid_ring;
  logic [RING_W-1:0] ring_ptr;
  logic [RING_W-1:0] ring_tap;

  assign ring_tap = ring_ptr - RING_W'(SX_DAT_DELAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_ring <= '0;
      ring_ptr   <= '0;
    end else begin
      valid_ring[ring_ptr] <= aln_rx_valid;
      ring_ptr             <= ring_ptr + 1'b1;
    end
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) sys_rx_valid == valid_ring[ring_tap])
  else $error("sx_rxc: output valid differs from input valid delayed by %0d", SX_DAT_DELAY);

  c_valid_delayed :
  cover property (@(posedge clk) disable iff (!rst_n) sys_rx_valid && valid_ring[ring_tap]);

endmodule

bind sx_rxc sx_rxc_chk u_sx_rxc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ilv_sf_start(ilv_sf_start),
    .dat_sf_start(dat_sf_start),
    .aln_rx_valid(aln_rx_valid),
    .sys_rx_valid(sys_rx_valid)
);
