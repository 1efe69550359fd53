// =============================================================================
// sx_csr_chk.sv : APB protocol and register invariants
// =============================================================================

module sx_csr_chk #(
    parameter ALARM_W = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [       11:0] paddr,
    input logic [       31:0] pwdata,
    input logic [       31:0] prdata,
    input logic               pready,
    input logic               pslverr,
    input logic               csr_tx_fec_en,
    input logic               csr_rx_bypass,
    input logic [       15:0] csr_lof_frames,
    input logic [ALARM_W-1:0] csr_alarm_set,
    input logic [ALARM_W-1:0] csr_alarm_q,
    input logic [        1:0] csr_ctrl_q,
    input logic [       15:0] csr_lof_frames_q
);

  // ---------------------------------------------------------------------------
  // APB protocol
  // ---------------------------------------------------------------------------

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_before_access :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> $past(
      psel && (!penable || !pready)
  ));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable) |-> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  )));

  // One wait state: pready is low in the first cycle of the access phase
  // and high in the second, when the transfer completes.
  a_ready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && penable && !pready) |=> pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_prdata_only_on_read :
  assert property (@(posedge clk) !(pready && !pwrite) |-> (prdata == 32'd0));

  a_slverr_only_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  // ---------------------------------------------------------------------------
  // Reset and alarms
  // ---------------------------------------------------------------------------

  a_outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> (!pready && !pslverr && prdata == 32'd0));

  // Unit copies of CTRL and LOF_FRAMES
  a_copies_equal :
  assert property (@(posedge clk)
      ({csr_rx_bypass, csr_tx_fec_en} == csr_ctrl_q) && (csr_lof_frames == csr_lof_frames_q));

  a_alarm_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      csr_alarm_set
  ) != '0 |-> ((csr_alarm_q & $past(
      csr_alarm_set
  )) == $past(
      csr_alarm_set
  )));

endmodule

module sx_csr_cnt_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        cnt_clear,
    input logic [31:0] cnt_value
);

  a_never_decreases :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      cnt_clear
  ) |-> (cnt_value >= $past(
      cnt_value
  )));

  a_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      cnt_value
  ) == 32'hFFFF_FFFF && !$past(
      cnt_clear
  )) |-> (cnt_value == 32'hFFFF_FFFF));

endmodule

bind sx_csr sx_csr_chk u_sx_csr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .csr_tx_fec_en   (csr_tx_fec_en),
    .csr_rx_bypass   (csr_rx_bypass),
    .csr_lof_frames  (csr_lof_frames),
    .csr_alarm_set   (csr_alarm_set),
    .csr_alarm_q     (csr_alarm_q),
    .csr_ctrl_q      (csr_ctrl_q),
    .csr_lof_frames_q(csr_lof_frames_q)
);

bind sx_csr_cnt sx_csr_cnt_chk u_sx_csr_cnt_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cnt_clear(cnt_clear),
    .cnt_value(cnt_value)
);
