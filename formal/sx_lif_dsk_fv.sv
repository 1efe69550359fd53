// =============================================================================
// sx_lif_dsk_fv.sv : deskew lockstep read and buffer count proof
// =============================================================================

module sx_lif_dsk_fv (
    input logic         clk,
    input logic [  3:0] lane_valid,
    input logic [255:0] lane_data,
    input logic [  3:0] lane_sof,
    input logic [ 31:0] lane_fcnt,
    input logic [  3:0] lane_locked,
    input logic [  7:0] lane_id
);

  `include "sx_lif_params.vh"

  // verilog_format: off
  localparam LANES   = SX_LIF_LANES;
  localparam DEPTH   = SX_LIF_DSK_DEPTH;
  localparam ADDR_W  = SX_LIF_DSK_ADDR_W;
  localparam LEVEL_W = ADDR_W + 1;
  localparam COUNT_W = LEVEL_W + 1;
  localparam [1:0] ST_IDLE    = 2'd0;
  localparam [1:0] ST_ALIGNED = 2'd2;
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  // Reset is low in the first cycle only
  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic         dsk_valid;
  logic [255:0] dsk_data;
  logic         dsk_sof;
  logic [  7:0] dsk_fcnt;
  logic         dsk_aligned;
  logic [  7:0] dsk_map;
  logic [ 27:0] dsk_skew;
  logic         dsk_align_loss;
  logic         dsk_ovf;
  logic         dsk_dup;
  logic         dsk_fc_err;

  sx_lif_dsk u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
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

  // ===========================================================================
  // Internal state
  // ===========================================================================

  logic [              1:0] state;
  logic [        LANES-1:0] in_valid;
  logic [        LANES-1:0] wr_en;
  logic                     rd_en;
  logic [LANES*LEVEL_W-1:0] level;
  logic [ LANES*ADDR_W-1:0] wr_ptr;
  logic [ LANES*ADDR_W-1:0] rd_ptr;

  assign state    = u_dut.dsk_state_q;
  assign in_valid = u_dut.dsk_in_valid_q;
  assign wr_en    = u_dut.dsk_wr_en;
  assign rd_en    = u_dut.dsk_rd_en;
  assign level    = u_dut.dsk_level_q;
  assign wr_ptr   = u_dut.dsk_wr_ptr_q;
  assign rd_ptr   = u_dut.dsk_rd_ptr_q;

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  // Words arrived since the lane's first write, written and read, counted
  // from the last flush. The counts are one bit wider than the
  // level, so a level that wraps shows as a mismatch.
  logic [        LANES-1:0] open_q;
  logic [COUNT_W*LANES-1:0] in_count_q;
  logic [COUNT_W*LANES-1:0] wr_count_q;
  logic [COUNT_W*LANES-1:0] rd_count_q;

  always @(posedge clk) begin : p_count
    integer lane;
    if (!rst_n || u_dut.dsk_flush) begin
      open_q     <= {LANES{1'b0}};
      in_count_q <= {(COUNT_W * LANES) {1'b0}};
      wr_count_q <= {(COUNT_W * LANES) {1'b0}};
      rd_count_q <= {(COUNT_W * LANES) {1'b0}};
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (wr_en[lane]) begin
          open_q[lane] <= 1'b1;
          wr_count_q[lane*COUNT_W+:COUNT_W] <= wr_count_q[lane*COUNT_W+:COUNT_W] + 1'b1;
        end
        if (in_valid[lane] && (open_q[lane] || wr_en[lane])) begin
          in_count_q[lane*COUNT_W+:COUNT_W] <= in_count_q[lane*COUNT_W+:COUNT_W] + 1'b1;
        end
        if (rd_en) begin
          rd_count_q[lane*COUNT_W+:COUNT_W] <= rd_count_q[lane*COUNT_W+:COUNT_W] + 1'b1;
        end
      end
    end
  end

  // Aligned in the previous cycle with a valid word that was not written
  logic dropped_q;

  always @(posedge clk) begin
    dropped_q <= rst_n && state == ST_ALIGNED && |(in_valid & ~wr_en);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [COUNT_W-1:0] in_count   [LANES];
  logic [COUNT_W-1:0] wr_count   [LANES];
  logic [COUNT_W-1:0] rd_count   [LANES];
  logic [LEVEL_W-1:0] lane_level [LANES];
  logic [ ADDR_W-1:0] lane_wr_ptr[LANES];
  logic [ ADDR_W-1:0] lane_rd_ptr[LANES];

  for (genvar g = 0; g < LANES; g = g + 1) begin : g_lane
    assign in_count[g]    = in_count_q[g*COUNT_W+:COUNT_W];
    assign wr_count[g]    = wr_count_q[g*COUNT_W+:COUNT_W];
    assign rd_count[g]    = rd_count_q[g*COUNT_W+:COUNT_W];
    assign lane_level[g]  = level[g*LEVEL_W+:LEVEL_W];
    assign lane_wr_ptr[g] = wr_ptr[g*ADDR_W+:ADDR_W];
    assign lane_rd_ptr[g] = rd_ptr[g*ADDR_W+:ADDR_W];

    always @* begin
      if (rst_n) begin
        // Lockstep read only when every buffer holds a word
        if (rd_en) begin
          a_read_holds : assert (lane_level[g] != 0 && state != ST_IDLE);
        end

        // No write into a full buffer
        if (wr_en[g]) begin
          a_write_room : assert (lane_level[g] < DEPTH);
        end

        // Reads stay in lockstep and the level is written less read
        a_read_lockstep : assert (rd_count[g] == rd_count[0]);
        if (state != ST_IDLE) begin
          a_level_count : assert ({1'b0, lane_level[g]} == wr_count[g] - rd_count[g]);
        end

        // Every word after the first written one is written
        a_all_written : assert (in_count[g] == wr_count[g]);

        // Invariants for the induction
        if (state == ST_ALIGNED) begin
          a_aligned_open : assert (open_q[g]);
        end
        a_level_max : assert (lane_level[g] <= DEPTH);
        a_ptr_level : assert (lane_wr_ptr[g] - lane_rd_ptr[g] == lane_level[g][ADDR_W-1:0]);
        if (state == ST_IDLE) begin
          a_idle_empty :
          assert (lane_level[g] == 0 && wr_count[g] == 0 && rd_count[g] == 0 &&
                  in_count[g] == 0 && !open_q[g]);
        end
        a_open : assert (open_q[g] == u_dut.dsk_open_q[g]);
        if (!open_q[g]) begin
          a_closed_empty : assert (wr_count[g] == 0 && in_count[g] == 0 && lane_level[g] == 0);
        end
      end
    end
  end

  // A valid word left unwritten while aligned ends the alignment
  always @* begin
    if (rst_n && dropped_q) begin
      a_drop_loses : assert (state == ST_IDLE);
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      c_aligned_read : cover (state == ST_ALIGNED && rd_en && lane_level[1] != lane_level[0]);
      c_loss : cover (dsk_align_loss);
    end
  end

endmodule
