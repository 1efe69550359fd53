// =============================================================================
// sx_rst_sync.v : reset synchronizer, asynchronous assert
// =============================================================================

module sx_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // The last stage drives asynchronous resets by design. Verilator flags
  // the chain once small reset domains are inlined into one module.
  /* verilator lint_off SYNCASYNCNET */
  reg [SX_RST_SYNC_DEPTH-1:0] rst_chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_chain_q <= {SX_RST_SYNC_DEPTH{1'b0}};
    end else begin
      rst_chain_q <= {rst_chain_q[SX_RST_SYNC_DEPTH-2:0], 1'b1};
    end
  end

  assign rst_sync_n = rst_chain_q[SX_RST_SYNC_DEPTH-1];

endmodule
