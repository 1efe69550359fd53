// =============================================================================
// sx_lif_rxq.v : receive lane FIFO into the core clock
// =============================================================================

module sx_lif_rxq (
    input  wire        rxq_lane_clk,
    input  wire        rxq_lane_rst_n,
    input  wire [63:0] rxq_lane_data,
    input  wire        clk,
    input  wire        rst_n,
    output wire        rxq_valid,
    output wire [63:0] rxq_data,
    output wire        rxq_ovf
);

  `include "sx_lif_params.vh"

  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam ADDR_W = SX_LIF_RXQ_ADDR_W;

  // ---------------------------------------------------------------------------
  // Lane FIFO
  // ---------------------------------------------------------------------------

  wire              rxq_wr_full;
  wire              rxq_rd_empty;
  wire [LANE_W-1:0] rxq_rd_data;

  // Levels are not used on either side
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ADDR_W:0] rxq_wr_level;
  wire [  ADDR_W:0] rxq_rd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  sx_lif_afifo #(
      .WIDTH (LANE_W),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .wr_clk        (rxq_lane_clk),
      .wr_rst_n      (rxq_lane_rst_n),
      .afifo_wr_en   (1'b1),
      .afifo_wr_data (rxq_lane_data),
      .afifo_wr_full (rxq_wr_full),
      .afifo_wr_level(rxq_wr_level),
      .rd_clk        (clk),
      .rd_rst_n      (rst_n),
      .afifo_rd_en   (1'b1),
      .afifo_rd_data (rxq_rd_data),
      .afifo_rd_empty(rxq_rd_empty),
      .afifo_rd_level(rxq_rd_level)
  );

  // ---------------------------------------------------------------------------
  // Overflow toggle, lane side
  // ---------------------------------------------------------------------------

  reg rxq_ovf_toggle_q;

  always @(posedge rxq_lane_clk or negedge rxq_lane_rst_n) begin
    if (!rxq_lane_rst_n) begin
      rxq_ovf_toggle_q <= 1'b0;
    end else if (rxq_wr_full) begin
      rxq_ovf_toggle_q <= !rxq_ovf_toggle_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------

  wire              rxq_ovf_toggle_sync;
  reg               rxq_ovf_toggle_seen_q;
  reg               rxq_ovf_q;
  reg               rxq_valid_q;
  reg  [LANE_W-1:0] rxq_data_q;

  sx_sync #(
      .WIDTH(1)
  ) u_sync_ovf (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (rxq_ovf_toggle_q),
      .sync_out(rxq_ovf_toggle_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_ovf_toggle_seen_q <= 1'b0;
      rxq_ovf_q             <= 1'b0;
      rxq_valid_q           <= 1'b0;
    end else begin
      rxq_ovf_toggle_seen_q <= rxq_ovf_toggle_sync;
      rxq_ovf_q             <= rxq_ovf_toggle_sync ^ rxq_ovf_toggle_seen_q;
      rxq_valid_q           <= !rxq_rd_empty;
    end
  end

  always @(posedge clk) begin
    if (!rxq_rd_empty) begin
      rxq_data_q <= rxq_rd_data;
    end
  end

  assign rxq_valid = rxq_valid_q;
  assign rxq_data  = rxq_data_q;
  assign rxq_ovf   = rxq_ovf_q;

endmodule
