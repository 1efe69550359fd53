// =============================================================================
// sx_dat_dly_chk.sv : exact delay of the packed delay line
// =============================================================================

module sx_dat_dly_chk #(
    parameter WIDTH = 3,
    parameter DELAY = 4793
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] dly_in,
    input logic [WIDTH-1:0] dly_out
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Input history
  // ===========================================================================

  // Ring of the last DELAY inputs sampled out of reset. Inputs before reset
  // count as zero, so the quiet output is checked by the same rule.
  logic        [WIDTH-1:0] history  [DELAY];
  int unsigned             slot_q;
  int unsigned             filled_q;
  logic        [WIDTH-1:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q   <= 0;
      filled_q <= 0;
    end else begin
      slot_q <= (slot_q == DELAY - 1) ? 0 : slot_q + 1;
      if (filled_q < DELAY) filled_q <= filled_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) history[slot_q] <= dly_in;
  end

  assign expected = (filled_q < DELAY) ? '0 : history[slot_q];

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_dly_exact :
  assert property (dly_out == expected)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_dly_exact: delay %0d output %0h, input %0h", DELAY, dly_out, expected);
  end

endmodule

bind sx_dat_dly sx_dat_dly_chk #(
    .WIDTH(WIDTH),
    .DELAY(DELAY)
) u_sx_dat_dly_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .dly_in (dly_in),
    .dly_out(dly_out)
);
