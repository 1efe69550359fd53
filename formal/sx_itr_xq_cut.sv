// =============================================================================
// sx_itr_xq_cut.sv : correction FIFO cut to free results
// =============================================================================

module sx_itr_xq #(
    parameter LANES    = 12,
    parameter WIDTH    = 41,
    parameter DEPTH    = 18,
    parameter PUSH_MAX = 10
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      LANES-1:0] xq_push,
    input  wire [    LANES*5-1:0] xq_push_rank,
    input  wire [LANES*WIDTH-1:0] xq_push_data,
    output wire [            4:0] xq_count,
    output wire                   xq_pop_valid,
    output wire [      WIDTH-1:0] xq_pop_data
);

  // The results are left undriven, and the sby script makes them free in
  // every cycle. The harness binds the FIFO contract to the ports, which
  // relies on it for the count and the tracked pop.
  wire unused_inputs;

  assign unused_inputs = ^{clk, rst_n, xq_push, xq_push_rank, xq_push_data, DEPTH[0],
                           PUSH_MAX[0]};

endmodule
