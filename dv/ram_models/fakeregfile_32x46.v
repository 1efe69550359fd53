// =============================================================================
// fakeregfile_32x46.v : 1R1W register file macro simulation model
// =============================================================================

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 4:0] raddr_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    output reg  [45:0] rdata_out
);

  localparam WORDS = 32;
  localparam BITS = 46;

  reg [BITS-1:0] mem_array[0:WORDS-1];

`ifdef FORMAL
  // Left undriven in proofs, where setundef makes it free in every cycle.
  // A constant x there would be left to the optimizer.
  wire [BITS-1:0] rdata_free;
`endif

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_array[waddr_in] <= (mem_array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // With both clocks on one net a read of the word being written returns the
  // old word. Read data is unknown outside the cycle after an enabled read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_array[raddr_in];
    end else begin
`ifdef FORMAL
      rdata_out <= rdata_free;
`else
      rdata_out <= {BITS{1'bx}};
`endif
    end
  end

endmodule
