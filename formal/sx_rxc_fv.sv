// =============================================================================
// sx_rxc_fv.sv : valid and sof delay of the receive core
// =============================================================================

module sx_rxc_fv #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4
) (
    input logic         clk,
    input logic         aln_rx_valid,
    input logic [255:0] aln_rx_data,
    input logic         aln_rx_sof,
    input logic         aln_rx_sfs,
    input logic         aln_rx_sf_end,
    input logic         aln_rx_sf_ok,
    input logic         csr_rx_bypass,
    input logic         take
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam D         = SX_DAT_DELAY;
  localparam DLY_DELAY = D - 5;
  localparam COUNT_W   = $clog2(D + 1);
  localparam CTL_W     = 3;
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire         sys_rx_valid;
  wire [255:0] sys_rx_data;
  wire         sys_rx_sof;
  wire [  4:0] itr_drop_cnt;
  wire         itr_skip;
  wire         itr_scan_valid;
  wire [  9:0] itr_uncorr_h;
  wire [  9:0] itr_uncorr_s;
  wire         itr_decoded;
  wire         itr_flushed;
  wire [ 31:0] dat_done_valid;
  wire [ 31:0] dat_done_code;
  wire [ 31:0] dat_done_old;

  // Every input is free. The delay line of sx_dat is cut to its contract,
  // and everything outside the cone of the valid and sof outputs is
  // removed by the script.
  sx_rxc #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES)
  ) u_rxc (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_data   (aln_rx_data),
      .aln_rx_sof    (aln_rx_sof),
      .aln_rx_sfs    (aln_rx_sfs),
      .aln_rx_sf_end (aln_rx_sf_end),
      .aln_rx_sf_ok  (aln_rx_sf_ok),
      .csr_rx_bypass (csr_rx_bypass),
      .sys_rx_valid  (sys_rx_valid),
      .sys_rx_data   (sys_rx_data),
      .sys_rx_sof    (sys_rx_sof),
      .itr_drop_cnt  (itr_drop_cnt),
      .itr_skip      (itr_skip),
      .itr_scan_valid(itr_scan_valid),
      .itr_uncorr_h  (itr_uncorr_h),
      .itr_uncorr_s  (itr_uncorr_s),
      .itr_decoded   (itr_decoded),
      .itr_flushed   (itr_flushed),
      .dat_done_valid(dat_done_valid),
      .dat_done_code (dat_done_code),
      .dat_done_old  (dat_done_old)
  );

  // ===========================================================================
  // Tracked input
  // ===========================================================================

  // One input valid and sof pair, taken when take is first high, must leave
  // exactly D cycles later. Inputs before and during reset count as zero, so
  // a pair taken in the reset cycle is zero and the outputs stay low until
  // the first counted input arrives.
  logic [COUNT_W-1:0] fill_q;
  logic               taken_q;
  logic               running_q;
  logic [COUNT_W-1:0] left_q;
  logic               valid_q;
  logic               sof_q;
  logic               dly_take_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_q     <= {COUNT_W{1'b0}};
      taken_q    <= take;
      running_q  <= take;
      left_q     <= D - 1;
      valid_q    <= 1'b0;
      sof_q      <= 1'b0;
      dly_take_q <= take;
    end else begin
      if (fill_q < D) begin
        fill_q <= fill_q + 1'b1;
      end
      dly_take_q <= take && !taken_q;
      if (take && !taken_q) begin
        taken_q   <= 1'b1;
        running_q <= 1'b1;
        left_q    <= D - 1;
        valid_q   <= aln_rx_valid;
        sof_q     <= aln_rx_sof;
      end else if (running_q && left_q == {COUNT_W{1'b0}}) begin
        running_q <= 1'b0;
      end else if (running_q) begin
        left_q <= left_q - 1'b1;
      end
    end
  end

`ifdef SX_RXC_FV_TAKE_FIRST
  // The bmc task takes its pair in the first cycle after reset. With the
  // counters then fixed, a trace to the output is a plain unrolling.
  logic started_q;

  always @(posedge clk) begin
    started_q <= rst_n;
  end

  always @* begin
    assume (take == (rst_n && !started_q));
  end

`endif
  // ===========================================================================
  // Delay line contract
  // ===========================================================================

  // The line takes its sample one cycle after the tracked input, when the
  // input register of sx_dat holds it.
  sx_dat_dly_contract #(
      .WIDTH    (CTL_W),
      .DELAY    (DLY_DELAY),
      .GUARANTEE(0)
  ) u_dly_contract (
      .clk    (clk),
      .rst_n  (rst_n),
      .dly_in (u_rxc.u_dat.u_dly.dly_in),
      .dly_out(u_rxc.u_dat.u_dly.dly_out),
      .take   (dly_take_q)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      a_valid_quiet : assert (fill_q >= D - 1 || (!sys_rx_valid && !sys_rx_sof));
      a_valid_delay : assert (!(running_q && left_q == 0) || sys_rx_valid == valid_q);
      a_sof_delay : assert (!(running_q && left_q == 0) || sys_rx_sof == sof_q);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // The read-out stages and the line hold the tracked pair at their distance
  // from the output, and the fill counts agree.
  wire [CTL_W-1:0] dly_sample;
  wire [      4:0] rd_valid;
  wire [      4:0] rd_sof;

  assign dly_sample = u_dly_contract.sample_q;
  assign rd_valid = {
    u_rxc.u_dat.dat_rd_valid_q4,
    u_rxc.u_dat.dat_rd_valid_q3,
    u_rxc.u_dat.dat_rd_valid_q2,
    u_rxc.u_dat.dat_rd_valid_q1,
    u_rxc.u_dat.dat_rd_valid_q0
  };
  assign rd_sof = {
    u_rxc.u_dat.dat_rd_sof_q4,
    u_rxc.u_dat.dat_rd_sof_q3,
    u_rxc.u_dat.dat_rd_sof_q2,
    u_rxc.u_dat.dat_rd_sof_q1,
    u_rxc.u_dat.dat_rd_sof_q0
  };

  always @* begin : p_invariants
    integer stage;

    if (rst_n) begin
      a_fill_link :
      assert (u_dly_contract.fill_q == (fill_q < DLY_DELAY ? fill_q : DLY_DELAY));
      a_take_link : assert (u_dly_contract.taken_q == (taken_q && !dly_take_q));
      if (dly_take_q) begin
        a_input_stage :
        assert (u_rxc.u_dat.dat_in_valid_q0 == valid_q && u_rxc.u_dat.dat_in_sof_q0 == sof_q &&
                left_q == D - 1);
      end
      if (running_q && left_q >= 4 && !dly_take_q) begin
        a_line_link :
        assert (u_dly_contract.running_q && u_dly_contract.left_q == left_q - 4 &&
                dly_sample[0] == valid_q && dly_sample[1] == sof_q);
      end
      if (!running_q || left_q < 4) begin
        a_line_idle : assert (!u_dly_contract.running_q);
      end
      for (stage = 0; stage <= 4; stage = stage + 1) begin
        if (running_q && left_q == 4 - stage) begin
          assert (rd_valid[stage] == valid_q && rd_sof[stage] == sof_q);
        end
        if (fill_q < DLY_DELAY + stage) begin
          assert (!rd_valid[stage] && !rd_sof[stage]);
        end
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      c_valid_out : cover (running_q && left_q == 0 && sys_rx_valid);
    end
  end

endmodule
