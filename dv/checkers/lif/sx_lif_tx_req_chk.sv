// =============================================================================
// sx_lif_tx_req_chk.sv : one request for every transmit lane cycle
// =============================================================================

module sx_lif_tx_req_chk (
    input logic tx_lane_clk,
    input logic tx_lane_rst_n,
    input logic clk,
    input logic rst_n,
    input logic tx_req
);

  // ---------------------------------------------------------------------------
  // Lane cycles and requests
  // ---------------------------------------------------------------------------

  // Lane cycles are counted from the lane side reset and requests from the
  // core side reset. A lane reset is held until the core side is in reset,
  // so no request of an earlier run is counted against a new lane cycle.
  longint unsigned cycles_q;
  longint unsigned requests_q;

  always_ff @(posedge tx_lane_clk or negedge tx_lane_rst_n) begin
    if (!tx_lane_rst_n) begin
      cycles_q <= 0;
    end else begin
      cycles_q <= cycles_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests_q <= 0;
    end else if (tx_req) begin
      requests_q <= requests_q + 1;
    end
  end

  a_req_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_lane_rst_n) requests_q <= cycles_q)
  else $error("a_req_not_ahead: %0d requests for %0d lane cycles", requests_q, cycles_q);

endmodule

bind sx_lif_tx_req sx_lif_tx_req_chk u_sx_lif_tx_req_chk (
    .tx_lane_clk  (tx_lane_clk),
    .tx_lane_rst_n(tx_lane_rst_n),
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_req       (tx_req)
);
