// =============================================================================
// sx_itr_xq_order_chk.sv : cross-update FIFO order and exactly-once
// =============================================================================

module sx_itr_xq_order_chk #(
    parameter LANES    = 12,
    parameter WIDTH    = 41,
    parameter PUSH_MAX = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      LANES-1:0] xq_push,
    input logic [    LANES*5-1:0] xq_push_rank,
    input logic [LANES*WIDTH-1:0] xq_push_data,
    input logic [            4:0] xq_count,
    input logic                   xq_pop_valid,
    input logic [      WIDTH-1:0] xq_pop_data
);

  localparam int RANK_W = 5;

  typedef struct packed {
    logic             valid;
    logic [WIDTH-1:0] data;
  } slot_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Push rules
  // ===========================================================================

  // Ranks below PUSH_MAX and strictly increasing in lane order
  logic ranks_legal;

  always_comb begin
    int last;
    ranks_legal = 1'b1;
    last = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (xq_push[lane]) begin
        if (int'(xq_push_rank[RANK_W*lane+:RANK_W]) >= PUSH_MAX) ranks_legal = 1'b0;
        if (int'(xq_push_rank[RANK_W*lane+:RANK_W]) <= last) ranks_legal = 1'b0;
        last = int'(xq_push_rank[RANK_W*lane+:RANK_W]);
      end
    end
  end

  a_xq_push_ranks :
  assert property (ranks_legal)
  else $error("a_xq_push_ranks: ranks out of order or above PUSH_MAX");

  // ===========================================================================
  // Slot scoreboard
  // ===========================================================================

  // One entry per slot, holes included. The head leaves in every cycle with
  // a non-zero count and appears at the pop port one cycle later. Pushes of
  // a cycle land at their rank behind the slots left after that pop.
  slot_t       model        [$];
  int unsigned model_size_q;
  slot_t       model_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned base;
    int unsigned place;
    if (!rst_n) begin
      model.delete();
      model_size_q <= 0;
      model_head_q <= '0;
    end else begin
      if (xq_count != 0 && model.size() != 0) void'(model.pop_front());

      base = model.size();
      for (int lane = 0; lane < LANES; lane++) begin
        if (xq_push[lane]) begin
          place = base + int'(xq_push_rank[RANK_W*lane+:RANK_W]);
          while (model.size() <= place) model.push_back('0);
          model[place] = '{valid: 1'b1, data: xq_push_data[WIDTH*lane+:WIDTH]};
        end
      end

      model_size_q <= model.size();
      model_head_q <= (model.size() != 0) ? model[0] : '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The count is exactly the slots pushed and not yet popped
  a_xq_count_model :
  assert property (int'(xq_count) == model_size_q)
  else
    $error("a_xq_count_model: count %0d, %0d slots pushed and not popped", xq_count, model_size_q);

  // The head entry leaves at its turn with its own data
  a_xq_pop_turn :
  assert property (xq_count != 0 && model_head_q.valid |=> xq_pop_valid && xq_pop_data == $past(
      model_head_q.data
  ))
  else $error("a_xq_pop_turn: entry %0h not popped at its turn", $past(model_head_q.data));

  // Nothing else leaves, so no entry leaves twice
  a_xq_pop_only_turn :
  assert property (!(xq_count != 0 && model_head_q.valid) |=> !xq_pop_valid)
  else $error("a_xq_pop_only_turn: pop of %0h with no entry at its turn", xq_pop_data);

endmodule

bind sx_itr_xq sx_itr_xq_order_chk #(
    .LANES   (LANES),
    .WIDTH   (WIDTH),
    .PUSH_MAX(PUSH_MAX)
) u_sx_itr_xq_order_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .xq_push     (xq_push),
    .xq_push_rank(xq_push_rank),
    .xq_push_data(xq_push_data),
    .xq_count    (xq_count),
    .xq_pop_valid(xq_pop_valid),
    .xq_pop_data (xq_pop_data)
);
