// =============================================================================
// sx_dat_dly_cut.sv : delay line cut to a free output
// =============================================================================

module sx_dat_dly #(
    parameter WIDTH = 3,
    parameter DELAY = 4793,
    parameter GROUP = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] dly_in,
    output wire [WIDTH-1:0] dly_out
);

  // The output is left undriven, and the sby script makes it free in every
  // cycle. The harness binds the delay contract to the ports.
  wire unused_inputs;

  assign unused_inputs = ^{clk, rst_n, dly_in, DELAY[0], GROUP[0]};

endmodule
