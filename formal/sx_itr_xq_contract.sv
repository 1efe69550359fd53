// =============================================================================
// sx_itr_xq_contract.sv : tracked-entry contract of one correction FIFO
// =============================================================================

module sx_itr_xq_contract #(
    parameter LANES     = 12,
    parameter WIDTH     = 41,
    parameter DEPTH     = 18,
    parameter PUSH_MAX  = 10,
    parameter GUARANTEE = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      LANES-1:0] xq_push,
    input logic [    LANES*5-1:0] xq_push_rank,
    input logic [LANES*WIDTH-1:0] xq_push_data,
    input logic [            4:0] xq_count,
    input logic                   xq_pop_valid,
    input logic [      WIDTH-1:0] xq_pop_data,
    input logic [      WIDTH-1:0] track
);

  // Two pops during the lag of the room check keep two entries free, unless
  // the FIFO was empty two cycles before and two cycles of pushes can pass
  // DEPTH - 2 (2 * PUSH_MAX - 1 entries). Then one entry is left free.
  // verilog_format: off
  localparam RANK_W    = 5;
  localparam COUNT_W   = 5;
  localparam AHEAD_W   = 6;
  localparam COUNT_MAX = (2 * PUSH_MAX - 1 <= DEPTH - 2) ? DEPTH - 2 : DEPTH - 1;
  localparam [1:0] TR_IDLE   = 2'd0;
  localparam [1:0] TR_QUEUED = 2'd1;
  localparam [1:0] TR_POPPED = 2'd2;
  // verilog_format: on

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  // The tracked value is pushed at most once, and every other push carries
  // another value, so a pop of that value is the tracked entry. Its place,
  // holes included, counts down with every pop.
  logic [  WIDTH-1:0] track_q;
  logic [COUNT_W-1:0] count_prev_q;
  logic [ RANK_W-1:0] slots;
  logic [ RANK_W-1:0] slots_prev_q;
  logic               pop;
  logic               push_track;
  logic [ RANK_W-1:0] rank_track;
  logic [        1:0] state_q;
  logic [AHEAD_W-1:0] ahead_q;
  logic               due_q;

  assign pop = xq_count != {COUNT_W{1'b0}};

  // Slots taken by the pushes of a cycle, holes included
  always @* begin : p_slots
    integer lane;

    slots = {RANK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (xq_push[lane] && xq_push_rank[RANK_W*lane+:RANK_W] >= slots) begin
        slots = xq_push_rank[RANK_W*lane+:RANK_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    track_q      <= track;
    count_prev_q <= rst_n ? xq_count : {COUNT_W{1'b0}};
    slots_prev_q <= rst_n ? slots : {RANK_W{1'b0}};
  end

  always @* begin : p_push_track
    integer lane;

    push_track = 1'b0;
    rank_track = {RANK_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (xq_push[lane] && xq_push_data[WIDTH*lane+:WIDTH] == track) begin
        push_track = 1'b1;
        rank_track = xq_push_rank[RANK_W*lane+:RANK_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q <= TR_IDLE;
      ahead_q <= {AHEAD_W{1'b0}};
      due_q   <= 1'b0;
    end else begin
      due_q <= pop && state_q == TR_QUEUED && ahead_q == {AHEAD_W{1'b0}};
      if (push_track) begin
        state_q <= TR_QUEUED;
        ahead_q <= xq_count - pop + rank_track;
      end else if (state_q == TR_QUEUED && pop) begin
        if (ahead_q == {AHEAD_W{1'b0}}) begin
          state_q <= TR_POPPED;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Pushes
  // ===========================================================================

  // Ranks below PUSH_MAX, strictly increasing in lane order, room against
  // the count of the previous cycle with the slots of that cycle as reserve,
  // and the tracked value held and pushed by one lane once.
  logic pushes_legal;
  logic track_legal;

  always @* begin : p_pushes
    integer lane;
    integer other;

    pushes_legal = rst_n || xq_push == {LANES{1'b0}};
    track_legal  = !rst_n || track == track_q;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (xq_push[lane]) begin
        if (xq_push_rank[RANK_W*lane+:RANK_W] >= PUSH_MAX ||
            count_prev_q + slots_prev_q + xq_push_rank[RANK_W*lane+:RANK_W] >= DEPTH) begin
          pushes_legal = 1'b0;
        end
        for (other = 0; other < lane; other = other + 1) begin
          if (xq_push[other] &&
              xq_push_rank[RANK_W*other+:RANK_W] >= xq_push_rank[RANK_W*lane+:RANK_W]) begin
            pushes_legal = 1'b0;
          end
          if (xq_push[other] && xq_push_data[WIDTH*lane+:WIDTH] == track &&
              xq_push_data[WIDTH*other+:WIDTH] == track) begin
            track_legal = 1'b0;
          end
        end
      end
    end
    if (state_q != TR_IDLE && push_track) begin
      track_legal = 1'b0;
    end
  end

  // ===========================================================================
  // Promises
  // ===========================================================================

  // Every result is a function of registers, so it depends on the pushes of
  // earlier cycles only, which keeps the assume-guarantee pair sound.
  logic count_bound;
  logic count_step;
  logic track_held;
  logic track_pop;

  assign count_bound = xq_count <= COUNT_MAX;
  assign count_step  = xq_count + (count_prev_q != 0) <= count_prev_q + slots_prev_q;
  assign track_held  = state_q != TR_QUEUED || ahead_q < xq_count;
  assign track_pop   = (xq_pop_valid && xq_pop_data == track) == due_q;

  generate
    if (GUARANTEE) begin : g_guarantee
      always @* begin
        assume (pushes_legal);
        assume (track_legal);
        if (rst_n) begin
          a_xq_count_bound : assert (count_bound);
          a_xq_count_step : assert (count_step);
          a_xq_track_held : assert (track_held);
          a_xq_track_pop : assert (track_pop);
          a_xq_track_state : assert (state_q != 2'd3);
          a_xq_track_due : assert (!due_q || state_q == TR_POPPED);
        end
      end
    end else begin : g_rely
      always @* begin
        a_xq_pushes_legal : assert (pushes_legal);
        a_xq_track_legal : assert (track_legal);
        if (rst_n) begin
          assume (count_bound);
          assume (count_step);
          assume (track_held);
          assume (track_pop);
          assume (state_q != 2'd3);
          assume (!due_q || state_q == TR_POPPED);
        end
      end
    end
  endgenerate

endmodule
