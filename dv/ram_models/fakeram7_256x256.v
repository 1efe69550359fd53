// =============================================================================
// fakeram7_256x256.v : single-port SRAM macro simulation model
// =============================================================================

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam WORDS = 256;
  localparam BITS = 256;

  reg [BITS-1:0] mem_array[0:WORDS-1];

`ifdef FORMAL
  // Left undriven in proofs, where setundef makes it free in every cycle.
  // A constant x there would be left to the optimizer.
  wire [BITS-1:0] rdata_free;
`endif

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_array[addr_in] <= wd_in;
    end
  end

  // Read data is only defined in the cycle after an enabled read, so every
  // other cycle drives unknowns to expose a user that relies on a hold.
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_array[addr_in];
    end else begin
`ifdef FORMAL
      rd_out <= rdata_free;
`else
      rd_out <= {BITS{1'bx}};
`endif
    end
  end

endmodule
