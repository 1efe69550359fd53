// =============================================================================
// sx_lif_tx_lane.v : transmit FIFO read side and lane output
// =============================================================================

module sx_lif_tx_lane (
    input  wire         tx_lane_clk,
    input  wire         tx_lane_rst_n,
    input  wire         txl_rd_empty,
    input  wire [  4:0] txl_rd_level,
    input  wire [255:0] txl_rd_data,
    output wire         txl_rd_en,
    output wire [255:0] tx_lane_data,
    input  wire         clk,
    input  wire         rst_n,
    output wire         tx_running,
    output wire         tx_underflow
);

  `include "sx_lif_params.vh"

  localparam WORD_W = SX_LIF_WORD_BITS;
  localparam LEVEL_W = SX_LIF_TXQ_ADDR_W + 1;
  localparam [LEVEL_W-1:0] START_LEVEL = SX_LIF_TXQ_START;
  localparam [WORD_W-1:0] FILL_ENTRY = {SX_LIF_LANES{SX_LIF_FILL_LANE}};

  // ---------------------------------------------------------------------------
  // Start, read and underflow
  // ---------------------------------------------------------------------------

  wire              txl_start_s;
  wire              txl_due_s;
  wire              txl_underflow_s;
  reg               txl_run_q;
  reg               txl_underflow_toggle_q;
  reg  [WORD_W-1:0] txl_data_q;

  assign txl_start_s     = !txl_run_q && (txl_rd_level >= START_LEVEL);
  assign txl_due_s       = txl_run_q || txl_start_s;
  assign txl_underflow_s = txl_run_q && txl_rd_empty;
  assign txl_rd_en       = txl_due_s;

  always @(posedge tx_lane_clk or negedge tx_lane_rst_n) begin
    if (!tx_lane_rst_n) begin
      txl_run_q              <= 1'b0;
      txl_underflow_toggle_q <= 1'b0;
      txl_data_q             <= FILL_ENTRY;
    end else begin
      if (txl_underflow_s) begin
        txl_run_q              <= 1'b0;
        txl_underflow_toggle_q <= !txl_underflow_toggle_q;
      end else if (txl_start_s) begin
        txl_run_q <= 1'b1;
      end
      txl_data_q <= (txl_due_s && !txl_rd_empty) ? txl_rd_data : FILL_ENTRY;
    end
  end

  assign tx_lane_data = txl_data_q;

  // ---------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------

  wire txl_underflow_toggle_sync;
  reg  txl_underflow_toggle_seen_q;
  reg  txl_underflow_q;

  sx_sync #(
      .WIDTH(2)
  ) u_sync_state (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in ({txl_run_q, txl_underflow_toggle_q}),
      .sync_out({tx_running, txl_underflow_toggle_sync})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txl_underflow_toggle_seen_q <= 1'b0;
      txl_underflow_q             <= 1'b0;
    end else begin
      txl_underflow_toggle_seen_q <= txl_underflow_toggle_sync;
      txl_underflow_q             <= txl_underflow_toggle_sync ^ txl_underflow_toggle_seen_q;
    end
  end

  assign tx_underflow = txl_underflow_q;

endmodule
