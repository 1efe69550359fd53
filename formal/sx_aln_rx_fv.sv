// =============================================================================
// sx_aln_rx_fv.sv : valid latency of the receive aligner
// =============================================================================

module sx_aln_rx_fv (
    input logic         clk,
    input logic         line_rx_valid,
    input logic [255:0] line_rx_data,
    input logic [ 15:0] csr_lof_frames
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire         aln_rx_valid;
  wire [255:0] aln_rx_data;
  wire         aln_rx_sof;
  wire         aln_rx_sfs;
  wire         aln_rx_sf_end;
  wire         aln_rx_sf_ok;
  wire         aln_rx_oof;
  wire         aln_rx_lof;
  wire         aln_rx_mfas_lock;
  wire         aln_rx_slip;
  wire         aln_rx_lom;

  // Every input is free, and the script keeps only the cone of the valid
  sx_aln_rx u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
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

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Inputs before and during reset count as zero
  logic [SX_ALN_RX_LAT-1:0] ref_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_q <= {SX_ALN_RX_LAT{1'b0}};
    end else begin
      ref_q <= {ref_q[SX_ALN_RX_LAT-2:0], line_rx_valid};
    end
  end

  always @* begin
    if (rst_n) begin
      a_aln_valid_delay : assert (aln_rx_valid == ref_q[SX_ALN_RX_LAT-1]);
      c_aln_valid : cover (aln_rx_valid);
    end
  end

endmodule
