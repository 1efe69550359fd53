// =============================================================================
// sx_lif_tx_req_chk.sv : one request in time for every lane cycle
// =============================================================================

module sx_lif_tx_req_chk #(
    parameter int LATENCY_MIN = 3,
    parameter int LATENCY_MAX = 5
) (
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

  // ---------------------------------------------------------------------------
  // Request latency
  // ---------------------------------------------------------------------------

  // The lane count is sampled on clk, so a lane cycle enters the history at
  // the first clk edge after the lane edge that counts it. Entry n holds the
  // count sampled n + 1 edges before the current one, and a request raised
  // on the n-th edge after the lane edge is counted here one edge later.
  longint unsigned                    seen_q       [LATENCY_MAX];
  logic            [LATENCY_MAX-1:0]  seen_valid_q;
  longint unsigned                    requests_now;

  assign requests_now = requests_q + longint'(tx_req);

  always_ff @(posedge clk or negedge rst_n or negedge tx_lane_rst_n) begin
    if (!rst_n || !tx_lane_rst_n) begin
      seen_valid_q <= '0;
      for (int index = 0; index < LATENCY_MAX; index++) seen_q[index] <= 0;
    end else begin
      seen_valid_q <= {seen_valid_q[LATENCY_MAX-2:0], 1'b1};
      seen_q[0]    <= cycles_q;
      for (int index = 1; index < LATENCY_MAX; index++) seen_q[index] <= seen_q[index-1];
    end
  end

  a_req_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_lane_rst_n)
    seen_valid_q[LATENCY_MAX-1] |-> requests_now >= seen_q[LATENCY_MAX-1])
  else
    $error(
        "a_req_in_time: %0d requests for %0d lane cycles counted %0d clk edges ago",
        requests_now,
        seen_q[LATENCY_MAX-1],
        LATENCY_MAX
    );

  a_req_not_early :
  assert property (@(posedge clk) disable iff (!rst_n || !tx_lane_rst_n)
    seen_valid_q[LATENCY_MIN-1] |-> requests_now <= seen_q[LATENCY_MIN-1])
  else
    $error(
        "a_req_not_early: %0d requests for %0d lane cycles counted %0d clk edges ago",
        requests_now,
        seen_q[LATENCY_MIN-1],
        LATENCY_MIN
    );

endmodule

bind sx_lif_tx_req sx_lif_tx_req_chk u_sx_lif_tx_req_chk (
    .tx_lane_clk  (tx_lane_clk),
    .tx_lane_rst_n(tx_lane_rst_n),
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_req       (tx_req)
);
