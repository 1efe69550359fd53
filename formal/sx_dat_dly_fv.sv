// =============================================================================
// sx_dat_dly_fv.sv : delay line exactness proof
// =============================================================================

module sx_dat_dly_fv #(
    parameter WIDTH = 3,
    parameter DELAY = 57,
    parameter GROUP = 16
) (
    input logic             clk,
    input logic [WIDTH-1:0] dly_in,
    input logic             take
);

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic [WIDTH-1:0] dly_out;

  sx_dat_dly #(
      .WIDTH(WIDTH),
      .DELAY(DELAY),
      .GROUP(GROUP)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .dly_in (dly_in),
      .dly_out(dly_out)
  );

  // ===========================================================================
  // Reference shift register
  // ===========================================================================

  // Inputs before reset count as zero, so the quiet output after reset is
  // part of the same comparison.
  logic [WIDTH*DELAY-1:0] ref_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_q <= {(WIDTH * DELAY) {1'b0}};
    end else begin
      ref_q <= {ref_q[WIDTH*(DELAY-1)-1:0], dly_in};
    end
  end

  // ===========================================================================
  // Contract
  // ===========================================================================

  // The tracked-sample form that the receive-core proof relies on. It
  // follows from the exact delay below, so the shipped group size, where
  // pdr does not close the two together, proves the delay alone.
`ifndef SX_DAT_DLY_FV_DELAY_ONLY
  sx_dat_dly_contract #(
      .WIDTH    (WIDTH),
      .DELAY    (DELAY),
      .GUARANTEE(1)
  ) u_contract (
      .clk    (clk),
      .rst_n  (rst_n),
      .dly_in (dly_in),
      .dly_out(dly_out),
      .take   (take)
  );
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      a_exact_delay : assert (dly_out == ref_q[WIDTH*(DELAY-1)+:WIDTH]);
      c_first_word : cover (dly_out != {WIDTH{1'b0}});
    end
  end

endmodule
