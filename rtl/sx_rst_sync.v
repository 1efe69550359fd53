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

  // The last stage is a register of its own, because it only drives
  // asynchronous resets while the stages before it are data.
  reg     [SX_RST_SYNC_DEPTH-2:0] rst_chain_q;
  reg                             rst_last_q;

  integer                         stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_chain_q <= {(SX_RST_SYNC_DEPTH - 1) {1'b0}};
      rst_last_q  <= 1'b0;
    end else begin
      rst_chain_q[0] <= 1'b1;
      for (stage = 1; stage < SX_RST_SYNC_DEPTH - 1; stage = stage + 1) begin
        rst_chain_q[stage] <= rst_chain_q[stage-1];
      end
      rst_last_q <= rst_chain_q[SX_RST_SYNC_DEPTH-2];
    end
  end

  assign rst_sync_n = rst_last_q;

endmodule
