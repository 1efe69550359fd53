// =============================================================================
// sx_dat_fq.v : flip queue for one macro of a superframe
// =============================================================================

module sx_dat_fq #(
    parameter NF      = 12,
    parameter DEPTH   = 20,
    parameter RANK_W  = 5,
    parameter PAIR_W  = 6,
    parameter ROW_W   = 6,
    parameter BIT_W   = 8,
    parameter LEVEL_W = 5,
    parameter ENTRY_W = PAIR_W + ROW_W + BIT_W + 1
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [        NF-1:0] fq_push_match,
    input  wire [        NF-1:0] fq_lane_match,
    input  wire [ NF*RANK_W-1:0] fq_lane_rank,
    input  wire [NF*ENTRY_W-1:0] fq_lane_entry,
    input  wire                  fq_land,
    input  wire                  fq_old,
    output wire [   LEVEL_W-1:0] fq_level,
    output wire                  fq_rd_req,
    output wire [    PAIR_W-1:0] fq_rd_pair,
    output wire [     ROW_W-1:0] fq_rd_row,
    output wire [     BIT_W-1:0] fq_rd_bit,
    output wire                  fq_pend_valid,
    output wire [    PAIR_W-1:0] fq_pend_pair,
    output wire                  fq_done_valid,
    output wire                  fq_done_code,
    output wire                  fq_done_old
);

  // Entry fields
  localparam CODE_LSB = 0;
  localparam BIT_LSB = 1;
  localparam ROW_LSB = BIT_LSB + BIT_W;
  localparam PAIR_LSB = ROW_LSB + ROW_W;

  // Storage geometry
  localparam SLOT_W = (DEPTH > 16) ? 5 : 4;
  localparam COUNT_W = 5;
  localparam [SLOT_W:0] SLOT_WRAP = DEPTH[SLOT_W:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_WRAP[SLOT_W-1:0] - 1'b1;

  // ---------------------------------------------------------------------------
  // Push counts
  // ---------------------------------------------------------------------------

  reg [COUNT_W-1:0] fq_push_count;
  reg [COUNT_W-1:0] fq_lane_count;

  always @(*) begin : p_push_count
    integer lane;

    fq_push_count = {COUNT_W{1'b0}};
    fq_lane_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < NF; lane = lane + 1) begin
      fq_push_count = fq_push_count + {{(COUNT_W - 1) {1'b0}}, fq_push_match[lane]};
      fq_lane_count = fq_lane_count + {{(COUNT_W - 1) {1'b0}}, fq_lane_match[lane]};
    end
  end

  // ---------------------------------------------------------------------------
  // Level and pointers
  // ---------------------------------------------------------------------------

  reg  [LEVEL_W-1:0] fq_level_q;
  reg  [LEVEL_W-1:0] fq_stored_q;
  reg  [ SLOT_W-1:0] fq_head_q;
  reg  [ SLOT_W-1:0] fq_tail_q;
  reg                fq_phase_q;

  wire               fq_head_valid;
  wire               fq_pop;
  wire [   SLOT_W:0] fq_tail_sum;
  wire [ SLOT_W-1:0] fq_tail_next;

  // The level counts a flip from the edge it is sampled on the lanes, one
  // cycle before it reaches the storage, so the reported level is exact.
  assign fq_head_valid = (fq_stored_q != {LEVEL_W{1'b0}});
  assign fq_pop = fq_phase_q;
  assign fq_rd_req = fq_head_valid && !fq_phase_q;

  assign fq_tail_sum = {1'b0, fq_tail_q} + fq_lane_count;
  assign fq_tail_next = (fq_tail_sum >= SLOT_WRAP) ? fq_tail_sum[SLOT_W-1:0] - SLOT_WRAP[SLOT_W-1:0] :
      fq_tail_sum[SLOT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_level_q  <= {LEVEL_W{1'b0}};
      fq_stored_q <= {LEVEL_W{1'b0}};
      fq_head_q   <= {SLOT_W{1'b0}};
      fq_tail_q   <= {SLOT_W{1'b0}};
      fq_phase_q  <= 1'b0;
    end else begin
      fq_level_q  <= fq_level_q + fq_push_count[LEVEL_W-1:0] - {{(LEVEL_W - 1) {1'b0}}, fq_pop};
      fq_stored_q <= fq_stored_q + fq_lane_count[LEVEL_W-1:0] - {{(LEVEL_W - 1) {1'b0}}, fq_pop};
      fq_tail_q   <= fq_tail_next;
      fq_phase_q  <= fq_rd_req;
      if (fq_pop) begin
        fq_head_q <= (fq_head_q == SLOT_LAST) ? {SLOT_W{1'b0}} : fq_head_q + 1'b1;
      end
    end
  end

  assign fq_level = fq_level_q;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  reg  [ENTRY_W-1:0] fq_entry_q   [0:DEPTH-1];
  reg  [   SLOT_W:0] fq_lane_sum;
  reg  [ SLOT_W-1:0] fq_lane_slot [0:NF-1];

  wire [ENTRY_W-1:0] fq_head_entry;

  // Same-cycle pushes take consecutive slots in lane order
  always @(*) begin : p_lane_slot
    integer lane;

    for (lane = 0; lane < NF; lane = lane + 1) begin
      fq_lane_sum = {1'b0, fq_tail_q} + {{(SLOT_W + 1 - RANK_W) {1'b0}}, fq_lane_rank[lane*RANK_W+:RANK_W]};
      if (fq_lane_sum >= SLOT_WRAP) begin
        fq_lane_sum = fq_lane_sum - SLOT_WRAP;
      end
      fq_lane_slot[lane] = fq_lane_sum[SLOT_W-1:0];
    end
  end

  always @(posedge clk) begin : p_store
    integer lane;
    integer slot;

    for (lane = 0; lane < NF; lane = lane + 1) begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (fq_lane_match[lane] && (fq_lane_slot[lane] == slot[SLOT_W-1:0])) begin
          fq_entry_q[slot] <= fq_lane_entry[lane*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end

  assign fq_head_entry = fq_entry_q[fq_head_q];
  assign fq_rd_pair = fq_head_entry[PAIR_LSB+:PAIR_W];
  assign fq_rd_row = fq_head_entry[ROW_LSB+:ROW_W];
  assign fq_rd_bit = fq_head_entry[BIT_LSB+:BIT_W];

  // ---------------------------------------------------------------------------
  // Completion report
  // ---------------------------------------------------------------------------

  reg              fq_pend_valid_q;
  reg              fq_pend_code_q;
  reg [PAIR_W-1:0] fq_pend_pair_q;
  reg              fq_done_valid_q;
  reg              fq_done_code_q;
  reg              fq_done_old_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fq_pend_valid_q <= 1'b0;
      fq_pend_code_q  <= 1'b0;
      fq_pend_pair_q  <= {PAIR_W{1'b0}};
      fq_done_valid_q <= 1'b0;
      fq_done_code_q  <= 1'b0;
      fq_done_old_q   <= 1'b0;
    end else begin
      fq_pend_valid_q <= fq_pop;
      if (fq_pop) begin
        fq_pend_code_q <= fq_head_entry[CODE_LSB];
        fq_pend_pair_q <= fq_rd_pair;
      end
      fq_done_valid_q <= fq_pend_valid_q && fq_land;
      fq_done_code_q  <= fq_pend_valid_q && fq_land && fq_pend_code_q;
      fq_done_old_q   <= fq_pend_valid_q && fq_land && fq_old;
    end
  end

  assign fq_pend_valid = fq_pend_valid_q;
  assign fq_pend_pair  = fq_pend_pair_q;
  assign fq_done_valid = fq_done_valid_q;
  assign fq_done_code  = fq_done_code_q;
  assign fq_done_old   = fq_done_old_q;

endmodule
