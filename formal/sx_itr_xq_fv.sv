// =============================================================================
// sx_itr_xq_fv.sv : cross-update FIFO order and occupancy proof
// =============================================================================

module sx_itr_xq_fv #(
    parameter LANES    = 12,
    parameter WIDTH    = 3,
    parameter DEPTH    = 16,
    parameter PUSH_MAX = 6
) (
    input logic                   clk,
    input logic [      LANES-1:0] xq_push,
    input logic [    LANES*5-1:0] xq_push_rank,
    input logic [LANES*WIDTH-1:0] xq_push_data,
    input logic [      WIDTH-1:0] track_a,
    input logic [      WIDTH-1:0] track_b
);

  // verilog_format: off
  localparam RANK_W  = 5;
  localparam COUNT_W = 5;
  localparam AHEAD_W = 6;
  localparam [1:0] TR_IDLE   = 2'd0;
  localparam [1:0] TR_QUEUED = 2'd1;
  localparam [1:0] TR_POPPED = 2'd2;
  // verilog_format: on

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
  // Legal pushes
  // ===========================================================================

  // Admission ranks the lanes of one bank by lane order, refuses rank
  // PUSH_MAX and above, and checks room against the count of the previous
  // cycle with a reserve of PUSH_MAX.
  logic [COUNT_W-1:0] count_prev_q;

  always @(posedge clk) begin
    count_prev_q <= rst_n ? xq_count : {COUNT_W{1'b0}};
  end

  always @* begin : p_legal
    integer i;
    integer j;

    for (i = 0; i < LANES; i = i + 1) begin
      if (xq_push[i]) begin
        assume (xq_push_rank[RANK_W*i+:RANK_W] < PUSH_MAX);
        assume (count_prev_q + PUSH_MAX + xq_push_rank[RANK_W*i+:RANK_W] < DEPTH);
        for (j = 0; j < i; j = j + 1) begin
          if (xq_push[j]) begin
            assume (xq_push_rank[RANK_W*j+:RANK_W] < xq_push_rank[RANK_W*i+:RANK_W]);
          end
        end
      end
    end
    if (!rst_n) begin
      assume (xq_push == {LANES{1'b0}});
    end
  end

  // ===========================================================================
  // Tracked entries
  // ===========================================================================

  // Two symbolic values, each pushed at most once. Every other push carries
  // a different value, so a pop of either value is that entry. The values
  // are free inputs held constant out of reset.
  logic [WIDTH-1:0] track_a_q;
  logic [WIDTH-1:0] track_b_q;

  always @(posedge clk) begin
    track_a_q <= track_a;
    track_b_q <= track_b;
  end

  logic               pop;
  logic               push_a;
  logic               push_b;
  logic [ RANK_W-1:0] rank_a;
  logic [ RANK_W-1:0] rank_b;
  logic [        1:0] state_a_q;
  logic [        1:0] state_b_q;
  logic [AHEAD_W-1:0] ahead_a_q;
  logic [AHEAD_W-1:0] ahead_b_q;
  logic               due_a_q;
  logic               due_b_q;
  logic               b_after_a_q;

  assign pop = (xq_count != {COUNT_W{1'b0}});

  always @* begin : p_track_push
    integer i;

    push_a = 1'b0;
    push_b = 1'b0;
    rank_a = {RANK_W{1'b0}};
    rank_b = {RANK_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (xq_push[i] && xq_push_data[WIDTH*i+:WIDTH] == track_a) begin
        push_a = 1'b1;
        rank_a = xq_push_rank[RANK_W*i+:RANK_W];
      end
      if (xq_push[i] && xq_push_data[WIDTH*i+:WIDTH] == track_b) begin
        push_b = 1'b1;
        rank_b = xq_push_rank[RANK_W*i+:RANK_W];
      end
    end
  end

  always @* begin : p_track_legal
    integer i;
    integer j;

    assume (track_a != track_b);
    if (rst_n) begin
      assume (track_a == track_a_q);
      assume (track_b == track_b_q);
    end
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < i; j = j + 1) begin
        if (xq_push[i] && xq_push[j]) begin
          assume (xq_push_data[WIDTH*i+:WIDTH] != xq_push_data[WIDTH*j+:WIDTH] ||
                  (xq_push_data[WIDTH*i+:WIDTH] != track_a &&
                   xq_push_data[WIDTH*i+:WIDTH] != track_b));
        end
      end
    end
    if (state_a_q != TR_IDLE) begin
      assume (!push_a);
    end
    if (state_b_q != TR_IDLE) begin
      assume (!push_b);
    end
  end

  // Entries ahead of a tracked one, holes included, count down with pops
  always @(posedge clk) begin
    if (!rst_n) begin
      state_a_q   <= TR_IDLE;
      state_b_q   <= TR_IDLE;
      ahead_a_q   <= {AHEAD_W{1'b0}};
      ahead_b_q   <= {AHEAD_W{1'b0}};
      due_a_q     <= 1'b0;
      due_b_q     <= 1'b0;
      b_after_a_q <= 1'b0;
    end else begin
      due_a_q <= pop && state_a_q == TR_QUEUED && ahead_a_q == {AHEAD_W{1'b0}};
      due_b_q <= pop && state_b_q == TR_QUEUED && ahead_b_q == {AHEAD_W{1'b0}};

      if (push_a) begin
        state_a_q <= TR_QUEUED;
        ahead_a_q <= xq_count - pop + rank_a;
      end else if (state_a_q == TR_QUEUED && pop) begin
        if (ahead_a_q == {AHEAD_W{1'b0}}) begin
          state_a_q <= TR_POPPED;
        end else begin
          ahead_a_q <= ahead_a_q - 1'b1;
        end
      end

      if (push_b) begin
        state_b_q   <= TR_QUEUED;
        ahead_b_q   <= xq_count - pop + rank_b;
        b_after_a_q <= (state_a_q != TR_IDLE) || (push_a && rank_a < rank_b);
      end else if (state_b_q == TR_QUEUED && pop) begin
        if (ahead_b_q == {AHEAD_W{1'b0}}) begin
          state_b_q <= TR_POPPED;
        end else begin
          ahead_b_q <= ahead_b_q - 1'b1;
        end
      end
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

      // Each tracked entry leaves exactly once, at its turn, with its data
      a_a_popped_on_turn : assert (pop_a == due_a_q);
      a_b_popped_on_turn : assert (pop_b == due_b_q);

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

  // Pointers agree with the count, the count keeps the admission reserve,
  // and the window from the read pointer holds each tracked value only at
  // its own place.
  logic [AHEAD_W-1:0] window_a;
  logic [AHEAD_W-1:0] window_b;
  logic [AHEAD_W-1:0] wr_expect;

  assign wr_expect = u_dut.rd_ptr_q + xq_count;

  always @* begin : p_invariants
    integer j;
    integer slot;

    if (rst_n) begin
      a_state_a : assert (state_a_q != 2'd3);
      a_state_b : assert (state_b_q != 2'd3);
      a_ptr_count : assert (u_dut.wr_ptr_q == wr_expect % DEPTH);
      a_ptr_range : assert (u_dut.rd_ptr_q < DEPTH && u_dut.wr_ptr_q < DEPTH);
      a_count_step : assert (xq_count + (count_prev_q != 0) <= count_prev_q + PUSH_MAX);
      a_count_reserve : assert (xq_count <= DEPTH - 2);
      a_a_queued : assert (state_a_q != TR_QUEUED || ahead_a_q < xq_count);
      a_b_queued : assert (state_b_q != TR_QUEUED || ahead_b_q < xq_count);
      a_due_a : assert (!due_a_q || state_a_q == TR_POPPED);
      a_due_b : assert (!due_b_q || state_b_q == TR_POPPED);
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

  // Reachability of the tracked pops behind a full queue
  always @* begin
    if (rst_n) begin
      c_b_after_a : cover (pop_b && b_after_a_q && state_a_q == TR_POPPED);
      c_full : cover (xq_count == DEPTH - 2 && state_a_q == TR_QUEUED && ahead_a_q == DEPTH - 3);
    end
  end

endmodule
