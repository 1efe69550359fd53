// =============================================================================
// sx_lif_cov.sv : line interface cover points of the test plan
// =============================================================================

// =============================================================================
// Receive, transmit and resets
// =============================================================================

module sx_lif_top_cov #(
    parameter SKEW_TOL = 79
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] rx_lane_rst_n,
    input logic        tx_lane_rst_n,
    input logic [ 3:0] lane_locked,
    input logic [ 3:0] lane_slip,
    input logic [ 3:0] lane_inactive,
    input logic        dsk_aligned,
    input logic [ 7:0] map,
    input logic [27:0] skew,
    input logic        dsk_dup,
    input logic        rxm_data_mode,
    input logic        tx_locked,
    input logic        tx_underflow,
    input logic        tx_overflow,
    input logic        ctrl_scr_en,
    input logic        ctrl_descr_en
);

  // Alignment start, with the lane map and skews captured
  logic aligned_q;
  logic start;
  logic skew_at_tol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q <= 1'b0;
    end else begin
      aligned_q <= dsk_aligned;
    end
  end

  assign start = dsk_aligned && !aligned_q;

  always_comb begin
    skew_at_tol = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (int'(skew[8*lane+:7]) >= SKEW_TOL) skew_at_tol = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane order, one class for each logical lane on each physical lane
  // ---------------------------------------------------------------------------

  c_order_p0_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[1:0] == 2'd0);

  c_order_p0_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[1:0] == 2'd1);

  c_order_p0_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[1:0] == 2'd2);

  c_order_p0_l3 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[1:0] == 2'd3);

  c_order_p1_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[3:2] == 2'd0);

  c_order_p1_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[3:2] == 2'd1);

  c_order_p1_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[3:2] == 2'd2);

  c_order_p1_l3 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[3:2] == 2'd3);

  c_order_p2_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[5:4] == 2'd0);

  c_order_p2_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[5:4] == 2'd1);

  c_order_p2_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[5:4] == 2'd2);

  c_order_p2_l3 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[5:4] == 2'd3);

  c_order_p3_l0 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[7:6] == 2'd0);

  c_order_p3_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[7:6] == 2'd1);

  c_order_p3_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[7:6] == 2'd2);

  c_order_p3_l3 :
  cover property (@(posedge clk) disable iff (!rst_n) start && map[7:6] == 2'd3);

  // ---------------------------------------------------------------------------
  // Skew, slips, inactive and duplicate lanes
  // ---------------------------------------------------------------------------

  c_skew_at_tolerance :
  cover property (@(posedge clk) disable iff (!rst_n) start && skew_at_tol);

  c_slip_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) lane_slip[0]);

  c_slip_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) lane_slip[1]);

  c_slip_lane2 :
  cover property (@(posedge clk) disable iff (!rst_n) lane_slip[2]);

  c_slip_lane3 :
  cover property (@(posedge clk) disable iff (!rst_n) lane_slip[3]);

  c_lane_inactive :
  cover property (@(posedge clk) disable iff (!rst_n) |lane_inactive);

  c_dup_lane :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(dsk_dup));

  // ---------------------------------------------------------------------------
  // Transmit FIFO and scrambling
  // ---------------------------------------------------------------------------

  c_tx_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) tx_underflow);

  c_tx_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) tx_overflow);

  c_descr_off_data :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_data_mode && !ctrl_descr_en);

  c_scr_off_locked :
  cover property (@(posedge clk) disable iff (!rst_n) tx_locked && !ctrl_scr_en);

  c_descr_change :
  cover property (@(posedge clk) disable iff (!rst_n) (|lane_locked) && $changed(ctrl_descr_en));

  c_scr_change :
  cover property (@(posedge clk) disable iff (!rst_n) tx_locked && $changed(ctrl_scr_en));

  // ---------------------------------------------------------------------------
  // Each clock domain's reset alone
  // ---------------------------------------------------------------------------

  // A reset counts when it is asserted while every other reset is released,
  // so the staggered releases after a core reset do not count.
  c_rst_core_alone :
  cover property (@(posedge clk) $fell(rst_n) && tx_lane_rst_n && rx_lane_rst_n == 4'b1111);

  c_rst_rx_lane0_alone :
  cover property (@(posedge clk) $fell(rx_lane_rst_n[0]) && rst_n && tx_lane_rst_n &&
                  rx_lane_rst_n == 4'b1110);

  c_rst_rx_lane1_alone :
  cover property (@(posedge clk) $fell(rx_lane_rst_n[1]) && rst_n && tx_lane_rst_n &&
                  rx_lane_rst_n == 4'b1101);

  c_rst_rx_lane2_alone :
  cover property (@(posedge clk) $fell(rx_lane_rst_n[2]) && rst_n && tx_lane_rst_n &&
                  rx_lane_rst_n == 4'b1011);

  c_rst_rx_lane3_alone :
  cover property (@(posedge clk) $fell(rx_lane_rst_n[3]) && rst_n && tx_lane_rst_n &&
                  rx_lane_rst_n == 4'b0111);

  c_rst_tx_lane_alone :
  cover property (@(posedge clk) $fell(tx_lane_rst_n) && rst_n && rx_lane_rst_n == 4'b1111);

endmodule

bind sx_lif_top sx_lif_top_cov u_sx_lif_top_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_lane_rst_n(rx_lane_rst_n),
    .tx_lane_rst_n(tx_lane_rst_n),
    .lane_locked  (lane_locked),
    .lane_slip    (lane_slip),
    .lane_inactive(lane_inactive),
    .dsk_aligned  (dsk_aligned),
    .map          (dsk_map),
    .skew         (dsk_skew),
    .dsk_dup      (dsk_dup),
    .rxm_data_mode(rxm_data_mode),
    .tx_locked    (tx_locked),
    .tx_underflow (tx_underflow),
    .tx_overflow  (tx_overflow),
    .ctrl_scr_en  (ctrl_scr_en),
    .ctrl_descr_en(ctrl_descr_en)
);

// =============================================================================
// Deskew overflow
// =============================================================================

module sx_lif_dsk_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] dsk_state_q,
    input logic       dsk_ovf_now
);

  localparam logic [1:0] StateStart = 2'd1;
  localparam logic [1:0] StateAligned = 2'd2;

  c_dsk_ovf_before_start :
  cover property (@(posedge clk) disable iff (!rst_n) dsk_ovf_now && dsk_state_q == StateStart);

  c_dsk_ovf_after_start :
  cover property (@(posedge clk) disable iff (!rst_n) dsk_ovf_now && dsk_state_q == StateAligned);

endmodule

bind sx_lif_dsk sx_lif_dsk_cov u_sx_lif_dsk_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .dsk_state_q(dsk_state_q),
    .dsk_ovf_now(dsk_ovf_now)
);
