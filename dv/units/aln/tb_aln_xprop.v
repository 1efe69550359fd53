// =============================================================================
// tb_aln_xprop.v : aligner and register outputs known after reset
// =============================================================================

module tb_aln_xprop;

  localparam CYCLES = 1500;
  localparam SEED = 32'h414C_4E58;

  reg             clk;
  reg             rst_n;
  wire            rst_sync_n;
  reg             line_rx_valid;
  reg     [255:0] line_rx_data;
  reg             sys_tx_valid;
  reg             sys_tx_sof;
  reg     [255:0] sys_tx_data;
  reg             psel;
  reg             penable;
  reg     [ 11:0] paddr;

  wire            aln_rx_valid;
  wire    [255:0] aln_rx_data;
  wire            aln_rx_sof;
  wire            aln_rx_sfs;
  wire            aln_rx_sf_end;
  wire            aln_rx_sf_ok;
  wire            aln_rx_oof;
  wire            aln_rx_lof;
  wire            aln_rx_mfas_lock;
  wire            aln_rx_slip;
  wire            aln_rx_lom;
  wire            aln_tx_valid;
  wire    [255:0] aln_tx_data;
  wire            aln_tx_sof;
  wire            aln_tx_sfs;
  wire            aln_tx_framed;
  wire            aln_tx_sof_err;
  wire    [ 31:0] prdata;
  wire            pready;
  wire            pslverr;
  wire            csr_tx_fec_en;
  wire            csr_rx_bypass;
  wire    [ 15:0] csr_lof_frames;

  integer         seed;
  integer         cycle;
  integer         errors;
  integer         i;

  sx_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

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

  sx_csr u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (1'b0),
      .paddr           (paddr),
      .pwdata          (32'd0),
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
      .enc_tx_late     (1'b0),
      .itr_drop_cnt    (5'd0),
      .itr_skip        (1'b0),
      .itr_scan_valid  (1'b0),
      .itr_uncorr_h    (10'd0),
      .itr_uncorr_s    (10'd0),
      .itr_decoded     (1'b0),
      .itr_flushed     (1'b0),
      .dat_done_valid  (32'd0),
      .dat_done_code   (32'd0),
      .dat_done_old    (32'd0)
  );

  always #5 clk = ~clk;

  // Inputs are unknown until reset is applied, as after power-up.
  initial begin
    clk = 1'b0;
    rst_n = 1'bx;
    seed = SEED;
    errors = 0;
    line_rx_valid = 1'bx;
    line_rx_data = {256{1'bx}};
    sys_tx_valid = 1'bx;
    sys_tx_sof = 1'bx;
    sys_tx_data = {256{1'bx}};
    psel = 1'bx;
    penable = 1'bx;
    paddr = {12{1'bx}};
    #12 rst_n = 1'b0;
    line_rx_valid = 1'b0;
    sys_tx_valid = 1'b0;
    sys_tx_sof = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    #40 rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      line_rx_valid = ($random(seed) % 11) < 9;
      for (i = 0; i < 8; i = i + 1) begin
        line_rx_data[32*i+:32] = $random(seed);
        sys_tx_data[32*i+:32]  = $random(seed);
      end
      sys_tx_valid = ($random(seed) % 5) != 0;
      sys_tx_sof   = (cycle == 30);
      psel         = cycle[0];
      penable      = cycle[0] && cycle[1];
      paddr        = {6'd0, cycle[5:2], 2'b00};

      if (^{aln_rx_valid, aln_rx_sof, aln_rx_sfs, aln_rx_sf_end, aln_rx_sf_ok, aln_rx_oof,
            aln_rx_lof, aln_rx_mfas_lock, aln_rx_slip, aln_rx_lom} === 1'bx) begin
        errors = errors + 1;
      end
      if (^{aln_tx_valid, aln_tx_sof, aln_tx_sfs, aln_tx_framed, aln_tx_sof_err} === 1'bx) begin
        errors = errors + 1;
      end
      if (^{prdata, pready, pslverr, csr_tx_fec_en, csr_rx_bypass, csr_lof_frames} === 1'bx) begin
        errors = errors + 1;
      end
      if (cycle > 4 && aln_rx_valid && ^aln_rx_data === 1'bx) begin
        errors = errors + 1;
      end
    end

    if (errors == 0) begin
      $display("PASS control outputs known after reset");
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL control outputs known after reset (%0d cycles with unknowns)", errors);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $finish;
  end

endmodule
