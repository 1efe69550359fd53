// =============================================================================
// sx_sync.v : level synchronizer, flop chain per bit
// =============================================================================

module sx_sync #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);

  `include "sx_lif_params.vh"

  localparam DEPTH = SX_LIF_SYNC_DEPTH;

  // Stage 0 is the capture flop, stage DEPTH-1 the output. The output of a
  // lane reset level drives asynchronous resets, which Verilator flags once
  // the chain is inlined.
  /* verilator lint_off SYNCASYNCNET */
  reg [DEPTH*WIDTH-1:0] sync_chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= {(DEPTH * WIDTH) {1'b0}};
    end else begin
      sync_chain_q <= {sync_chain_q[(DEPTH-1)*WIDTH-1:0], sync_in};
    end
  end

  assign sync_out = sync_chain_q[DEPTH*WIDTH-1-:WIDTH];

endmodule
