// =============================================================================
// sx_dat_dly_contract.sv : tracked-sample contract of the delay line
// =============================================================================

module sx_dat_dly_contract #(
    parameter WIDTH     = 3,
    parameter DELAY     = 4793,
    parameter GUARANTEE = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] dly_in,
    input logic [WIDTH-1:0] dly_out,
    input logic             take
);

  localparam COUNT_W = $clog2(DELAY + 1);

  // ===========================================================================
  // Fill and tracked sample
  // ===========================================================================

  // Inputs before reset count as zero, so the output stays zero for DELAY
  // cycles. One input, taken when take is first high out of reset, must
  // leave exactly DELAY cycles later.
  logic [COUNT_W-1:0] fill_q;
  logic               taken_q;
  logic               running_q;
  logic [COUNT_W-1:0] left_q;
  logic [  WIDTH-1:0] sample_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_q    <= {COUNT_W{1'b0}};
      taken_q   <= 1'b0;
      running_q <= 1'b0;
      left_q    <= {COUNT_W{1'b0}};
    end else begin
      if (fill_q < DELAY) begin
        fill_q <= fill_q + 1'b1;
      end
      if (take && !taken_q) begin
        taken_q   <= 1'b1;
        running_q <= 1'b1;
        left_q    <= DELAY - 1;
        sample_q  <= dly_in;
      end else if (running_q && left_q == {COUNT_W{1'b0}}) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        left_q <= left_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Promises
  // ===========================================================================

  logic quiet;
  logic exact;

  assign quiet = fill_q >= DELAY || dly_out == {WIDTH{1'b0}};
  assign exact = !(running_q && left_q == {COUNT_W{1'b0}}) || dly_out == sample_q;

  generate
    if (GUARANTEE) begin : g_guarantee
      always @* begin
        if (rst_n) begin
          a_dly_quiet : assert (quiet);
          a_dly_exact : assert (exact);
        end
      end
    end else begin : g_rely
      always @* begin
        if (rst_n) begin
          assume (quiet);
          assume (exact);
        end
      end
    end
  endgenerate

endmodule
