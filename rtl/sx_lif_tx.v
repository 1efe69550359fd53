// =============================================================================
// sx_lif_tx.v : transmit path, frame lock to four lanes
// =============================================================================

module sx_lif_tx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         txq_core_rst_n,
    input  wire [255:0] tx_data,
    input  wire         tx_valid,
    output wire         tx_req,
    input  wire         ctrl_scr_en,
    input  wire         tx_lane_clk,
    input  wire         tx_lane_rst_n,
    output wire [255:0] tx_lane_data,
    output wire         tx_locked,
    output wire         tx_running,
    output wire         tx_lock_loss,
    output wire         tx_underflow,
    output wire         tx_overflow
);

  `include "sx_lif_params.vh"

  localparam WORD_W = SX_LIF_WORD_BITS;
  localparam ADDR_W = SX_LIF_TXQ_ADDR_W;

  // ---------------------------------------------------------------------------
  // Request strobe
  // ---------------------------------------------------------------------------

  wire txq_lane_ready;

  sx_lif_tx_req u_req (
      .tx_lane_clk   (tx_lane_clk),
      .tx_lane_rst_n (tx_lane_rst_n),
      .clk           (clk),
      .rst_n         (txq_core_rst_n),
      .tx_req        (tx_req),
      .txr_lane_ready(txq_lane_ready)
  );

  // ---------------------------------------------------------------------------
  // Frame lock, scrambler and dealing
  // ---------------------------------------------------------------------------

  wire              txf_wr_en;
  wire [WORD_W-1:0] txf_wr_data;

  sx_lif_tx_frm u_frm (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_data     (tx_data),
      .tx_valid    (tx_valid),
      .ctrl_scr_en (ctrl_scr_en),
      .txf_wr_en   (txf_wr_en),
      .txf_wr_data (txf_wr_data),
      .tx_locked   (tx_locked),
      .tx_lock_loss(tx_lock_loss)
  );

  // ---------------------------------------------------------------------------
  // Transmit FIFO
  // ---------------------------------------------------------------------------

  // Entries are taken only once the lane side has left reset too
  wire              txq_wr_en;
  wire              txq_wr_full;
  wire              txq_rd_en;
  wire              txq_rd_empty;
  wire [  ADDR_W:0] txq_rd_level;
  wire [WORD_W-1:0] txq_rd_data;
  reg               txq_overflow_q;

  // The write level is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ADDR_W:0] txq_wr_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign txq_wr_en = txf_wr_en && txq_lane_ready;

  sx_lif_afifo #(
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .wr_clk        (clk),
      .wr_rst_n      (txq_core_rst_n),
      .afifo_wr_en   (txq_wr_en),
      .afifo_wr_data (txf_wr_data),
      .afifo_wr_full (txq_wr_full),
      .afifo_wr_level(txq_wr_level),
      .rd_clk        (tx_lane_clk),
      .rd_rst_n      (tx_lane_rst_n),
      .afifo_rd_en   (txq_rd_en),
      .afifo_rd_data (txq_rd_data),
      .afifo_rd_empty(txq_rd_empty),
      .afifo_rd_level(txq_rd_level)
  );

  always @(posedge clk or negedge txq_core_rst_n) begin
    if (!txq_core_rst_n) begin
      txq_overflow_q <= 1'b0;
    end else begin
      txq_overflow_q <= txq_wr_en && txq_wr_full;
    end
  end

  assign tx_overflow = txq_overflow_q;

  // ---------------------------------------------------------------------------
  // Lane side
  // ---------------------------------------------------------------------------

  sx_lif_tx_lane u_lane (
      .tx_lane_clk  (tx_lane_clk),
      .tx_lane_rst_n(tx_lane_rst_n),
      .txl_rd_empty (txq_rd_empty),
      .txl_rd_level (txq_rd_level),
      .txl_rd_data  (txq_rd_data),
      .txl_rd_en    (txq_rd_en),
      .tx_lane_data (tx_lane_data),
      .clk          (clk),
      .rst_n        (txq_core_rst_n),
      .tx_running   (tx_running),
      .tx_underflow (tx_underflow)
  );

endmodule
