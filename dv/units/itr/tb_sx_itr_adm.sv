// =============================================================================
// tb_sx_itr_adm.sv : admission at its room and push limits
// =============================================================================

module tb_sx_itr_adm;

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam int LANES         = 12;
  localparam int PAY_W         = 61;
  localparam int RANK_W        = 5;
  localparam int RANDOM_CYCLES = 20000;
  // verilog_format: on

  // Limits in the order of the checker tallies
  localparam string LIMIT_NAME[4] = '{
      "FIFO room",
      "FIFO push limit",
      "flip queue room",
      "flip queue push limit"
  };

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [      LANES-1:0] adm_in_valid;
  logic [    LANES*4-1:0] adm_in_bank;
  logic [    LANES*5-1:0] adm_in_queue;
  logic [LANES*PAY_W-1:0] adm_in_pay;
  logic [       16*5-1:0] xq_count;
  logic [       32*4-1:0] dat_fq_level;
  wire  [      LANES-1:0] adm_out_valid;
  wire  [    LANES*4-1:0] adm_out_bank;
  wire  [    LANES*5-1:0] adm_out_rank;
  wire  [LANES*PAY_W-1:0] adm_out_pay;
  wire  [            4:0] adm_drop_cnt;

  sx_itr_adm #(
      .LANES(LANES),
      .PAY_W(PAY_W)
  ) dut (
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

  // ===========================================================================
  // Offers
  // ===========================================================================

  // One offer is the requests of a cycle and the occupancies that the
  // admission stage sees one cycle later
  typedef struct {
    string           label;
    bit [LANES-1:0]  valid;
    int              bank   [LANES];
    int              queue  [LANES];
    int              count  [16];
    int              level  [32];
    int              target;
    bit              target_admit;
  } offer_t;

  offer_t offers[$];

  function automatic offer_t blank(string label);
    offer_t offer;
    offer.label = label;
    offer.valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      offer.bank[lane]  = lane % 16;
      offer.queue[lane] = lane;
    end
    foreach (offer.count[bank]) offer.count[bank] = 0;
    foreach (offer.level[queue]) offer.level[queue] = 0;
    offer.target       = -1;
    offer.target_admit = 1'b0;
    return offer;
  endfunction

  // ===========================================================================
  // Admission rule of the specification
  // ===========================================================================

  function automatic bit rule(offer_t offer, int lane);
    int bank_rank;
    int queue_rank;
    int xq_place;
    int fq_place;
    bank_rank  = 0;
    queue_rank = 0;
    for (int other = 0; other < lane; other++) begin
      if (offer.valid[other] && offer.bank[other] == offer.bank[lane]) bank_rank++;
      if (offer.valid[other] && offer.queue[other] == offer.queue[lane]) queue_rank++;
    end
    xq_place = offer.count[offer.bank[lane]] + SX_XQ_PUSH_MAX + bank_rank;
    fq_place = offer.level[offer.queue[lane]] + SX_FQ_PUSH_MAX + queue_rank;
    return offer.valid[lane] && bank_rank < SX_XQ_PUSH_MAX && xq_place < SX_XQ_DEPTH &&
        queue_rank < SX_FQ_PUSH_MAX && fq_place < SX_FQ_DEPTH;
  endfunction

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // Each case puts one lane at one check's limit, with every other check
  // passing, on the last admitting value and on the first refusing value.
  // Lanes ahead of the target share its bank or queue so that it has rank r.
  function automatic void directed();
    offer_t offer;

    // Correction FIFO room, rank 0 to 5, count at the limit
    for (int rank = 0; rank < SX_XQ_PUSH_MAX; rank++) begin
      for (int side = 0; side < 2; side++) begin
        offer = blank($sformatf("fifo room rank %0d %s", rank, side ? "refused" : "admitted"));
        for (int lane = 0; lane <= rank; lane++) begin
          offer.valid[lane] = 1'b1;
          offer.bank[lane]  = 7;
        end
        offer.count[7]     = SX_XQ_DEPTH - 1 - SX_XQ_PUSH_MAX - rank + side;
        offer.target       = rank;
        offer.target_admit = !side;
        offers.push_back(offer);
      end
    end

    // Flip queue room, queue rank 0 to 4, level at the limit
    for (int rank = 0; rank < SX_FQ_PUSH_MAX; rank++) begin
      for (int side = 0; side < 2; side++) begin
        offer = blank($sformatf("flip queue room rank %0d %s", rank,
                                side ? "refused" : "admitted"));
        for (int lane = 0; lane <= rank; lane++) begin
          offer.valid[lane] = 1'b1;
          offer.queue[lane] = 19;
        end
        offer.level[19]    = SX_FQ_DEPTH - 1 - SX_FQ_PUSH_MAX - rank + side;
        offer.target       = rank;
        offer.target_admit = !side;
        offers.push_back(offer);
      end
    end

    // Push limits, with an empty FIFO and queue: the last admitted rank and
    // the first refused one
    for (int side = 0; side < 2; side++) begin
      offer = blank($sformatf("fifo push limit %s", side ? "refused" : "admitted"));
      for (int lane = 0; lane < SX_XQ_PUSH_MAX + side; lane++) begin
        offer.valid[lane] = 1'b1;
        offer.bank[lane]  = 2;
      end
      offer.target       = SX_XQ_PUSH_MAX - 1 + side;
      offer.target_admit = !side;
      offers.push_back(offer);
    end
    for (int side = 0; side < 2; side++) begin
      offer = blank($sformatf("flip queue push limit %s", side ? "refused" : "admitted"));
      for (int lane = 0; lane < SX_FQ_PUSH_MAX + side; lane++) begin
        offer.valid[lane] = 1'b1;
        offer.queue[lane] = 3;
      end
      offer.target       = SX_FQ_PUSH_MAX - 1 + side;
      offer.target_admit = !side;
      offers.push_back(offer);
    end

    // Every lane at both room limits in one cycle. On the refusing side the
    // even lanes find their FIFO one over the limit and the odd lanes their
    // flip queue.
    for (int side = 0; side < 2; side++) begin
      offer = blank($sformatf("all lanes at both room limits %s", side ? "refused" : "admitted"));
      offer.valid = '1;
      for (int lane = 0; lane < LANES; lane++) begin
        offer.bank[lane]      = lane;
        offer.queue[lane]     = 2 * lane + 1;
        offer.count[lane]     = SX_XQ_DEPTH - 1 - SX_XQ_PUSH_MAX + (side && lane % 2 == 0);
        offer.level[2*lane+1] = SX_FQ_DEPTH - 1 - SX_FQ_PUSH_MAX + (side && lane % 2 == 1);
      end
      offers.push_back(offer);
    end
  endfunction

  // Random offers near the limits
  function automatic void random_offers(int cycles);
    offer_t offer;
    for (int n = 0; n < cycles; n++) begin
      offer = blank("random");
      for (int lane = 0; lane < LANES; lane++) begin
        offer.valid[lane] = $urandom_range(3) != 0;
        offer.bank[lane]  = $urandom_range(3);
        offer.queue[lane] = $urandom_range(4);
      end
      foreach (offer.count[bank]) offer.count[bank] = $urandom_range(SX_XQ_DEPTH - 2);
      foreach (offer.level[queue]) offer.level[queue] = $urandom_range(SX_FQ_DEPTH);
      offers.push_back(offer);
    end
  endfunction

  // ===========================================================================
  // Drive and compare
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string label, string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s %s", label, detail);
    end
  endtask

  // Requests sampled at edge n, occupancies at edge n + 1,
  // decision out after edge n + 2 and refusal count after edge n + 3
  int refused_of[$];

  task automatic compare_decision(offer_t offer);
    int refused_now;
    refused_now = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      bit expect_admit;
      expect_admit = rule(offer, lane);
      check(adm_out_valid[lane] === expect_admit, offer.label, $sformatf(
            "lane %0d %s, expected %s", lane, adm_out_valid[lane] ? "admitted" : "refused",
            expect_admit ? "admitted" : "refused"));
      if (offer.valid[lane] && !expect_admit) refused_now++;
      if (adm_out_valid[lane])
        check(adm_out_pay[PAY_W*lane+:PAY_W] === PAY_W'(lane * 977 + 5) &&
              int'(adm_out_bank[4*lane+:4]) == offer.bank[lane], offer.label,
              $sformatf("lane %0d payload or bank", lane));
    end
    if (offer.target >= 0)
      check(rule(offer, offer.target) == offer.target_admit, {offer.label, " case"},
            "the case is not on its intended side of the limit");
    refused_of.push_back(refused_now);
  endtask

  task automatic drive(offer_t offer, bit on);
    for (int lane = 0; lane < LANES; lane++) begin
      adm_in_bank[4*lane+:4]         = 4'(offer.bank[lane]);
      adm_in_queue[5*lane+:5]        = 5'(offer.queue[lane]);
      adm_in_pay[PAY_W*lane+:PAY_W]  = PAY_W'(lane * 977 + 5);
    end
    adm_in_valid = on ? offer.valid : '0;
  endtask

  task automatic occupancies(offer_t offer);
    for (int bank = 0; bank < 16; bank++) xq_count[5*bank+:5] = 5'(offer.count[bank]);
    for (int queue = 0; queue < 32; queue++) dat_fq_level[4*queue+:4] = 4'(offer.level[queue]);
  endtask

  initial begin
    offer_t idle;
    int     total;
    directed();
    random_offers(RANDOM_CYCLES);
    idle         = blank("idle");
    adm_in_valid = '0;
    adm_in_bank  = '0;
    adm_in_queue = '0;
    adm_in_pay   = '0;
    occupancies(idle);
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    total = offers.size();
    for (int n = 0; n < total + 4; n++) begin
      @(posedge clk);
      #0.5;
      if (n < total) drive(offers[n], 1'b1);
      else drive(idle, 1'b0);
      if (n >= 1 && n <= total) occupancies(offers[n-1]);
      else occupancies(idle);
      if (n >= 2 && n < total + 2) compare_decision(offers[n-2]);
      if (n >= 3 && n < total + 3)
        check(int'(adm_drop_cnt) == refused_of[n-3], {offers[n-3].label, " count"},
              $sformatf("drop count %0d, %0d refused", adm_drop_cnt, refused_of[n-3]));
    end

    // Every limit reached on both sides, as the bound checker counted it
    for (int check_index = 0; check_index < 4; check_index++) begin
      check(dut.u_sx_itr_adm_chk.edge_admitted[check_index] > 0 &&
            dut.u_sx_itr_adm_chk.edge_refused[check_index] > 0,
            {LIMIT_NAME[check_index], " reached"}, $sformatf(
            "%0d admitted and %0d refused at the limit",
            dut.u_sx_itr_adm_chk.edge_admitted[check_index],
            dut.u_sx_itr_adm_chk.edge_refused[check_index]));
      $display("%s: %0d offers admitted on the last value, %0d refused on the first",
               LIMIT_NAME[check_index], dut.u_sx_itr_adm_chk.edge_admitted[check_index],
               dut.u_sx_itr_adm_chk.edge_refused[check_index]);
    end
    $display("%0d offers, %0d passed, %0d failed", total, passed, failed);
    if (failed != 0) $fatal(1, "admission limits failed");
    $finish;
  end

endmodule
