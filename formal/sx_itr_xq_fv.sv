// =============================================================================
// sx_itr_xq_fv.sv : cross-update FIFO order and occupancy proof
// =============================================================================

module sx_itr_xq_fv #(
    parameter DEC_ENGINES = 4,
    parameter LANES       = 12,
    parameter WIDTH       = 3
) (
    input logic                   clk,
    input logic [      LANES-1:0] xq_push,
    input logic [    LANES*5-1:0] xq_push_rank,
    input logic [LANES*WIDTH-1:0] xq_push_data,
    input logic [      WIDTH-1:0] track_a,
    input logic [      WIDTH-1:0] track_b
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // Depth and write slots of the engine count, as sx_itr takes them
  // verilog_format: off
  localparam ENG_INDEX = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam DEPTH     = {24'd0, SX_XQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  localparam PUSH_MAX  = {24'd0, SX_XQ_PUSH_TABLE[8*ENG_INDEX+:8]};
  localparam COUNT_MAX = (2 * PUSH_MAX - 1 <= DEPTH - 2) ? DEPTH - 2 : DEPTH - 1;
  localparam RANK_W    = 5;
  localparam COUNT_W   = 5;
  localparam AHEAD_W   = 6;
  localparam [1:0] TR_IDLE   = 2'd0;
  localparam [1:0] TR_QUEUED = 2'd1;
  localparam [1:0] TR_POPPED = 2'd2;
  // verilog_format: on

  // Fewer lanes than slots would leave slot patterns out of the proof
  generate
    if (LANES < PUSH_MAX && LANES != 3 * DEC_ENGINES) begin : g_lanes_short
      $error("sx_itr_xq_fv: %0d lanes for %0d write slots", LANES, PUSH_MAX);
    end
  endgenerate

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  // Reset is low in the first cycle only
  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic [COUNT_W-1:0] xq_count;
  logic               xq_pop_valid;
  logic [  WIDTH-1:0] xq_pop_data;

  sx_itr_xq #(
      .LANES   (LANES),
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .PUSH_MAX(PUSH_MAX)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .xq_push     (xq_push),
      .xq_push_rank(xq_push_rank),
      .xq_push_data(xq_push_data),
      .xq_count    (xq_count),
      .xq_pop_valid(xq_pop_valid),
      .xq_pop_data (xq_pop_data)
  );

  // ===========================================================================
  // Tracked entries
  // ===========================================================================

  // Two symbolic values, each followed by its own copy of the FIFO contract.
  // The contract assumes legal pushes and proves the count bounds and the
  // turn of its tracked entry.
  logic [WIDTH-1:0] track_a_q;
  logic [WIDTH-1:0] track_b_q;

  always @(posedge clk) begin
    track_a_q <= track_a;
    track_b_q <= track_b;
  end

  always @* begin
    assume (track_a != track_b);
  end

  sx_itr_xq_contract #(
      .LANES    (LANES),
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .PUSH_MAX (PUSH_MAX),
      .GUARANTEE(1)
  ) u_track_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .xq_push     (xq_push),
      .xq_push_rank(xq_push_rank),
      .xq_push_data(xq_push_data),
      .xq_count    (xq_count),
      .xq_pop_valid(xq_pop_valid),
      .xq_pop_data (xq_pop_data),
      .track       (track_a)
  );

  sx_itr_xq_contract #(
      .LANES    (LANES),
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .PUSH_MAX (PUSH_MAX),
      .GUARANTEE(1)
  ) u_track_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .xq_push     (xq_push),
      .xq_push_rank(xq_push_rank),
      .xq_push_data(xq_push_data),
      .xq_count    (xq_count),
      .xq_pop_valid(xq_pop_valid),
      .xq_pop_data (xq_pop_data),
      .track       (track_b)
  );

  logic [        1:0] state_a_q;
  logic [        1:0] state_b_q;
  logic [AHEAD_W-1:0] ahead_a_q;
  logic [AHEAD_W-1:0] ahead_b_q;
  logic               push_a;
  logic               push_b;
  logic [ RANK_W-1:0] rank_a;
  logic [ RANK_W-1:0] rank_b;
  logic               b_after_a_q;

  assign state_a_q = u_track_a.state_q;
  assign state_b_q = u_track_b.state_q;
  assign ahead_a_q = u_track_a.ahead_q;
  assign ahead_b_q = u_track_b.ahead_q;
  assign push_a    = u_track_a.push_track;
  assign push_b    = u_track_b.push_track;
  assign rank_a    = u_track_a.rank_track;
  assign rank_b    = u_track_b.rank_track;

  // Set when b is pushed after a, or behind it in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      b_after_a_q <= 1'b0;
    end else if (push_b) begin
      b_after_a_q <= (state_a_q != TR_IDLE) || (push_a && rank_a < rank_b);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic pop_a;
  logic pop_b;

  assign pop_a = xq_pop_valid && xq_pop_data == track_a;
  assign pop_b = xq_pop_valid && xq_pop_data == track_b;

  always @* begin
    if (rst_n) begin
      // No overflow
      a_no_overflow : assert (xq_count <= DEPTH);

      // Order kept between the two tracked entries
      a_order : assert (!(pop_b && b_after_a_q) || state_a_q == TR_POPPED);

      // Every queued entry leaves within DEPTH pops
      a_a_bound : assert (state_a_q != TR_QUEUED || ahead_a_q < DEPTH);
      a_b_bound : assert (state_b_q != TR_QUEUED || ahead_b_q < DEPTH);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // Pointers agree with the count, and the window from the read pointer
  // holds each tracked value only at its own place.
  logic [AHEAD_W-1:0] wr_expect;

  assign wr_expect = u_dut.rd_ptr_q + xq_count;

  always @* begin : p_invariants
    integer j;
    integer slot;

    if (rst_n) begin
      a_ptr_count : assert (u_dut.wr_ptr_q == wr_expect % DEPTH);
      a_ptr_range : assert (u_dut.rd_ptr_q < DEPTH && u_dut.wr_ptr_q < DEPTH);
      a_ab_rank :
      assert (!(b_after_a_q && state_b_q == TR_QUEUED) ||
                          state_a_q == TR_POPPED || (state_a_q == TR_QUEUED && ahead_a_q < ahead_b_q));
      a_ab_pushed : assert (!b_after_a_q || state_a_q != TR_IDLE);
      for (j = 0; j < DEPTH; j = j + 1) begin
        slot = (u_dut.rd_ptr_q + j) % DEPTH;
        if (j < xq_count && u_dut.entry_valid_q[slot]) begin
          assert (u_dut.entry_q[slot] != track_a || (state_a_q == TR_QUEUED && ahead_a_q == j));
          assert (u_dut.entry_q[slot] != track_b || (state_b_q == TR_QUEUED && ahead_b_q == j));
        end
        if (state_a_q == TR_QUEUED && ahead_a_q == j) begin
          assert (u_dut.entry_valid_q[slot] && u_dut.entry_q[slot] == track_a);
        end
        if (state_b_q == TR_QUEUED && ahead_b_q == j) begin
          assert (u_dut.entry_valid_q[slot] && u_dut.entry_q[slot] == track_b);
        end
      end
    end
  end

  // Every entry holds its own copy of the write pointer
  genvar copy;
  generate
    for (copy = 0; copy < DEPTH; copy = copy + 1) begin : g_copy
      always @* begin
        if (rst_n) begin
          a_ptr_copy : assert (u_dut.g_entry[copy].wr_ptr_copy_q == u_dut.wr_ptr_q);
        end
      end
    end
  endgenerate

  // A push on the last place the reserve of the cycle before leaves
  logic reserve_edge;

  always @* begin : p_reserve_edge
    integer lane;

    reserve_edge = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (xq_push[lane] && u_track_a.slots_prev_q != 0 &&
          u_track_a.count_prev_q + u_track_a.slots_prev_q + xq_push_rank[RANK_W*lane+:RANK_W] ==
          DEPTH - 1) begin
        reserve_edge = 1'b1;
      end
    end
  end

  // Reachability of the tracked pops behind a full queue, every write slot
  // in one cycle, the last place behind a reserve and the count bound
  always @* begin
    if (rst_n) begin
      c_slots_full : cover (u_dut.slot_used == PUSH_MAX);
      c_reserve_edge : cover (reserve_edge);
      c_b_after_a : cover (pop_b && b_after_a_q && state_a_q == TR_POPPED);
      c_full : cover (xq_count == DEPTH - 2 && state_a_q == TR_QUEUED && ahead_a_q == DEPTH - 3);
      c_count_max : cover (xq_count == COUNT_MAX);
    end
  end

endmodule
