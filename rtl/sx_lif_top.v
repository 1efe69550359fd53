// =============================================================================
// sx_lif_top.v : four-lane line interface top
// =============================================================================

module sx_lif_top (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  3:0] rx_lane_clk,
    input  wire [  3:0] rx_lane_rst_n,
    input  wire [255:0] rx_lane_data,
    output wire [255:0] rx_data,
    output wire         rx_valid,
    output wire         rx_sof,
    input  wire [255:0] tx_data,
    input  wire         tx_valid,
    output wire         tx_req,
    input  wire         tx_lane_clk,
    input  wire         tx_lane_rst_n,
    output wire [255:0] tx_lane_data,
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 11:0] paddr,
    input  wire [ 31:0] pwdata,
    output wire [ 31:0] prdata,
    output wire         pready,
    output wire         pslverr
);

  `include "sx_lif_params.vh"

  localparam LANES = SX_LIF_LANES;
  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam FCNT_W = SX_LIF_FCNT_W;
  localparam IDX_W = SX_LIF_LANE_IDX_W;
  localparam SKEW_W = SX_LIF_SKEW_W;

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // The lane side of each FIFO takes its own reset or the core reset. The
  // core side takes the lane reset as a level through sx_sync, reset by
  // rst_n, so it asserts and releases on clk edges. The flops it resets feed
  // logic that stays out of reset.
  wire             core_rst_n;
  wire [LANES-1:0] rxl_arst_n;
  wire [LANES-1:0] rxl_lane_rst_n;
  wire [LANES-1:0] rxl_core_rst_n;
  wire             txl_arst_n;
  wire             txl_lane_rst_n;
  wire             txl_core_rst_n;

  sx_rst_sync u_rst_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(core_rst_n)
  );

  assign txl_arst_n = rst_n & tx_lane_rst_n;

  sx_rst_sync u_rst_txl_lane (
      .clk       (tx_lane_clk),
      .rst_n     (txl_arst_n),
      .rst_sync_n(txl_lane_rst_n)
  );

  sx_sync #(
      .WIDTH(1)
  ) u_sync_txl_core (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (tx_lane_rst_n),
      .sync_out(txl_core_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Control and status
  // ---------------------------------------------------------------------------

  wire                    ctrl_scr_en;
  wire                    ctrl_descr_en;

  wire [       LANES-1:0] rxq_valid;
  wire [LANES*LANE_W-1:0] rxq_data;
  wire [       LANES-1:0] rxq_ovf;

  wire [       LANES-1:0] lane_valid;
  wire [LANES*LANE_W-1:0] lane_data;
  wire [       LANES-1:0] lane_sof;
  wire [LANES*FCNT_W-1:0] lane_fcnt;
  wire [       LANES-1:0] lane_locked;
  wire [ LANES*IDX_W-1:0] lane_id;
  wire [       LANES-1:0] lane_active;
  wire [       LANES-1:0] lane_loss;
  wire [       LANES-1:0] lane_slip;
  wire [       LANES-1:0] lane_bad_marker;
  wire [       LANES-1:0] lane_inactive;

  wire                    dsk_valid;
  wire [LANES*LANE_W-1:0] dsk_data;
  wire                    dsk_sof;
  wire [      FCNT_W-1:0] dsk_fcnt;
  wire                    dsk_aligned;
  wire [ LANES*IDX_W-1:0] dsk_map;
  wire [LANES*SKEW_W-1:0] dsk_skew;
  wire                    dsk_align_loss;
  wire                    dsk_ovf;
  wire                    dsk_dup;
  wire                    dsk_fc_err;

  wire                    rxm_data_mode;

  wire                    tx_locked;
  wire                    tx_running;
  wire                    tx_lock_loss;
  wire                    tx_underflow;
  wire                    tx_overflow;

  // ---------------------------------------------------------------------------
  // Receive lanes
  // ---------------------------------------------------------------------------

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      assign rxl_arst_n[lane] = rst_n & rx_lane_rst_n[lane];

      sx_rst_sync u_rst_lane (
          .clk       (rx_lane_clk[lane]),
          .rst_n     (rxl_arst_n[lane]),
          .rst_sync_n(rxl_lane_rst_n[lane])
      );

      sx_sync #(
          .WIDTH(1)
      ) u_sync_core_side (
          .clk     (clk),
          .rst_n   (rst_n),
          .sync_in (rx_lane_rst_n[lane]),
          .sync_out(rxl_core_rst_n[lane])
      );

      sx_lif_rxq u_rxq (
          .rxq_lane_clk  (rx_lane_clk[lane]),
          .rxq_lane_rst_n(rxl_lane_rst_n[lane]),
          .rxq_lane_data (rx_lane_data[lane*LANE_W+:LANE_W]),
          .clk           (clk),
          .rst_n         (rxl_core_rst_n[lane]),
          .rxq_valid     (rxq_valid[lane]),
          .rxq_data      (rxq_data[lane*LANE_W+:LANE_W]),
          .rxq_ovf       (rxq_ovf[lane])
      );

      sx_lif_lane u_lane (
          .clk            (clk),
          .rst_n          (rxl_core_rst_n[lane]),
          .rxq_valid      (rxq_valid[lane]),
          .rxq_data       (rxq_data[lane*LANE_W+:LANE_W]),
          .rxq_ovf        (rxq_ovf[lane]),
          .ctrl_descr_en  (ctrl_descr_en),
          .lane_valid     (lane_valid[lane]),
          .lane_data      (lane_data[lane*LANE_W+:LANE_W]),
          .lane_sof       (lane_sof[lane]),
          .lane_fcnt      (lane_fcnt[lane*FCNT_W+:FCNT_W]),
          .lane_locked    (lane_locked[lane]),
          .lane_id        (lane_id[lane*IDX_W+:IDX_W]),
          .lane_active    (lane_active[lane]),
          .lane_loss      (lane_loss[lane]),
          .lane_slip      (lane_slip[lane]),
          .lane_bad_marker(lane_bad_marker[lane]),
          .lane_inactive  (lane_inactive[lane])
      );

    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Deskew and recombination
  // ---------------------------------------------------------------------------

  sx_lif_dsk u_dsk (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .lane_valid    (lane_valid),
      .lane_data     (lane_data),
      .lane_sof      (lane_sof),
      .lane_fcnt     (lane_fcnt),
      .lane_locked   (lane_locked),
      .lane_id       (lane_id),
      .dsk_valid     (dsk_valid),
      .dsk_data      (dsk_data),
      .dsk_sof       (dsk_sof),
      .dsk_fcnt      (dsk_fcnt),
      .dsk_aligned   (dsk_aligned),
      .dsk_map       (dsk_map),
      .dsk_skew      (dsk_skew),
      .dsk_align_loss(dsk_align_loss),
      .dsk_ovf       (dsk_ovf),
      .dsk_dup       (dsk_dup),
      .dsk_fc_err    (dsk_fc_err)
  );

  sx_lif_rxm u_rxm (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .dsk_valid    (dsk_valid),
      .dsk_data     (dsk_data),
      .dsk_sof      (dsk_sof),
      .dsk_fcnt     (dsk_fcnt),
      .dsk_aligned  (dsk_aligned),
      .dsk_map      (dsk_map),
      .ctrl_descr_en(ctrl_descr_en),
      .rx_data      (rx_data),
      .rx_valid     (rx_valid),
      .rx_sof       (rx_sof),
      .rxm_data_mode(rxm_data_mode)
  );

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  sx_lif_tx u_tx (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .txq_core_rst_n(txl_core_rst_n),
      .tx_data       (tx_data),
      .tx_valid      (tx_valid),
      .tx_req        (tx_req),
      .ctrl_scr_en   (ctrl_scr_en),
      .tx_lane_clk   (tx_lane_clk),
      .tx_lane_rst_n (txl_lane_rst_n),
      .tx_lane_data  (tx_lane_data),
      .tx_locked     (tx_locked),
      .tx_running    (tx_running),
      .tx_lock_loss  (tx_lock_loss),
      .tx_underflow  (tx_underflow),
      .tx_overflow   (tx_overflow)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  sx_lif_csr u_csr (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .ctrl_scr_en    (ctrl_scr_en),
      .ctrl_descr_en  (ctrl_descr_en),
      .lane_locked    (lane_locked),
      .lane_active    (lane_active),
      .lane_id        (lane_id),
      .lane_loss      (lane_loss),
      .lane_slip      (lane_slip),
      .lane_bad_marker(lane_bad_marker),
      .lane_inactive  (lane_inactive),
      .rxq_ovf        (rxq_ovf),
      .dsk_aligned    (dsk_aligned),
      .dsk_skew       (dsk_skew),
      .dsk_align_loss (dsk_align_loss),
      .dsk_ovf        (dsk_ovf),
      .dsk_dup        (dsk_dup),
      .dsk_fc_err     (dsk_fc_err),
      .rxm_data_mode  (rxm_data_mode),
      .tx_locked      (tx_locked),
      .tx_running     (tx_running),
      .tx_lock_loss   (tx_lock_loss),
      .tx_underflow   (tx_underflow),
      .tx_overflow    (tx_overflow)
  );

endmodule
