// =============================================================================
// sx_itr_sched_cut.sv : sequencer cut to its half-iteration contract
// =============================================================================

module sx_itr_sched #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4,
    parameter ROWS        = 512
) (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       aln_rx_valid,
    input  wire       aln_rx_sfs,
    input  wire       ilv_sf_start,
    input  wire       ilv_sf_set,
    input  wire [5:0] dat_sf_base,
    input  wire       aln_rx_sf_end,
    input  wire       aln_rx_sf_ok,
    input  wire       csr_rx_bypass,
    input  wire       syn_done,
    input  wire       syn_done_set,
    output wire       sched_set,
    output wire [5:0] sched_base,
    output wire       sched_code,
    output wire       sched_rd_valid,
    output wire [8:0] sched_rd_row,
    output wire       sched_scan_valid,
    output wire [4:0] sched_scan_step,
    output wire       sched_scan_end,
    output wire       sched_skip,
    output wire       sched_flushed,
    output wire       sched_decoded,
    output wire       sched_busy
);

  // ===========================================================================
  // Free sequencer
  // ===========================================================================

  // Every output and the state and step are left undriven, and the sby
  // script makes them free in every cycle. The contract below, proved on the
  // real sequencer, is the only constraint.
  wire [1:0] state_q;
  wire [8:0] step_q;

  sx_itr_sched_contract #(
      .DEC_ENGINES(DEC_ENGINES),
      .ROWS       (ROWS),
      .GUARANTEE  (0)
  ) u_contract (
      .clk       (clk),
      .rst_n     (rst_n),
      .state     (state_q),
      .step      (step_q),
      .code      (sched_code),
      .rd_valid  (sched_rd_valid),
      .scan_valid(sched_scan_valid)
  );

  wire unused_inputs;

  assign unused_inputs = ^{aln_rx_valid, aln_rx_sfs, ilv_sf_start, ilv_sf_set, dat_sf_base,
                           aln_rx_sf_end, aln_rx_sf_ok, csr_rx_bypass, syn_done, syn_done_set,
                           ITERATIONS[0]};

endmodule
