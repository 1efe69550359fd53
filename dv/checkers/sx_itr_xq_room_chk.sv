// =============================================================================
// sx_itr_xq_room_chk.sv : correction FIFO count bounds
// =============================================================================

module sx_itr_xq_room_chk #(
    parameter DEPTH    = 16,
    parameter PUSH_MAX = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] xq_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The admission reserve keeps two entries free
  a_xq_count_reserve :
  assert property (xq_count <= DEPTH - 2)
  else $error("a_xq_count_reserve: count %0d", xq_count);

  // One cycle adds at most PUSH_MAX and pops one when the count was not zero
  a_xq_count_rise :
  assert property (##1 int'(xq_count) + ($past(xq_count) != 0) <= int'($past(xq_count)) + PUSH_MAX)
  else $error("a_xq_count_rise: count %0d after %0d", xq_count, $past(xq_count));

endmodule

bind sx_itr_xq sx_itr_xq_room_chk #(
    .DEPTH   (DEPTH),
    .PUSH_MAX(PUSH_MAX)
) u_sx_itr_xq_room_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .xq_count(xq_count)
);
