// =============================================================================
// sx_lif_edge_chk.sv : clk domain outputs change only on clk edges
// =============================================================================

module sx_lif_edge_chk #(
    parameter int WIDTH  = 1,
    parameter bit ENABLE = 1'b1
) (
    input logic             clk,
    input logic             core_rst_n,
    input logic [WIDTH-1:0] watched
);

  // ---------------------------------------------------------------------------
  // Time of the last clk edge
  // ---------------------------------------------------------------------------

  realtime last_edge;
  bit      seen_edge;

  always @(posedge clk) begin
    last_edge = $realtime;
    seen_edge = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Changes between edges
  // ---------------------------------------------------------------------------

  // The core reset is asserted asynchronously by design and resets every
  // reader of these outputs, so changes while it is low are left out.
  always @(watched) begin
    if (ENABLE && seen_edge && core_rst_n === 1'b1) begin
      a_change_on_clk_edge :
      assert ($realtime == last_edge)
      else
        $error(
            "a_change_on_clk_edge: %m changed to 0x%h at %0.1f ps, %0.1f ps after the last clk edge",
            watched,
            $realtime,
            $realtime - last_edge
        );
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------

bind sx_lif_lane sx_lif_edge_chk #(
    .WIDTH(64 + 8 + 2 + 8)
) u_sx_lif_lane_edge_chk (
    .clk       (clk),
    .core_rst_n(sx_lif_top.rst_n),
    .watched   ({
      lane_valid,
      lane_data,
      lane_sof,
      lane_fcnt,
      lane_locked,
      lane_id,
      lane_active,
      lane_loss,
      lane_slip,
      lane_bad_marker,
      lane_inactive
    })
);

bind sx_lif_rxq sx_lif_edge_chk #(
    .WIDTH(64 + 2)
) u_sx_lif_rxq_edge_chk (
    .clk       (clk),
    .core_rst_n(sx_lif_top.rst_n),
    .watched   ({rxq_valid, rxq_data, rxq_ovf})
);

bind sx_lif_tx sx_lif_edge_chk #(
    .WIDTH(6)
) u_sx_lif_tx_edge_chk (
    .clk       (clk),
    .core_rst_n(sx_lif_top.rst_n),
    .watched   ({tx_req, tx_locked, tx_running, tx_lock_loss, tx_underflow, tx_overflow})
);

// Only the transmit FIFO, whose entries hold four lane words, writes on clk
bind sx_lif_afifo sx_lif_edge_chk #(
    .WIDTH (ADDR_W + 2),
    .ENABLE(WIDTH == 4 * 64)
) u_sx_lif_afifo_edge_chk (
    .clk       (wr_clk),
    .core_rst_n(sx_lif_top.rst_n),
    .watched   ({afifo_wr_full, afifo_wr_level})
);
