// =============================================================================
// sx_lif_csr_chk.sv : line interface APB handshake and alarms
// =============================================================================

module sx_lif_csr_chk #(
    parameter ALARM_W = 23
) (
    input logic               clk,
    input logic               rst_n,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [       11:0] paddr,
    input logic [       31:0] prdata,
    input logic               pready,
    input logic               pslverr,
    input logic [ALARM_W-1:0] csr_alarm_set,
    input logic [ALARM_W-1:0] csr_alarm_q
);

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------

  logic chk_access;
  logic chk_setup;

  assign chk_access = psel && penable;
  assign chk_setup  = psel && !penable;

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> (!pready && !pslverr && prdata == 32'd0));

  a_wait_in_first_access_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) chk_setup ##1 chk_access |-> !pready);

  a_ready_in_second_access_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_setup ##1 chk_access ##1 chk_access |-> pready);

  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> chk_access);

  a_slverr_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_slverr_on_misaligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pready && chk_access && paddr[1:0] != 2'b00) |-> pslverr);

  a_prdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pready && chk_access && !pwrite) |-> (prdata == 32'd0));

  // ---------------------------------------------------------------------------
  // Alarms
  // ---------------------------------------------------------------------------

  a_alarm_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_alarm_set != '0) |=> ((csr_alarm_q & $past(
      csr_alarm_set
  )) == $past(
      csr_alarm_set
  )));

endmodule

bind sx_lif_csr sx_lif_csr_chk u_sx_lif_csr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .csr_alarm_set(csr_alarm_set),
    .csr_alarm_q  (csr_alarm_q)
);
