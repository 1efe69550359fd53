// =============================================================================
// tb_sx_itr_adm.sv : admission at its room and write slot limits
// =============================================================================

module tb_sx_itr_adm #(
    parameter DEC_ENGINES = 4
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam int LANES         = 3 * DEC_ENGINES;
  localparam int PAY_W         = 61;
  localparam int RANK_W        = 5;
  localparam int RANDOM_CYCLES = 20000;
  localparam int ENG_INDEX     = DEC_ENGINES - 1;
  localparam int XQ_PUSH_MAX   = int'(SX_XQ_PUSH_TABLE[8*ENG_INDEX+:8]);
  localparam int XQ_DEPTH      = int'(SX_XQ_DEPTH_TABLE[8*ENG_INDEX+:8]);
  localparam int FQ_DEPTH      = int'(SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]);
  localparam int ROOM_LANES    = LANES < 16 ? LANES : 16;
  // verilog_format: on

  // Limits in the order of the checker tallies
  localparam string LIMIT_NAME[3] = '{"FIFO room", "FIFO write slots", "flip queue room"};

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
  logic [       32*5-1:0] dat_fq_level;
  wire  [      LANES-1:0] adm_out_valid;
  wire  [    LANES*4-1:0] adm_out_bank;
  wire  [    LANES*5-1:0] adm_out_rank;
  wire  [LANES*PAY_W-1:0] adm_out_pay;
  wire  [            4:0] adm_drop_cnt;

  sx_itr_adm #(
      .LANES      (LANES),
      .PAY_W      (PAY_W),
      .XQ_PUSH_MAX(XQ_PUSH_MAX),
      .XQ_DEPTH   (XQ_DEPTH),
      .FQ_DEPTH   (FQ_DEPTH)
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
  // admission stage sees one cycle later. Offers are driven on consecutive
  // cycles, so the offer before is the reserve of each.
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

  // The reserves count every valid lane of the offer before, admitted or not
  function automatic bit rule(offer_t previous, offer_t offer, int lane);
    int bank_rank;
    int queue_rank;
    int bank_prev;
    int queue_prev;
    int xq_place;
    int fq_place;
    bank_rank  = 0;
    queue_rank = 0;
    bank_prev  = 0;
    queue_prev = 0;
    for (int other = 0; other < lane; other++) begin
      if (offer.valid[other] && offer.bank[other] == offer.bank[lane]) bank_rank++;
      if (offer.valid[other] && offer.queue[other] == offer.queue[lane]) queue_rank++;
    end
    for (int other = 0; other < LANES; other++) begin
      if (previous.valid[other] && previous.bank[other] == offer.bank[lane]) bank_prev++;
      if (previous.valid[other] && previous.queue[other] == offer.queue[lane]) queue_prev++;
    end
    xq_place = offer.count[offer.bank[lane]] + bank_prev + bank_rank;
    fq_place = offer.level[offer.queue[lane]] + queue_prev + queue_rank;
    return offer.valid[lane] && bank_rank < XQ_PUSH_MAX && xq_place < XQ_DEPTH &&
        fq_place < FQ_DEPTH;
  endfunction

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // A case is an offer and the offer of the cycle before it, which is idle
  // unless the case sets a reserve
  function automatic void add_case(offer_t previous, offer_t offer);
    offers.push_back(previous);
    offers.push_back(offer);
  endfunction

  // k requests of the cycle before on one bank or one queue. Their other
  // fields stay clear of the lanes of the case.
  function automatic offer_t reserve(string label, int requests, int bank, int queue);
    offer_t previous;
    previous = blank({label, " before"});
    for (int lane = 0; lane < requests; lane++) begin
      previous.valid[lane] = 1'b1;
      previous.bank[lane]  = (bank >= 0) ? bank : 15 - lane % 4;
      previous.queue[lane] = (queue >= 0) ? queue : 31 - lane % 4;
    end
    return previous;
  endfunction

  // Each case puts one lane at one check's limit, with every other check
  // passing, on the last admitting value and on the first refusing value.
  // Lanes ahead of the target share its bank or queue so that it has rank r.
  function automatic void directed();
    offer_t previous;
    offer_t offer;
    string  side_name;

    // Correction FIFO room, every rank below the write slots, count at the
    // limit, with no reserve and with k requests to the bank the cycle
    // before (past the write slots too, so refused requests count)
    for (int requests = 0; requests <= LANES; requests++) begin
      for (int rank = 0; rank < XQ_PUSH_MAX; rank++) begin
        if (requests + rank > XQ_DEPTH - 1) continue;
        for (int side = 0; side < 2; side++) begin
          side_name = side ? "refused" : "admitted";
          offer = blank($sformatf("fifo room reserve %0d rank %0d %s", requests, rank, side_name));
          for (int lane = 0; lane <= rank; lane++) begin
            offer.valid[lane] = 1'b1;
            offer.bank[lane]  = 7;
          end
          offer.count[7]     = XQ_DEPTH - 1 - requests - rank + side;
          offer.target       = rank;
          offer.target_admit = !side;
          add_case(reserve(offer.label, requests, 7, -1), offer);
        end
      end
    end

    // Flip queue room, every rank the lanes allow, level at the limit, with
    // no reserve and with k requests to the queue the cycle before
    for (int requests = 0; requests <= LANES; requests++) begin
      for (int rank = 0; rank < LANES; rank++) begin
        if (requests + rank > FQ_DEPTH - 1) continue;
        for (int side = 0; side < 2; side++) begin
          side_name = side ? "refused" : "admitted";
          offer = blank($sformatf("flip queue room reserve %0d rank %0d %s", requests, rank,
                                  side_name));
          for (int lane = 0; lane <= rank; lane++) begin
            offer.valid[lane] = 1'b1;
            offer.queue[lane] = 19;
          end
          offer.level[19]    = FQ_DEPTH - 1 - requests - rank + side;
          offer.target       = rank;
          offer.target_admit = !side;
          add_case(reserve(offer.label, requests, -1, 19), offer);
        end
      end
    end

    // Write slots, with an empty FIFO: the last admitted rank and the first
    // refused one
    for (int side = 0; side < 2; side++) begin
      offer = blank($sformatf("fifo write slots %s", side ? "refused" : "admitted"));
      for (int lane = 0; lane < XQ_PUSH_MAX + side; lane++) begin
        offer.valid[lane] = 1'b1;
        offer.bank[lane]  = 2;
      end
      offer.target       = XQ_PUSH_MAX - 1 + side;
      offer.target_admit = !side;
      add_case(blank({offer.label, " before"}), offer);
    end

    // Six lanes and more on one empty flip queue with nothing requested the
    // cycle before, every one admitted
    for (int lanes = 6; lanes <= LANES; lanes++) begin
      offer = blank($sformatf("flip queue takes %0d lanes", lanes));
      for (int lane = 0; lane < lanes; lane++) begin
        offer.valid[lane] = 1'b1;
        offer.queue[lane] = 3;
      end
      offer.target       = lanes - 1;
      offer.target_admit = 1'b1;
      add_case(blank({offer.label, " before"}), offer);
    end

    // Every lane on one empty flip queue behind k requests to it the cycle
    // before, ranks below FQ_DEPTH - k admitted and the rest refused
    for (int requests = 1; requests <= LANES; requests++) begin
      for (int side = 0; side < 2; side++) begin
        if (FQ_DEPTH - 1 - requests + side >= LANES) continue;
        offer = blank($sformatf("flip queue %0d lanes behind %0d requests %s", LANES, requests,
                                side ? "refused" : "admitted"));
        offer.valid = '1;
        for (int lane = 0; lane < LANES; lane++) offer.queue[lane] = 3;
        offer.target       = FQ_DEPTH - 1 - requests + side;
        offer.target_admit = !side;
        add_case(reserve(offer.label, requests, -1, 3), offer);
      end
    end

    // A reserve of requests that were all refused themselves
    for (int side = 0; side < 2; side++) begin
      previous = reserve("refused reserve", 6, -1, 5);
      previous.level[5] = FQ_DEPTH;
      offer = blank($sformatf("flip queue behind 6 refused requests %s",
                              side ? "refused" : "admitted"));
      for (int lane = 0; lane <= 2; lane++) begin
        offer.valid[lane] = 1'b1;
        offer.queue[lane] = 5;
      end
      offer.level[5]     = FQ_DEPTH - 1 - 6 - 2 + side;
      offer.target       = 2;
      offer.target_admit = !side;
      add_case(previous, offer);
    end

    // Every lane at both room limits in one cycle, with no reserve and behind
    // one request to each bank and queue. On the refusing side the even lanes
    // find their FIFO one over the limit and the odd lanes their flip queue.
    // Past 16 lanes the banks run out, so only the first 16 lanes take part.
    for (int requests = 0; requests < 2; requests++) begin
      for (int side = 0; side < 2; side++) begin
        offer = blank($sformatf("all lanes at both room limits reserve %0d %s", requests,
                                side ? "refused" : "admitted"));
        for (int lane = 0; lane < ROOM_LANES; lane++) begin
          offer.valid[lane]     = 1'b1;
          offer.bank[lane]      = lane;
          offer.queue[lane]     = 2 * lane + 1;
          offer.count[lane]     = XQ_DEPTH - 1 - requests + (side && lane % 2 == 0);
          offer.level[2*lane+1] = FQ_DEPTH - 1 - requests + (side && lane % 2 == 1);
        end
        previous = blank({offer.label, " before"});
        if (requests != 0) begin
          for (int lane = 0; lane < ROOM_LANES; lane++) begin
            previous.valid[lane] = 1'b1;
            previous.bank[lane]  = lane;
            previous.queue[lane] = 2 * lane + 1;
          end
        end
        add_case(previous, offer);
      end
    end
  endfunction

  // Random offers near the limits, each the reserve of the next
  function automatic void random_offers(int cycles);
    offer_t offer;
    for (int n = 0; n < cycles; n++) begin
      offer = blank("random");
      for (int lane = 0; lane < LANES; lane++) begin
        offer.valid[lane] = $urandom_range(3) != 0;
        offer.bank[lane]  = $urandom_range(3);
        offer.queue[lane] = $urandom_range(4);
      end
      foreach (offer.count[bank]) offer.count[bank] = $urandom_range(XQ_DEPTH - 2);
      foreach (offer.level[queue]) offer.level[queue] = $urandom_range(FQ_DEPTH);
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

  task automatic compare_decision(offer_t previous, offer_t offer);
    int refused_now;
    refused_now = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      bit expect_admit;
      expect_admit = rule(previous, offer, lane);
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
      check(rule(previous, offer, offer.target) == offer.target_admit, {offer.label, " case"},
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
    for (int queue = 0; queue < 32; queue++) dat_fq_level[5*queue+:5] = 5'(offer.level[queue]);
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
      if (n >= 2 && n < total + 2) compare_decision(n >= 3 ? offers[n-3] : idle, offers[n-2]);
      if (n >= 3 && n < total + 3)
        check(int'(adm_drop_cnt) == refused_of[n-3], {offers[n-3].label, " count"},
              $sformatf("drop count %0d, %0d refused", adm_drop_cnt, refused_of[n-3]));
    end

    // Every limit reached on both sides, as the bound checker counted it
    for (int check_index = 0; check_index < 3; check_index++) begin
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
