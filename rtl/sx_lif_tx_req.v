// =============================================================================
// sx_lif_tx_req.v : transmit request strobe from the lane clock
// =============================================================================

module sx_lif_tx_req (
    input  wire tx_lane_clk,
    input  wire tx_lane_rst_n,
    input  wire clk,
    input  wire rst_n,
    output wire tx_req,
    output wire txr_lane_ready
);

  `include "sx_lif_params.vh"

  localparam CNT_W = SX_LIF_REQ_CNT_W;

  // ---------------------------------------------------------------------------
  // Lane cycle count
  // ---------------------------------------------------------------------------

  wire [CNT_W-1:0] txr_cycle_next;
  reg  [CNT_W-1:0] txr_cycle_q;
  reg  [CNT_W-1:0] txr_cycle_gray_q;
  reg              txr_lane_up_q;

  assign txr_cycle_next = txr_cycle_q + {{(CNT_W - 1) {1'b0}}, 1'b1};

  always @(posedge tx_lane_clk or negedge tx_lane_rst_n) begin
    if (!tx_lane_rst_n) begin
      txr_cycle_q      <= {CNT_W{1'b0}};
      txr_cycle_gray_q <= {CNT_W{1'b0}};
      txr_lane_up_q    <= 1'b0;
    end else begin
      txr_cycle_q      <= txr_cycle_next;
      txr_cycle_gray_q <= txr_cycle_next ^ (txr_cycle_next >> 1);
      txr_lane_up_q    <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Core side
  // ---------------------------------------------------------------------------

  wire    [CNT_W-1:0] txr_cycle_gray_sync;
  reg     [CNT_W-1:0] txr_cycle_sync_s;
  reg     [CNT_W-1:0] txr_granted_q;
  reg                 txr_req_q;
  integer             bit_index;

  sx_sync #(
      .WIDTH(CNT_W + 1)
  ) u_sync_cycle (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in ({txr_lane_up_q, txr_cycle_gray_q}),
      .sync_out({txr_lane_ready, txr_cycle_gray_sync})
  );

  always @(*) begin
    txr_cycle_sync_s[CNT_W-1] = txr_cycle_gray_sync[CNT_W-1];
    for (bit_index = CNT_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      txr_cycle_sync_s[bit_index] = txr_cycle_sync_s[bit_index+1] ^ txr_cycle_gray_sync[bit_index];
    end
  end

  // One request for every lane cycle counted and not yet granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txr_granted_q <= {CNT_W{1'b0}};
      txr_req_q     <= 1'b0;
    end else begin
      txr_req_q <= (txr_cycle_sync_s != txr_granted_q);
      if (txr_cycle_sync_s != txr_granted_q) begin
        txr_granted_q <= txr_granted_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign tx_req = txr_req_q;

endmodule
