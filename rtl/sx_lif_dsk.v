// =============================================================================
// sx_lif_dsk.v : lane deskew buffers and lockstep read
// =============================================================================

module sx_lif_dsk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  3:0] lane_valid,
    input  wire [255:0] lane_data,
    input  wire [  3:0] lane_sof,
    input  wire [ 31:0] lane_fcnt,
    input  wire [  3:0] lane_locked,
    input  wire [  7:0] lane_id,
    output wire         dsk_valid,
    output wire [255:0] dsk_data,
    output wire         dsk_sof,
    output wire [  7:0] dsk_fcnt,
    output wire         dsk_aligned,
    output wire [  7:0] dsk_map,
    output wire [ 27:0] dsk_skew,
    output wire         dsk_align_loss,
    output wire         dsk_ovf,
    output wire         dsk_dup,
    output wire         dsk_fc_err
);

  `include "sx_lif_params.vh"

  localparam LANES = SX_LIF_LANES;
  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam FCNT_W = SX_LIF_FCNT_W;
  localparam IDX_W = SX_LIF_LANE_IDX_W;
  localparam SKEW_W = SX_LIF_SKEW_W;
  localparam DEPTH = SX_LIF_DSK_DEPTH;
  localparam ADDR_W = SX_LIF_DSK_ADDR_W;
  localparam LEVEL_W = ADDR_W + 1;

  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH;
  localparam [FCNT_W-1:0] FCNT_ONE = 1;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_START = 2'd1;
  localparam [STATE_W-1:0] ST_ALIGNED = 2'd2;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  reg [       LANES-1:0] dsk_in_valid_q;
  reg [LANES*LANE_W-1:0] dsk_in_data_q;
  reg [       LANES-1:0] dsk_in_sof_q;
  reg [LANES*FCNT_W-1:0] dsk_in_fcnt_q;
  reg [       LANES-1:0] dsk_locked_q;
  reg [ LANES*IDX_W-1:0] dsk_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_in_valid_q <= {LANES{1'b0}};
      dsk_in_sof_q   <= {LANES{1'b0}};
      dsk_in_fcnt_q  <= {(LANES * FCNT_W) {1'b0}};
      dsk_locked_q   <= {LANES{1'b0}};
      dsk_id_q       <= {(LANES * IDX_W) {1'b0}};
    end else begin
      dsk_in_valid_q <= lane_valid;
      dsk_in_sof_q   <= lane_sof & lane_valid;
      dsk_in_fcnt_q  <= lane_fcnt;
      dsk_locked_q   <= lane_locked;
      dsk_id_q       <= lane_id;
    end
  end

  // Data needs no reset, it is written only with its valid
  always @(posedge clk) begin
    dsk_in_data_q <= lane_data;
  end

  // ---------------------------------------------------------------------------
  // Frame records and duplicate lanes
  // ---------------------------------------------------------------------------

  // The last frame count each lane has begun. A frame start in the cycle of
  // the choice is taken through the bypass, so that F is above it and its
  // word is dropped.
  reg [LANES*FCNT_W-1:0] dsk_rec_fcnt_q;
  reg [       LANES-1:0] dsk_rec_seen_q;
  reg [LANES*FCNT_W-1:0] dsk_rec_fcnt;
  reg [       LANES-1:0] dsk_rec_seen;

  always @* begin : p_rec
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dsk_rec_fcnt[lane*FCNT_W+:FCNT_W] = dsk_in_sof_q[lane] ?
          dsk_in_fcnt_q[lane*FCNT_W+:FCNT_W] : dsk_rec_fcnt_q[lane*FCNT_W+:FCNT_W];
      dsk_rec_seen[lane] = dsk_in_sof_q[lane] || dsk_rec_seen_q[lane];
    end
  end

  // A record counts only while its lane stays locked, apart from a frame
  // start one cycle ahead of the lock, which is kept.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_rec_fcnt_q <= {(LANES * FCNT_W) {1'b0}};
      dsk_rec_seen_q <= {LANES{1'b0}};
    end else begin
      dsk_rec_fcnt_q <= dsk_rec_fcnt;
      dsk_rec_seen_q <= dsk_in_sof_q | (dsk_rec_seen_q & dsk_locked_q);
    end
  end

  reg dsk_dup_now;
  reg dsk_dup_q;

  always @* begin : p_dup
    integer other;
    integer lane;
    dsk_dup_now = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (other = lane + 1; other < LANES; other = other + 1) begin
        if (dsk_locked_q[lane] && dsk_locked_q[other] &&
            (dsk_id_q[lane*IDX_W+:IDX_W] == dsk_id_q[other*IDX_W+:IDX_W])) begin
          dsk_dup_now = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_dup_q <= 1'b0;
    end else begin
      dsk_dup_q <= dsk_dup_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Start frame
  // ---------------------------------------------------------------------------

  // Lanes differ by at most one frame, so every record is r0 - 1, r0 or
  // r0 + 1 of lane 0, and the highest is r0 + 1 when any lane holds it.
  wire [FCNT_W-1:0] dsk_rec_first;
  wire [FCNT_W-1:0] dsk_rec_next;
  reg               dsk_rec_ahead;
  wire [FCNT_W-1:0] dsk_start_fcnt;

  assign dsk_rec_first = dsk_rec_fcnt[0+:FCNT_W];
  assign dsk_rec_next  = dsk_rec_first + FCNT_ONE;

  always @* begin : p_ahead
    integer lane;
    dsk_rec_ahead = 1'b0;
    for (lane = 1; lane < LANES; lane = lane + 1) begin
      if (dsk_rec_fcnt[lane*FCNT_W+:FCNT_W] == dsk_rec_next) begin
        dsk_rec_ahead = 1'b1;
      end
    end
  end

  assign dsk_start_fcnt = dsk_rec_ahead ? dsk_rec_next + FCNT_ONE : dsk_rec_next;

  // ---------------------------------------------------------------------------
  // Buffer control
  // ---------------------------------------------------------------------------

  reg  [      STATE_W-1:0] dsk_state_q;
  reg  [       FCNT_W-1:0] dsk_start_fcnt_q;
  reg  [        LANES-1:0] dsk_open_q;
  reg  [ LANES*ADDR_W-1:0] dsk_wr_ptr_q;
  reg  [ LANES*ADDR_W-1:0] dsk_rd_ptr_q;
  reg  [LANES*LEVEL_W-1:0] dsk_level_q;
  reg  [        LANES-1:0] dsk_sof_pend_q;
  reg  [ LANES*ADDR_W-1:0] dsk_sof_addr_q;
  reg  [ LANES*FCNT_W-1:0] dsk_sof_fcnt_q;

  wire                     dsk_active;
  wire                     dsk_start_go;
  reg  [        LANES-1:0] dsk_wr_req;
  reg  [        LANES-1:0] dsk_wr_en;
  reg  [        LANES-1:0] dsk_full;
  reg  [        LANES-1:0] dsk_nonempty;
  reg  [        LANES-1:0] dsk_rd_sof;
  reg                      dsk_fcnt_same;
  wire                     dsk_rd_en;
  wire                     dsk_ovf_now;
  wire                     dsk_unlock_now;
  wire                     dsk_fc_err_now;
  wire                     dsk_loss_now;
  wire                     dsk_first_read;

  assign dsk_active = (dsk_state_q != ST_IDLE);
  assign dsk_start_go = (dsk_state_q == ST_IDLE) && (&dsk_locked_q) && !dsk_dup_now &&
      (&dsk_rec_seen);

  always @* begin : p_lane_ctl
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dsk_wr_req[lane] = dsk_active && dsk_in_valid_q[lane] && (dsk_open_q[lane] ||
          (dsk_in_sof_q[lane] && (dsk_in_fcnt_q[lane*FCNT_W+:FCNT_W] == dsk_start_fcnt_q)));
      dsk_full[lane] = (dsk_level_q[lane*LEVEL_W+:LEVEL_W] == LEVEL_FULL);
      dsk_wr_en[lane] = dsk_wr_req[lane] && !dsk_full[lane];
      dsk_nonempty[lane] = (dsk_level_q[lane*LEVEL_W+:LEVEL_W] != {LEVEL_W{1'b0}});
      dsk_rd_sof[lane] = dsk_sof_pend_q[lane] &&
          (dsk_sof_addr_q[lane*ADDR_W+:ADDR_W] == dsk_rd_ptr_q[lane*ADDR_W+:ADDR_W]);
    end
    dsk_fcnt_same = 1'b1;
    for (lane = 1; lane < LANES; lane = lane + 1) begin
      if (dsk_sof_fcnt_q[lane*FCNT_W+:FCNT_W] != dsk_sof_fcnt_q[0+:FCNT_W]) begin
        dsk_fcnt_same = 1'b0;
      end
    end
  end

  // Every buffer begins with the word of frame F, so the first read must be
  // a frame start on all four lanes.
  assign dsk_rd_en = dsk_active && (&dsk_nonempty);
  assign dsk_first_read = dsk_rd_en && (dsk_state_q == ST_START);
  assign dsk_fc_err_now = dsk_rd_en && ((|dsk_rd_sof) || dsk_first_read) &&
      !((&dsk_rd_sof) && dsk_fcnt_same);
  assign dsk_ovf_now = |(dsk_wr_req & dsk_full);
  assign dsk_unlock_now = dsk_active && !(&dsk_locked_q);
  assign dsk_loss_now = dsk_ovf_now || dsk_unlock_now || dsk_fc_err_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_state_q      <= ST_IDLE;
      dsk_start_fcnt_q <= {FCNT_W{1'b0}};
    end else begin
      case (dsk_state_q)
        ST_IDLE: begin
          if (dsk_start_go) begin
            dsk_state_q      <= ST_START;
            dsk_start_fcnt_q <= dsk_start_fcnt;
          end
        end
        ST_START: begin
          if (dsk_loss_now) begin
            dsk_state_q <= ST_IDLE;
          end else if (dsk_rd_en) begin
            dsk_state_q <= ST_ALIGNED;
          end
        end
        ST_ALIGNED: begin
          if (dsk_loss_now) begin
            dsk_state_q <= ST_IDLE;
          end
        end
        default: begin
          dsk_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Per-lane pointers, levels and the one frame start a buffer can hold
  wire dsk_flush;

  assign dsk_flush = !dsk_active || dsk_loss_now;

  genvar buf_lane;
  generate
    for (buf_lane = 0; buf_lane < LANES; buf_lane = buf_lane + 1) begin : g_ptr

      localparam ALSB = buf_lane * ADDR_W;
      localparam LLSB = buf_lane * LEVEL_W;
      localparam FLSB = buf_lane * FCNT_W;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dsk_open_q[buf_lane]       <= 1'b0;
          dsk_wr_ptr_q[ALSB+:ADDR_W] <= {ADDR_W{1'b0}};
          dsk_rd_ptr_q[ALSB+:ADDR_W] <= {ADDR_W{1'b0}};
          dsk_level_q[LLSB+:LEVEL_W] <= {LEVEL_W{1'b0}};
          dsk_sof_pend_q[buf_lane]   <= 1'b0;
        end else if (dsk_flush) begin
          dsk_open_q[buf_lane]       <= 1'b0;
          dsk_wr_ptr_q[ALSB+:ADDR_W] <= {ADDR_W{1'b0}};
          dsk_rd_ptr_q[ALSB+:ADDR_W] <= {ADDR_W{1'b0}};
          dsk_level_q[LLSB+:LEVEL_W] <= {LEVEL_W{1'b0}};
          dsk_sof_pend_q[buf_lane]   <= 1'b0;
        end else begin
          if (dsk_wr_en[buf_lane]) begin
            dsk_open_q[buf_lane]       <= 1'b1;
            dsk_wr_ptr_q[ALSB+:ADDR_W] <= dsk_wr_ptr_q[ALSB+:ADDR_W] + 1'b1;
          end
          if (dsk_rd_en) begin
            dsk_rd_ptr_q[ALSB+:ADDR_W] <= dsk_rd_ptr_q[ALSB+:ADDR_W] + 1'b1;
          end
          if (dsk_wr_en[buf_lane] && !dsk_rd_en) begin
            dsk_level_q[LLSB+:LEVEL_W] <= dsk_level_q[LLSB+:LEVEL_W] + 1'b1;
          end else if (!dsk_wr_en[buf_lane] && dsk_rd_en) begin
            dsk_level_q[LLSB+:LEVEL_W] <= dsk_level_q[LLSB+:LEVEL_W] - 1'b1;
          end
          if (dsk_wr_en[buf_lane] && dsk_in_sof_q[buf_lane]) begin
            dsk_sof_pend_q[buf_lane] <= 1'b1;
          end else if (dsk_rd_en && dsk_rd_sof[buf_lane]) begin
            dsk_sof_pend_q[buf_lane] <= 1'b0;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dsk_sof_addr_q[ALSB+:ADDR_W] <= {ADDR_W{1'b0}};
          dsk_sof_fcnt_q[FLSB+:FCNT_W] <= {FCNT_W{1'b0}};
        end else if (dsk_wr_en[buf_lane] && dsk_in_sof_q[buf_lane]) begin
          dsk_sof_addr_q[ALSB+:ADDR_W] <= dsk_wr_ptr_q[ALSB+:ADDR_W];
          dsk_sof_fcnt_q[FLSB+:FCNT_W] <= dsk_in_fcnt_q[FLSB+:FCNT_W];
        end
      end

    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------

  generate
    for (buf_lane = 0; buf_lane < LANES; buf_lane = buf_lane + 1) begin : g_buf
      sx_ram_2p #(
          .DEPTH (DEPTH),
          .WIDTH (LANE_W),
          .ADDR_W(ADDR_W)
      ) u_buf (
          .clk        (clk),
          .ram_wr_en  (dsk_wr_en[buf_lane]),
          .ram_wr_addr(dsk_wr_ptr_q[buf_lane*ADDR_W+:ADDR_W]),
          .ram_wr_data(dsk_in_data_q[buf_lane*LANE_W+:LANE_W]),
          .ram_rd_en  (dsk_rd_en),
          .ram_rd_addr(dsk_rd_ptr_q[buf_lane*ADDR_W+:ADDR_W]),
          .ram_rd_data(dsk_data[buf_lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Skew, lane map and outputs
  // ---------------------------------------------------------------------------

  reg [     LEVEL_W-1:0] dsk_level_min;
  reg [LANES*SKEW_W-1:0] dsk_skew_now;
  reg [LANES*SKEW_W-1:0] dsk_skew_q;
  reg [ LANES*IDX_W-1:0] dsk_map_q;

  always @* begin : p_skew
    integer lane;
    dsk_level_min = dsk_level_q[0+:LEVEL_W];
    for (lane = 1; lane < LANES; lane = lane + 1) begin
      if (dsk_level_q[lane*LEVEL_W+:LEVEL_W] < dsk_level_min) begin
        dsk_level_min = dsk_level_q[lane*LEVEL_W+:LEVEL_W];
      end
    end
    // Every level is 1 to 128 at a read, so the difference fits in seven bits
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dsk_skew_now[lane*SKEW_W+:SKEW_W] = dsk_level_q[lane*LEVEL_W+:SKEW_W] -
          dsk_level_min[SKEW_W-1:0];
    end
  end

  reg dsk_valid_q;
  reg dsk_sof_q;
  reg [FCNT_W-1:0] dsk_fcnt_q;
  reg dsk_align_loss_q;
  reg dsk_ovf_q;
  reg dsk_fc_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsk_skew_q       <= {(LANES * SKEW_W) {1'b0}};
      dsk_map_q        <= {(LANES * IDX_W) {1'b0}};
      dsk_valid_q      <= 1'b0;
      dsk_sof_q        <= 1'b0;
      dsk_fcnt_q       <= {FCNT_W{1'b0}};
      dsk_align_loss_q <= 1'b0;
      dsk_ovf_q        <= 1'b0;
      dsk_fc_err_q     <= 1'b0;
    end else begin
      if (dsk_first_read && !dsk_loss_now) begin
        dsk_skew_q <= dsk_skew_now;
      end
      if (dsk_start_go) begin
        dsk_map_q <= dsk_id_q;
      end
      if (dsk_rd_en && (&dsk_rd_sof)) begin
        dsk_fcnt_q <= dsk_sof_fcnt_q[0+:FCNT_W];
      end
      dsk_valid_q      <= dsk_rd_en && !dsk_loss_now;
      dsk_sof_q        <= dsk_rd_en && !dsk_loss_now && (&dsk_rd_sof);
      dsk_align_loss_q <= (dsk_state_q == ST_ALIGNED) && dsk_loss_now;
      dsk_ovf_q        <= dsk_ovf_now;
      dsk_fc_err_q     <= dsk_fc_err_now;
    end
  end

  assign dsk_valid      = dsk_valid_q;
  assign dsk_sof        = dsk_sof_q;
  assign dsk_fcnt       = dsk_fcnt_q;
  assign dsk_aligned    = (dsk_state_q == ST_ALIGNED);
  assign dsk_map        = dsk_map_q;
  assign dsk_skew       = dsk_skew_q;
  assign dsk_align_loss = dsk_align_loss_q;
  assign dsk_ovf        = dsk_ovf_q;
  assign dsk_dup        = dsk_dup_q;
  assign dsk_fc_err     = dsk_fc_err_q;

endmodule
