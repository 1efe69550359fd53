// =============================================================================
// sx_top.v : OTU4 enhanced-FEC encoder and decoder
// =============================================================================

module sx_top #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4
) (
    input  wire         clk,
    input  wire         rst_n,

    input  wire [255:0] line_rx_data,
    input  wire         line_rx_valid,
    output wire [255:0] sys_rx_data,
    output wire         sys_rx_valid,
    output wire         sys_rx_sof,

    input  wire [255:0] sys_tx_data,
    input  wire         sys_tx_valid,
    input  wire         sys_tx_sof,
    output wire [255:0] line_tx_data,
    output wire         line_tx_valid,

    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [11:0]  paddr,
    input  wire [31:0]  pwdata,
    output wire [31:0]  prdata,
    output wire         pready,
    output wire         pslverr
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_sync_n;

  sx_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  wire         csr_tx_fec_en;
  wire         csr_rx_bypass;
  wire [15:0]  csr_lof_frames;

  wire         aln_rx_oof;
  wire         aln_rx_lof;
  wire         aln_rx_mfas_lock;
  wire         aln_rx_slip;
  wire         aln_rx_lom;
  wire         aln_tx_framed;
  wire         aln_tx_sof_err;
  wire         enc_tx_late;

  wire [4:0]   itr_drop_cnt;
  wire         itr_skip;
  wire         itr_scan_valid;
  wire [9:0]   itr_uncorr_h;
  wire [9:0]   itr_uncorr_s;
  wire         itr_decoded;
  wire         itr_flushed;
  wire [31:0]  dat_done_valid;
  wire [31:0]  dat_done_code;
  wire [31:0]  dat_done_old;

  sx_csr #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .aln_rx_oof      (aln_rx_oof),
      .aln_rx_lof      (aln_rx_lof),
      .aln_rx_mfas_lock(aln_rx_mfas_lock),
      .aln_rx_slip     (aln_rx_slip),
      .aln_rx_lom      (aln_rx_lom),
      .aln_tx_framed   (aln_tx_framed),
      .aln_tx_sof_err  (aln_tx_sof_err),
      .enc_tx_late     (enc_tx_late),
      .itr_drop_cnt    (itr_drop_cnt),
      .itr_skip        (itr_skip),
      .itr_scan_valid  (itr_scan_valid),
      .itr_uncorr_h    (itr_uncorr_h),
      .itr_uncorr_s    (itr_uncorr_s),
      .itr_decoded     (itr_decoded),
      .itr_flushed     (itr_flushed),
      .dat_done_valid  (dat_done_valid),
      .dat_done_code   (dat_done_code),
      .dat_done_old    (dat_done_old)
  );

  // ---------------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------------
  wire         aln_rx_valid;
  wire [255:0] aln_rx_data;
  wire         aln_rx_sof;
  wire         aln_rx_sfs;
  wire         aln_rx_sf_end;
  wire         aln_rx_sf_ok;

  sx_aln_rx u_aln_rx (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .line_rx_valid   (line_rx_valid),
      .line_rx_data    (line_rx_data),
      .csr_lof_frames  (csr_lof_frames),
      .aln_rx_valid    (aln_rx_valid),
      .aln_rx_data     (aln_rx_data),
      .aln_rx_sof      (aln_rx_sof),
      .aln_rx_sfs      (aln_rx_sfs),
      .aln_rx_sf_end   (aln_rx_sf_end),
      .aln_rx_sf_ok    (aln_rx_sf_ok),
      .aln_rx_oof      (aln_rx_oof),
      .aln_rx_lof      (aln_rx_lof),
      .aln_rx_mfas_lock(aln_rx_mfas_lock),
      .aln_rx_slip     (aln_rx_slip),
      .aln_rx_lom      (aln_rx_lom)
  );

  sx_rxc #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES)
  ) u_rxc (
      .clk           (clk),
      .rst_n         (rst_sync_n),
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

  // ---------------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------------
  wire         aln_tx_valid;
  wire [255:0] aln_tx_data;
  wire         aln_tx_sof;
  wire         aln_tx_sfs;

  sx_aln_tx u_aln_tx (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sys_tx_valid  (sys_tx_valid),
      .sys_tx_data   (sys_tx_data),
      .sys_tx_sof    (sys_tx_sof),
      .aln_tx_valid  (aln_tx_valid),
      .aln_tx_data   (aln_tx_data),
      .aln_tx_sof    (aln_tx_sof),
      .aln_tx_sfs    (aln_tx_sfs),
      .aln_tx_framed (aln_tx_framed),
      .aln_tx_sof_err(aln_tx_sof_err)
  );

  sx_enc u_enc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .aln_tx_valid (aln_tx_valid),
      .aln_tx_data  (aln_tx_data),
      .aln_tx_sof   (aln_tx_sof),
      .aln_tx_sfs   (aln_tx_sfs),
      .csr_tx_fec_en(csr_tx_fec_en),
      .line_tx_valid(line_tx_valid),
      .line_tx_data (line_tx_data),
      .enc_tx_late  (enc_tx_late)
  );

endmodule
