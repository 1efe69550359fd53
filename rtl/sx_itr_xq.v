// =============================================================================
// sx_itr_xq.v : multi-push cross-update FIFO of one bank
// =============================================================================

module sx_itr_xq #(
    parameter LANES    = 12,
    parameter WIDTH    = 41,
    parameter DEPTH    = 18,
    parameter PUSH_MAX = 10
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      LANES-1:0] xq_push,
    input  wire [    LANES*5-1:0] xq_push_rank,
    input  wire [LANES*WIDTH-1:0] xq_push_data,
    output wire [            4:0] xq_count,
    output wire                   xq_pop_valid,
    output wire [      WIDTH-1:0] xq_pop_data
);

  // verilog_format: off
  localparam PTR_W   = (DEPTH > 16) ? 5 : (DEPTH > 8) ? 4 : (DEPTH > 4) ? 3 : 2;
  localparam COUNT_W = 5;
  localparam RANK_W  = 5;
  localparam SUM_W   = 6;
  localparam [31:0] DEPTH_FULL = DEPTH;
  localparam [31:0] PUSH_FULL  = PUSH_MAX;
  localparam [SUM_W-1:0] DEPTH_SUM = DEPTH_FULL[SUM_W-1:0];
  localparam [PTR_W-1:0] PUSH_PTR  = PUSH_FULL[PTR_W-1:0];
  // verilog_format: on

  // ===========================================================================
  // Slots of this cycle
  // ===========================================================================

  // A lane writes the slot of its request rank. A request refused for its flip
  // queue leaves a hole that is popped without an update, so no prefix count
  // of the admitted lanes is needed.
  reg  [      PUSH_MAX-1:0] slot_valid;
  reg  [PUSH_MAX*WIDTH-1:0] slot_data;
  reg  [        RANK_W-1:0] slot_used;
  wire [         DEPTH-1:0] slot_valid_wide;

  always @* begin : p_slots
    integer i;
    integer k;

    slot_valid = {PUSH_MAX{1'b0}};
    slot_data  = {PUSH_MAX * WIDTH{1'b0}};
    for (k = 0; k < PUSH_MAX; k = k + 1) begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (xq_push[i] && xq_push_rank[RANK_W*i+:RANK_W] == k[RANK_W-1:0]) begin
          slot_valid[k] = 1'b1;
          slot_data[WIDTH*k+:WIDTH] = slot_data[WIDTH*k+:WIDTH] | xq_push_data[WIDTH*i+:WIDTH];
        end
      end
    end
  end

  always @* begin : p_slot_used
    integer k;

    slot_used = {RANK_W{1'b0}};
    for (k = 0; k < PUSH_MAX; k = k + 1) begin
      if (slot_valid[k]) begin
        slot_used = k[RANK_W-1:0] + 1'b1;
      end
    end
  end

  assign slot_valid_wide = {{(DEPTH - PUSH_MAX) {1'b0}}, slot_valid};

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================

  reg  [  WIDTH-1:0] entry_q       [0:DEPTH-1];
  reg  [  DEPTH-1:0] entry_valid_q;
  reg  [  PTR_W-1:0] wr_ptr_q;
  reg  [  PTR_W-1:0] rd_ptr_q;
  reg  [COUNT_W-1:0] count_q;
  reg                pop_valid_q;
  reg  [  WIDTH-1:0] pop_data_q;

  wire               pop;
  wire [  SUM_W-1:0] wr_ptr_sum;
  wire [  PTR_W-1:0] wr_ptr_next;
  wire [  PTR_W-1:0] rd_ptr_next;

  assign pop = (count_q != {COUNT_W{1'b0}});
  assign wr_ptr_sum = {{(SUM_W - PTR_W) {1'b0}}, wr_ptr_q} + {1'b0, slot_used};
  assign wr_ptr_next = (wr_ptr_sum >= DEPTH_SUM) ? wr_ptr_sum[PTR_W-1:0] - DEPTH[PTR_W-1:0] :
      wr_ptr_sum[PTR_W-1:0];
  assign rd_ptr_next = (rd_ptr_q == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= {PTR_W{1'b0}};
      rd_ptr_q    <= {PTR_W{1'b0}};
      count_q     <= {COUNT_W{1'b0}};
      pop_valid_q <= 1'b0;
    end else begin
      wr_ptr_q    <= wr_ptr_next;
      count_q     <= count_q + slot_used - {{(COUNT_W - 1) {1'b0}}, pop};
      pop_valid_q <= pop && entry_valid_q[rd_ptr_q];
      if (pop) begin
        rd_ptr_q <= rd_ptr_next;
      end
    end
  end

  // Entry e takes slot (e - wr_ptr) mod DEPTH of this cycle
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      reg  [PTR_W-1:0] wr_ptr_copy_q;
      wire [SUM_W-1:0] offset_sum;
      wire [PTR_W-1:0] offset;
      wire             write;

      // Every entry decodes its slot from its own copy of the write pointer.
      // The shared pointer drove close to 400 inputs and missed the clock by
      // about 1 ns as mapped.
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_copy_q <= {PTR_W{1'b0}};
        end else begin
          wr_ptr_copy_q <= wr_ptr_next;
        end
      end

      localparam [31:0] ENTRY_BASE = e + DEPTH;

      assign offset_sum = ENTRY_BASE[SUM_W-1:0] - {{(SUM_W - PTR_W) {1'b0}}, wr_ptr_copy_q};
      assign offset     = (offset_sum >= DEPTH_SUM) ? offset_sum[PTR_W-1:0] - DEPTH[PTR_W-1:0] :
          offset_sum[PTR_W-1:0];
      assign write      = ({{(SUM_W - PTR_W) {1'b0}}, offset} < {1'b0, slot_used}) &&
          (offset < PUSH_PTR);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_valid_q[e] <= 1'b0;
        end else if (write) begin
          entry_valid_q[e] <= slot_valid_wide[offset];
        end
      end

      always @(posedge clk) begin
        if (write) begin
          entry_q[e] <= slot_data[WIDTH*offset+:WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pop) begin
      pop_data_q <= entry_q[rd_ptr_q];
    end
  end

  assign xq_count     = count_q;
  assign xq_pop_valid = pop_valid_q;
  assign xq_pop_data  = pop_data_q;

endmodule
