// =============================================================================
// sx_itr_sched_fv.sv : half-iteration contract proof of the sequencer
// =============================================================================

module sx_itr_sched_fv #(
    parameter ITERATIONS  = 2,
    parameter DEC_ENGINES = 2,
    parameter ROWS        = 32
) (
    input logic       clk,
    input logic       aln_rx_valid,
    input logic       aln_rx_sfs,
    input logic       ilv_sf_start,
    input logic       ilv_sf_set,
    input logic [5:0] dat_sf_base,
    input logic       aln_rx_sf_end,
    input logic       aln_rx_sf_ok,
    input logic       csr_rx_bypass,
    input logic       syn_done,
    input logic       syn_done_set
);

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire       sched_set;
  wire [5:0] sched_base;
  wire       sched_code;
  wire       sched_rd_valid;
  wire [8:0] sched_rd_row;
  wire       sched_scan_valid;
  wire [4:0] sched_scan_step;
  wire       sched_scan_end;
  wire       sched_skip;
  wire       sched_flushed;
  wire       sched_decoded;
  wire       sched_busy;

  // Every input is free
  sx_itr_sched #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES),
      .ROWS       (ROWS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .aln_rx_valid    (aln_rx_valid),
      .aln_rx_sfs      (aln_rx_sfs),
      .ilv_sf_start    (ilv_sf_start),
      .ilv_sf_set      (ilv_sf_set),
      .dat_sf_base     (dat_sf_base),
      .aln_rx_sf_end   (aln_rx_sf_end),
      .aln_rx_sf_ok    (aln_rx_sf_ok),
      .csr_rx_bypass   (csr_rx_bypass),
      .syn_done        (syn_done),
      .syn_done_set    (syn_done_set),
      .sched_set       (sched_set),
      .sched_base      (sched_base),
      .sched_code      (sched_code),
      .sched_rd_valid  (sched_rd_valid),
      .sched_rd_row    (sched_rd_row),
      .sched_scan_valid(sched_scan_valid),
      .sched_scan_step (sched_scan_step),
      .sched_scan_end  (sched_scan_end),
      .sched_skip      (sched_skip),
      .sched_flushed   (sched_flushed),
      .sched_decoded   (sched_decoded),
      .sched_busy      (sched_busy)
  );

  // ===========================================================================
  // Contract
  // ===========================================================================

  sx_itr_sched_contract #(
      .DEC_ENGINES(DEC_ENGINES),
      .ROWS       (ROWS),
      .GUARANTEE  (1)
  ) u_contract (
      .clk       (clk),
      .rst_n     (rst_n),
      .state     (u_dut.state_q),
      .step      (u_dut.step_q),
      .code      (sched_code),
      .rd_valid  (sched_rd_valid),
      .scan_valid(sched_scan_valid)
  );

endmodule
