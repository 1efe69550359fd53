// =============================================================================
// sx_itr_adm_chk.sv : admission rank, write slots and room per lane
// =============================================================================

module sx_itr_adm_chk #(
    parameter LANES       = 12,
    parameter PAY_W       = 61,
    parameter XQ_PUSH_MAX = 10,
    parameter XQ_DEPTH    = 18,
    parameter FQ_DEPTH    = 20
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [      LANES-1:0] adm_in_valid,
    input logic [    LANES*4-1:0] adm_in_bank,
    input logic [    LANES*5-1:0] adm_in_queue,
    input logic [LANES*PAY_W-1:0] adm_in_pay,
    input logic [       16*5-1:0] xq_count,
    input logic [       32*5-1:0] dat_fq_level,
    input logic [      LANES-1:0] adm_out_valid,
    input logic [    LANES*4-1:0] adm_out_bank,
    input logic [    LANES*5-1:0] adm_out_rank,
    input logic [LANES*PAY_W-1:0] adm_out_pay,
    input logic [            4:0] adm_drop_cnt
);

  localparam int RANK_W = 5;

  // Admission checks, in the order of the boundary tallies
  // verilog_format: off
  localparam int CHECK_XQ_ROOM = 0;
  localparam int CHECK_XQ_PUSH = 1;
  localparam int CHECK_FQ_ROOM = 2;
  localparam int CHECKS        = 3;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Inputs as the admission stage saw them
  // ===========================================================================

  // Requests two cycles before the decision, occupancies one, and the
  // requests and decisions of the cycle before as reserve
  logic [      LANES-1:0] valid_rank_q;
  logic [    LANES*4-1:0] bank_rank_q;
  logic [    LANES*5-1:0] queue_rank_q;
  logic [LANES*PAY_W-1:0] pay_rank_q;
  logic [      LANES-1:0] valid_seen_q;
  logic [    LANES*4-1:0] bank_seen_q;
  logic [    LANES*5-1:0] queue_seen_q;
  logic [LANES*PAY_W-1:0] pay_seen_q;
  logic [       16*5-1:0] count_seen_q;
  logic [       32*5-1:0] level_seen_q;
  logic [      LANES-1:0] valid_prev_q;
  logic [    LANES*4-1:0] bank_prev_q;
  logic [    LANES*5-1:0] queue_prev_q;
  logic [      LANES-1:0] admit_prev_q;
  logic [    LANES*5-1:0] rank_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_rank_q <= '0;
      valid_seen_q <= '0;
      valid_prev_q <= '0;
      admit_prev_q <= '0;
    end else begin
      valid_rank_q <= adm_in_valid;
      valid_seen_q <= valid_rank_q;
      valid_prev_q <= valid_seen_q;
      admit_prev_q <= adm_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    bank_rank_q  <= adm_in_bank;
    queue_rank_q <= adm_in_queue;
    pay_rank_q   <= adm_in_pay;
    bank_seen_q  <= bank_rank_q;
    queue_seen_q <= queue_rank_q;
    pay_seen_q   <= pay_rank_q;
    count_seen_q <= xq_count;
    level_seen_q <= dat_fq_level;
    bank_prev_q  <= bank_seen_q;
    queue_prev_q <= queue_seen_q;
    rank_prev_q  <= adm_out_rank;
  end

  // ===========================================================================
  // Reference ranks and occupancies
  // ===========================================================================

  // Integer sums, so no field width of the unit can wrap them
  int bank_rank     [LANES];
  int queue_rank    [LANES];
  int bank_admitted [LANES];
  int queue_admitted[LANES];
  int bank_prev     [LANES];
  int queue_prev    [LANES];
  int bank_slots    [LANES];
  int queue_pushes  [LANES];
  int count         [LANES];
  int level         [LANES];
  int refused;

  always_comb begin
    refused = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      bank_rank[lane]      = 0;
      queue_rank[lane]     = 0;
      bank_admitted[lane]  = 0;
      queue_admitted[lane] = 0;
      bank_prev[lane]      = 0;
      queue_prev[lane]     = 0;
      bank_slots[lane]     = 0;
      queue_pushes[lane]   = 0;
      for (int other = 0; other < lane; other++) begin
        if (valid_seen_q[other] && bank_seen_q[4*other+:4] == bank_seen_q[4*lane+:4])
          bank_rank[lane]++;
        if (valid_seen_q[other] && queue_seen_q[5*other+:5] == queue_seen_q[5*lane+:5])
          queue_rank[lane]++;
        if (adm_out_valid[other] && adm_out_bank[4*other+:4] == adm_out_bank[4*lane+:4])
          bank_admitted[lane]++;
        if (adm_out_valid[other] && queue_seen_q[5*other+:5] == queue_seen_q[5*lane+:5])
          queue_admitted[lane]++;
      end

      // Requests of the cycle before, and the FIFO slots and flip queue
      // places their admitted lanes took
      for (int other = 0; other < LANES; other++) begin
        if (valid_prev_q[other] && bank_prev_q[4*other+:4] == bank_seen_q[4*lane+:4])
          bank_prev[lane]++;
        if (valid_prev_q[other] && queue_prev_q[5*other+:5] == queue_seen_q[5*lane+:5])
          queue_prev[lane]++;
        if (admit_prev_q[other] && bank_prev_q[4*other+:4] == bank_seen_q[4*lane+:4] &&
            int'(rank_prev_q[5*other+:5]) + 1 > bank_slots[lane])
          bank_slots[lane] = int'(rank_prev_q[5*other+:5]) + 1;
        if (admit_prev_q[other] && queue_prev_q[5*other+:5] == queue_seen_q[5*lane+:5])
          queue_pushes[lane]++;
      end

      count[lane] = int'(count_seen_q[5*bank_seen_q[4*lane+:4]+:5]);
      level[lane] = int'(level_seen_q[5*queue_seen_q[5*lane+:5]+:5]);
      if (valid_seen_q[lane] && !adm_out_valid[lane]) refused++;
    end
  end

  // ===========================================================================
  // Admission rule
  // ===========================================================================

  // Each check as a margin: zero or more admits, and the value one below
  // the smallest admitting value is exactly -1
  int margin[LANES][CHECKS];
  bit rule_admit[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      margin[lane][CHECK_XQ_ROOM] = XQ_DEPTH - 1 - (count[lane] + bank_prev[lane] +
                                                     bank_rank[lane]);
      margin[lane][CHECK_XQ_PUSH] = XQ_PUSH_MAX - 1 - bank_rank[lane];
      margin[lane][CHECK_FQ_ROOM] = FQ_DEPTH - 1 - (level[lane] + queue_prev[lane] +
                                                     queue_rank[lane]);
      rule_admit[lane] = 1'b1;
      for (int check = 0; check < CHECKS; check++) begin
        if (margin[lane][check] < 0) rule_admit[lane] = 1'b0;
      end
    end
  end

  // Offers at the boundary of one check, every other check passing. Benches
  // read these tallies to show that a directed case reached the boundary.
  int edge_admitted[CHECKS];
  int edge_refused [CHECKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int check = 0; check < CHECKS; check++) begin
        edge_admitted[check] <= 0;
        edge_refused[check]  <= 0;
      end
    end else begin
      for (int check = 0; check < CHECKS; check++) begin
        int admitted;
        int refused_here;
        admitted     = 0;
        refused_here = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          bit others;
          others = 1'b1;
          for (int other = 0; other < CHECKS; other++) begin
            if (other != check && margin[lane][other] < 0) others = 1'b0;
          end
          if (valid_seen_q[lane] && others) begin
            if (margin[lane][check] == 0) admitted++;
            if (margin[lane][check] == -1) refused_here++;
          end
        end
        edge_admitted[check] <= edge_admitted[check] + admitted;
        edge_refused[check]  <= edge_refused[check] + refused_here;
      end
    end
  end

  // ===========================================================================
  // Per-lane properties
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    a_adm_requested :
    assert property (adm_out_valid[lane] |-> valid_seen_q[lane])
    else $error("a_adm_requested: lane %0d admitted without a request", lane);

    a_adm_pass :
    assert property (adm_out_valid[lane] |->
                     adm_out_bank[4*lane+:4] == bank_seen_q[4*lane+:4] &&
                     adm_out_pay[PAY_W*lane+:PAY_W] == pay_seen_q[PAY_W*lane+:PAY_W])
    else $error("a_adm_pass: lane %0d bank or payload changed", lane);

    a_adm_rank :
    assert property (adm_out_valid[lane] |->
                     int'(adm_out_rank[RANK_W*lane+:RANK_W]) == bank_rank[lane])
    else
      $error(
          "a_adm_rank: lane %0d rank %0d, %0d earlier lanes of its bank",
          lane,
          adm_out_rank[RANK_W*lane+:RANK_W],
          bank_rank[lane]
      );

    a_adm_limits :
    assert property (adm_out_valid[lane] |->
                     bank_rank[lane] < XQ_PUSH_MAX &&
                     bank_admitted[lane] < XQ_PUSH_MAX)
    else $error("a_adm_limits: lane %0d past the write slots", lane);

    a_adm_room :
    assert property (adm_out_valid[lane] |->
                     count[lane] + bank_prev[lane] + bank_rank[lane] < XQ_DEPTH &&
                     level[lane] + queue_prev[lane] + queue_rank[lane] < FQ_DEPTH)
    else
      $error(
          "a_adm_room: lane %0d without room, count %0d level %0d reserves %0d %0d",
          lane,
          count[lane],
          level[lane],
          bank_prev[lane],
          queue_prev[lane]
      );

    // The places the lane takes behind the pushes of the cycle before
    a_adm_place :
    assert property (adm_out_valid[lane] |->
                     bank_slots[lane] <= bank_prev[lane] &&
                     queue_pushes[lane] <= queue_prev[lane] &&
                     count[lane] + bank_slots[lane] + bank_rank[lane] < XQ_DEPTH &&
                     level[lane] + queue_pushes[lane] + queue_admitted[lane] < FQ_DEPTH)
    else
      $error(
          "a_adm_place: lane %0d count %0d slots %0d level %0d pushes %0d",
          lane,
          count[lane],
          bank_slots[lane],
          level[lane],
          queue_pushes[lane]
      );

    a_adm_exact :
    assert property (valid_seen_q[lane] |-> adm_out_valid[lane] == rule_admit[lane])
    else
      $error(
          "a_adm_exact: lane %0d %s, rule %s, count %0d level %0d ranks %0d %0d reserves %0d %0d",
          lane,
          adm_out_valid[lane] ? "admitted" : "refused",
          rule_admit[lane] ? "admits" : "refuses",
          count[lane],
          level[lane],
          bank_rank[lane],
          queue_rank[lane],
          bank_prev[lane],
          queue_prev[lane]
      );

  end

  // ===========================================================================
  // Refusal count
  // ===========================================================================

  a_adm_drop_count :
  assert property (1'b1 |=> int'(adm_drop_cnt) == $past(refused))
  else $error("a_adm_drop_count: drop count %0d, %0d refused", adm_drop_cnt, $past(refused));

endmodule

bind sx_itr_adm sx_itr_adm_chk #(
    .LANES      (LANES),
    .PAY_W      (PAY_W),
    .XQ_PUSH_MAX(XQ_PUSH_MAX),
    .XQ_DEPTH   (XQ_DEPTH),
    .FQ_DEPTH   (FQ_DEPTH)
) u_sx_itr_adm_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .adm_in_valid (adm_in_valid),
    .adm_in_bank  (adm_in_bank),
    .adm_in_queue (adm_in_queue),
    .adm_in_pay   (adm_in_pay),
    .xq_count     (xq_count),
    .dat_fq_level (dat_fq_level),
    .adm_out_valid(adm_out_valid),
    .adm_out_bank (adm_out_bank),
    .adm_out_rank (adm_out_rank),
    .adm_out_pay  (adm_out_pay),
    .adm_drop_cnt (adm_drop_cnt)
);
