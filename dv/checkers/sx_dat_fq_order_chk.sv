// =============================================================================
// sx_dat_fq_order_chk.sv : flip queue order, landing and report
// =============================================================================

module sx_dat_fq_order_chk #(
    parameter NF      = 12,
    parameter RANK_W  = 5,
    parameter PAIR_W  = 6,
    parameter ROW_W   = 6,
    parameter BIT_W   = 8,
    parameter LEVEL_W = 5,
    parameter ENTRY_W = PAIR_W + ROW_W + BIT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [        NF-1:0] fq_lane_match,
    input logic [ NF*RANK_W-1:0] fq_lane_rank,
    input logic [NF*ENTRY_W-1:0] fq_lane_entry,
    input logic                  fq_land,
    input logic [   LEVEL_W-1:0] fq_level,
    input logic                  fq_rd_req,
    input logic [    PAIR_W-1:0] fq_rd_pair,
    input logic [     ROW_W-1:0] fq_rd_row,
    input logic [     BIT_W-1:0] fq_rd_bit,
    input logic                  fq_pend_valid,
    input logic [    PAIR_W-1:0] fq_pend_pair,
    input logic                  fq_done_valid,
    input logic                  fq_done_code
);

  // verilog_format: off
  // A flip is read at edge n, leaves the queue at n + 1, is written with its
  // landing at n + 2 and reported at n + 3.
  localparam int LAND_LAT = 2;
  localparam int DONE_LAT = 3;
  // verilog_format: on

  typedef logic [ENTRY_W-1:0] entry_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Lane stage
  // ===========================================================================

  // Every matching lane enters at its rank, which counts the earlier
  // matching lanes
  int     lane_count;
  logic   ranks_legal;
  entry_t by_rank     [NF];

  always_comb begin
    lane_count  = 0;
    ranks_legal = 1'b1;
    for (int rank = 0; rank < NF; rank++) by_rank[rank] = '0;
    for (int lane = 0; lane < NF; lane++) begin
      if (fq_lane_match[lane]) begin
        if (int'(fq_lane_rank[RANK_W*lane+:RANK_W]) != lane_count) ranks_legal = 1'b0;
        by_rank[lane_count] = fq_lane_entry[ENTRY_W*lane+:ENTRY_W];
        lane_count++;
      end
    end
  end

  a_fq_lane_ranks :
  assert property (ranks_legal)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_lane_ranks: lane ranks do not count the earlier lanes");
  end

  // ===========================================================================
  // Entry scoreboard
  // ===========================================================================

  // Entries stored and not yet read, in push order
  entry_t      model        [$];
  int unsigned model_size_q;
  entry_t      model_head_q;
  logic        read_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      model_size_q <= 0;
      model_head_q <= '0;
      read_prev_q  <= 1'b0;
    end else begin
      if (fq_rd_req && model.size() != 0) void'(model.pop_front());
      for (int rank = 0; rank < lane_count; rank++) model.push_back(by_rank[rank]);
      model_size_q <= model.size();
      model_head_q <= (model.size() != 0) ? model[0] : '0;
      read_prev_q  <= fq_rd_req;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The level counts the stored entries, the lane stage and a read entry
  // until it leaves
  a_fq_level :
  assert property (int'(fq_level) == model_size_q + lane_count + read_prev_q)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_level: level %0d, %0d stored, %0d in the lane stage", fq_level, model_size_q,
           lane_count);
  end

  a_fq_read_pushed :
  assert property (fq_rd_req |-> model_size_q != 0)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_read_pushed: flip read from an empty queue");
  end

  // Flips are read in push order, each with its own address and bit
  a_fq_order :
  assert property (fq_rd_req |-> {fq_rd_pair, fq_rd_row, fq_rd_bit} == model_head_q[ENTRY_W-1:1])
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_order: read %0h, next pushed %0h", {fq_rd_pair, fq_rd_row, fq_rd_bit},
           model_head_q[ENTRY_W-1:1]);
  end

  // Every read lands in its own pair one cycle after it leaves
  a_fq_lands :
  assert property (fq_rd_req |-> ##LAND_LAT fq_pend_valid && fq_land && fq_pend_pair == $past(
      fq_rd_pair, LAND_LAT
  ))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_lands: flip not written two cycles after its read");
  end

  a_fq_land_read :
  assert property (fq_pend_valid |-> $past(fq_rd_req, LAND_LAT))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_land_read: flip written without a read");
  end

  // Every landing is reported once, with the code of its flip
  a_fq_report :
  assert property (fq_rd_req |-> ##DONE_LAT fq_done_valid && fq_done_code == $past(
      model_head_q[0], DONE_LAT
  ))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_report: landing not reported with its code");
  end

  a_fq_report_landed :
  assert property (fq_done_valid |-> $past(fq_land))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_fq_report_landed: report without a landing");
  end

endmodule

bind sx_dat_fq sx_dat_fq_order_chk #(
    .NF     (NF),
    .RANK_W (RANK_W),
    .PAIR_W (PAIR_W),
    .ROW_W  (ROW_W),
    .BIT_W  (BIT_W),
    .LEVEL_W(LEVEL_W),
    .ENTRY_W(ENTRY_W)
) u_sx_dat_fq_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fq_lane_match(fq_lane_match),
    .fq_lane_rank (fq_lane_rank),
    .fq_lane_entry(fq_lane_entry),
    .fq_land      (fq_land),
    .fq_level     (fq_level),
    .fq_rd_req    (fq_rd_req),
    .fq_rd_pair   (fq_rd_pair),
    .fq_rd_row    (fq_rd_row),
    .fq_rd_bit    (fq_rd_bit),
    .fq_pend_valid(fq_pend_valid),
    .fq_pend_pair (fq_pend_pair),
    .fq_done_valid(fq_done_valid),
    .fq_done_code (fq_done_code)
);
