// =============================================================================
// sx_rxc.v : receive decoder core
// =============================================================================

module sx_rxc #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4
) (
    input  wire         clk,
    input  wire         rst_n,

    input  wire         aln_rx_valid,
    input  wire [255:0] aln_rx_data,
    input  wire         aln_rx_sof,
    input  wire         aln_rx_sfs,
    input  wire         aln_rx_sf_end,
    input  wire         aln_rx_sf_ok,
    input  wire         csr_rx_bypass,

    output wire         sys_rx_valid,
    output wire [255:0] sys_rx_data,
    output wire         sys_rx_sof,

    output wire [4:0]   itr_drop_cnt,
    output wire         itr_skip,
    output wire         itr_scan_valid,
    output wire [9:0]   itr_uncorr_h,
    output wire [9:0]   itr_uncorr_s,
    output wire         itr_decoded,
    output wire         itr_flushed,
    output wire [31:0]  dat_done_valid,
    output wire [31:0]  dat_done_code,
    output wire [31:0]  dat_done_old
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sx_geom.vh"
  `include "sx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam NF        = 3 * DEC_ENGINES;
  localparam ENG_INDEX = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam FQ_DEPTH  = {24'd0, SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Interleaver to syndrome lanes
  // ---------------------------------------------------------------------------
  wire         ilv_sf_start;
  wire         ilv_sf_set;
  wire         ilv_seg_valid;
  wire         ilv_seg_set;
  wire [4:0]   ilv_seg_group;
  wire         ilv_seg_first;
  wire         ilv_seg_last;
  wire [8:0]   ilv_seg_hor_row;
  wire [511:0] ilv_seg_hor_data;
  wire [8:0]   ilv_seg_slp_row;
  wire [511:0] ilv_seg_slp_data;

  sx_ilv #(
      .TX(0)
  ) u_ilv (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_in_valid    (aln_rx_valid),
      .ilv_in_data     (aln_rx_data),
      .ilv_in_sfs      (aln_rx_sfs),
      .ilv_in_sf_end   (aln_rx_sf_end),
      .ilv_in_sf_ok    (aln_rx_sf_ok),
      .ilv_sf_start    (ilv_sf_start),
      .ilv_sf_set      (ilv_sf_set),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data)
  );

  // ---------------------------------------------------------------------------
  // Syndrome store
  // ---------------------------------------------------------------------------
  wire            syn_done;
  wire            syn_done_set;
  wire [1023:0]   syn_rd_data;
  wire            itr_set;
  wire [31:0]     itr_rd_req;
  wire [32*9-1:0] itr_rd_row;
  wire [31:0]     itr_wb_req;
  wire [32*9-1:0] itr_wb_row;
  wire [1023:0]   itr_wb_data;
  wire [31:0]     itr_xu_req;
  wire [32*9-1:0] itr_xu_row;
  wire [1023:0]   itr_xu_delta;

  sx_syn #(
      .MODE(0)
  ) u_syn (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data),
      .syn_done        (syn_done),
      .syn_done_set    (syn_done_set),
      .syn_set         (itr_set),
      .syn_rd_req      (itr_rd_req),
      .syn_rd_row      (itr_rd_row),
      .syn_rd_data     (syn_rd_data),
      .syn_wb_req      (itr_wb_req),
      .syn_wb_row      (itr_wb_row),
      .syn_wb_data     (itr_wb_data),
      .syn_xu_req      (itr_xu_req),
      .syn_xu_row      (itr_xu_row),
      .syn_xu_delta    (itr_xu_delta)
  );

  // ---------------------------------------------------------------------------
  // Iteration schedule and engines
  // ---------------------------------------------------------------------------
  wire [5:0]      dat_sf_base;

  // The iteration unit takes the superframe start from the interleaver. The
  // data buffer's own start is kept for the bound checker, which asserts
  // that both open every superframe in the same cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            dat_sf_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [159:0]    dat_fq_level;
  wire [NF-1:0]   itr_flip_valid;
  wire [5:0]      itr_flip_base;
  wire [NF*11-1:0] itr_flip_word;
  wire [NF*8-1:0] itr_flip_bit;
  wire [NF-1:0]   itr_flip_code;

  sx_itr #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES)
  ) u_itr (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_sfs    (aln_rx_sfs),
      .ilv_sf_start  (ilv_sf_start),
      .ilv_sf_set    (ilv_sf_set),
      .dat_sf_base   (dat_sf_base),
      .aln_rx_sf_end (aln_rx_sf_end),
      .aln_rx_sf_ok  (aln_rx_sf_ok),
      .csr_rx_bypass (csr_rx_bypass),
      .syn_done      (syn_done),
      .syn_done_set  (syn_done_set),
      .itr_set       (itr_set),
      .itr_rd_req    (itr_rd_req),
      .itr_rd_row    (itr_rd_row),
      .syn_rd_data   (syn_rd_data),
      .itr_wb_req    (itr_wb_req),
      .itr_wb_row    (itr_wb_row),
      .itr_wb_data   (itr_wb_data),
      .itr_xu_req    (itr_xu_req),
      .itr_xu_row    (itr_xu_row),
      .itr_xu_delta  (itr_xu_delta),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_base (itr_flip_base),
      .itr_flip_word (itr_flip_word),
      .itr_flip_bit  (itr_flip_bit),
      .itr_flip_code (itr_flip_code),
      .dat_fq_level  (dat_fq_level),
      .itr_drop_cnt  (itr_drop_cnt),
      .itr_skip      (itr_skip),
      .itr_scan_valid(itr_scan_valid),
      .itr_uncorr_h  (itr_uncorr_h),
      .itr_uncorr_s  (itr_uncorr_s),
      .itr_decoded   (itr_decoded),
      .itr_flushed   (itr_flushed)
  );

  // ---------------------------------------------------------------------------
  // Data buffer
  // ---------------------------------------------------------------------------
  sx_dat #(
      .NF      (NF),
      .FQ_DEPTH(FQ_DEPTH)
  ) u_dat (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_data   (aln_rx_data),
      .aln_rx_sof    (aln_rx_sof),
      .aln_rx_sfs    (aln_rx_sfs),
      .dat_sf_start  (dat_sf_start),
      .dat_sf_base   (dat_sf_base),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_base (itr_flip_base),
      .itr_flip_word (itr_flip_word),
      .itr_flip_bit  (itr_flip_bit),
      .itr_flip_code (itr_flip_code),
      .dat_fq_level  (dat_fq_level),
      .dat_done_valid(dat_done_valid),
      .dat_done_code (dat_done_code),
      .dat_done_old  (dat_done_old),
      .sys_rx_valid  (sys_rx_valid),
      .sys_rx_data   (sys_rx_data),
      .sys_rx_sof    (sys_rx_sof)
  );

endmodule
