// =============================================================================
// sx_itr_xq_room_chk.sv : correction FIFO count bounds
// =============================================================================

module sx_itr_xq_room_chk #(
    parameter LANES    = 12,
    parameter DEPTH    = 18,
    parameter PUSH_MAX = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  LANES-1:0] xq_push,
    input logic [LANES*5-1:0] xq_push_rank,
    input logic [        4:0] xq_count
);

  // Two pops during the lag of the room check keep two entries free, unless
  // two cycles of pushes into an empty FIFO pass DEPTH - 2
  localparam int RANK_W    = 5;
  localparam int COUNT_MAX = (2 * PUSH_MAX - 1 <= DEPTH - 2) ? DEPTH - 2 : DEPTH - 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Slots of a cycle, holes of refused requests included
  int slots;

  always_comb begin
    slots = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (xq_push[lane] && int'(xq_push_rank[RANK_W*lane+:RANK_W]) + 1 > slots)
        slots = int'(xq_push_rank[RANK_W*lane+:RANK_W]) + 1;
    end
  end

  a_xq_count_reserve :
  assert property (int'(xq_count) <= COUNT_MAX)
  else $error("a_xq_count_reserve: count %0d", xq_count);

  // One cycle adds at most the requests of the cycle before, counted by
  // their slots, and pops one when the count was not zero
  a_xq_count_rise :
  assert property (##1 int'(xq_count) + ($past(xq_count) != 0) <= int'($past(xq_count)) + $past(slots))
  else $error("a_xq_count_rise: count %0d after %0d and %0d slots", xq_count, $past(xq_count),
              $past(slots));

  // Every push finds room behind the count and the slots of the cycle before
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_xq_push_room :
    assert property (##1 xq_push[lane] |->
                     int'($past(xq_count)) + $past(slots) + int'(xq_push_rank[RANK_W*lane+:RANK_W]) <
                     DEPTH)
    else
      $error(
          "a_xq_push_room: lane %0d rank %0d, count %0d and %0d slots the cycle before",
          lane,
          xq_push_rank[RANK_W*lane+:RANK_W],
          $past(xq_count),
          $past(slots)
      );
  end

endmodule

bind sx_itr_xq sx_itr_xq_room_chk #(
    .LANES   (LANES),
    .DEPTH   (DEPTH),
    .PUSH_MAX(PUSH_MAX)
) u_sx_itr_xq_room_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .xq_push     (xq_push),
    .xq_push_rank(xq_push_rank),
    .xq_count    (xq_count)
);
