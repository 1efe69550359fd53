// =============================================================================
// sx_top_gate.v : sx_top shell around the flattened netlist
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

  // The netlist was synthesized at the default parameters only.
  initial begin
    if (ITERATIONS != 4 || DEC_ENGINES != 4) begin
      $display("sx_top_gate: the netlist holds ITERATIONS 4 and DEC_ENGINES 4 only");
      $fatal(1);
    end
  end

  sx_top_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_rx_data (line_rx_data),
      .line_rx_valid(line_rx_valid),
      .sys_rx_data  (sys_rx_data),
      .sys_rx_valid (sys_rx_valid),
      .sys_rx_sof   (sys_rx_sof),
      .sys_tx_data  (sys_tx_data),
      .sys_tx_valid (sys_tx_valid),
      .sys_tx_sof   (sys_tx_sof),
      .line_tx_data (line_tx_data),
      .line_tx_valid(line_tx_valid),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

endmodule
