// =============================================================================
// sx_top_chk.sv : top port latency and APB checker
// =============================================================================

module sx_top_chk #(
    parameter int ITERATIONS  = 4,
    parameter int DEC_ENGINES = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [255:0] line_rx_data,
    input logic         line_rx_valid,
    input logic [255:0] sys_rx_data,
    input logic         sys_rx_valid,
    input logic         sys_rx_sof,
    input logic [255:0] sys_tx_data,
    input logic         sys_tx_valid,
    input logic         sys_tx_sof,
    input logic [255:0] line_tx_data,
    input logic         line_tx_valid,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam int RING   = 8192;
  localparam int RING_W = 13;

  // ---------------------------------------------------------------------------
  // End of reset
  // ---------------------------------------------------------------------------
  logic [SX_RST_SYNC_DEPTH-1:0] sync_q;
  logic                         active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= '0;
    else sync_q <= {sync_q[SX_RST_SYNC_DEPTH-2:0], 1'b1};
  end

  assign active = rst_n && sync_q[SX_RST_SYNC_DEPTH-1];

  // ---------------------------------------------------------------------------
  // Valid delay lines
  // ---------------------------------------------------------------------------
  logic [RING-1:0]   rx_valid_ring;
  logic [RING-1:0]   tx_valid_ring;
  logic [RING_W-1:0] ring_ptr;
  logic [RING_W-1:0] rx_tap;
  logic [RING_W-1:0] tx_tap;

  assign rx_tap = ring_ptr - RING_W'(SX_D);
  assign tx_tap = ring_ptr - RING_W'(SX_D_ENC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_ring <= '0;
      tx_valid_ring <= '0;
      ring_ptr      <= '0;
    end else begin
      rx_valid_ring[ring_ptr] <= active && line_rx_valid;
      tx_valid_ring[ring_ptr] <= active && sys_tx_valid;
      ring_ptr                <= ring_ptr + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_rx_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) sys_rx_valid == rx_valid_ring[rx_tap])
  else $error("sys_rx_valid is not line_rx_valid delayed by %0d", SX_D);

  a_tx_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) line_tx_valid == tx_valid_ring[tx_tap])
  else $error("line_tx_valid is not sys_tx_valid delayed by %0d", SX_D_ENC);

  a_sof_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sys_rx_sof |-> sys_rx_valid);

  // ---------------------------------------------------------------------------
  // Outputs in reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !sys_rx_valid && !line_tx_valid && prdata == '0);

  a_pre_active_quiet :
  assert property (@(posedge clk) !active |-> !sys_rx_valid && !line_tx_valid && prdata == '0);

  // ---------------------------------------------------------------------------
  // APB master protocol
  // ---------------------------------------------------------------------------
  logic access;
  logic mapped;

  assign access = psel && penable;
  assign mapped = paddr[1:0] == 2'b00 && (paddr <= 12'h014 || (paddr >= 12'h020 && paddr <= 12'h048));

  a_apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_access_ends :
  assert property (@(posedge clk) disable iff (!active) access && pready |=> !penable);

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pready |=> access && $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  // ---------------------------------------------------------------------------
  // APB slave response
  // ---------------------------------------------------------------------------
  // One wait state, so a transfer completes at the second edge of its access
  // phase, and none completes before the end of reset.
  // The netlist bench of gate-sim binds no power-up module, so its reset
  // synchronizer output may start low without a falling edge. There pready
  // and pslverr are checked from the second edge.
  logic edge_seen = 1'b0;
  logic from_first;

  always_ff @(posedge clk) edge_seen <= 1'b1;

  assign from_first = sx_tb_pkg::powerup_bound || edge_seen;

  a_apb_quiet_before_active :
  assert property (@(posedge clk) from_first && !active |-> !pready && !pslverr);

  a_apb_wait_first :
  assert property (@(posedge clk) disable iff (!active) access && !$past(access) |-> !pready);

  a_apb_ready_second :
  assert property (@(posedge clk) disable iff (!active) access && !pready |=> pready);

  a_apb_ready_in_access :
  assert property (@(posedge clk) from_first && pready |-> access);

  a_apb_error_unmapped :
  assert property (@(posedge clk) disable iff (!active)
      access && pready |-> pslverr == !mapped);

  a_apb_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_apb_id :
  assert property (@(posedge clk) disable iff (!active)
      access && pready && !pwrite && paddr == 12'h000 |-> prdata == 32'h5358_4643);

  a_apb_config :
  assert property (@(posedge clk) disable iff (!active)
      access && pready && !pwrite && paddr == 12'h004 |->
      prdata == {24'd0, 4'(DEC_ENGINES), 4'(ITERATIONS)});

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_access_first_edge :
  cover property (@(posedge clk) $rose(active) && access);

  c_word_first_edge_rx :
  cover property (@(posedge clk) $rose(active) && line_rx_valid);

  c_word_first_edge_tx :
  cover property (@(posedge clk) $rose(active) && sys_tx_valid);

  c_reset_in_traffic :
  cover property (@(posedge clk) $fell(rst_n) && $past(sys_rx_valid));

  c_rx_gap :
  cover property (@(posedge clk) disable iff (!rst_n) sys_rx_valid ##1 !sys_rx_valid ##1 sys_rx_valid);

endmodule

bind sx_top sx_top_chk #(
    .ITERATIONS (ITERATIONS),
    .DEC_ENGINES(DEC_ENGINES)
) u_sx_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .line_rx_data (line_rx_data),
    .line_rx_valid(line_rx_valid),
    .sys_rx_data  (sys_rx_data),
    .sys_rx_valid (sys_rx_valid),
    .sys_rx_sof   (sys_rx_sof),
    .sys_tx_data  (sys_tx_data),
    .sys_tx_valid (sys_tx_valid),
    .sys_tx_sof   (sys_tx_sof),
    .line_tx_data (line_tx_data),
    .line_tx_valid(line_tx_valid),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr)
);
