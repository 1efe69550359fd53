// =============================================================================
// sx_itr_adm_fv.sv : admission write slots and room proof
// =============================================================================

module sx_itr_adm_fv #(
    parameter LANES = 12,
    parameter PAY_W = 2
) (
    input logic                   clk,
    input logic [      LANES-1:0] adm_in_valid,
    input logic [    LANES*4-1:0] adm_in_bank,
    input logic [    LANES*5-1:0] adm_in_queue,
    input logic [LANES*PAY_W-1:0] adm_in_pay,
    input logic [       16*5-1:0] xq_count,
    input logic [       32*5-1:0] dat_fq_level
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // Write slots and queue depths of the engine count that LANES stands for,
  // as sx_itr takes them
  // verilog_format: off
  localparam RANK_W      = 5;
  localparam ENG_INDEX   = (LANES / 3 < 1) ? 0 : (LANES / 3 > 8) ? 7 : LANES / 3 - 1;
  localparam XQ_PUSH_MAX = {24'd0, SX_XQ_PUSH_TABLE[8*ENG_INDEX+:8]};
  localparam XQ_DEPTH    = {24'd0, SX_XQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  localparam FQ_DEPTH    = {24'd0, SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic [       LANES-1:0] adm_out_valid;
  logic [     LANES*4-1:0] adm_out_bank;
  logic [LANES*RANK_W-1:0] adm_out_rank;
  logic [ LANES*PAY_W-1:0] adm_out_pay;
  logic [             4:0] adm_drop_cnt;

  sx_itr_adm #(
      .LANES      (LANES),
      .PAY_W      (PAY_W),
      .XQ_PUSH_MAX(XQ_PUSH_MAX),
      .XQ_DEPTH   (XQ_DEPTH),
      .FQ_DEPTH   (FQ_DEPTH)
  ) u_dut (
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
  // Legal inputs
  // ===========================================================================

  always @* begin : p_legal
    integer b;
    integer q;

    for (b = 0; b < 16; b = b + 1) begin
      assume (xq_count[5*b+:5] <= XQ_DEPTH);
    end
    for (q = 0; q < 32; q = q + 1) begin
      assume (dat_fq_level[5*q+:5] <= FQ_DEPTH);
    end
    if (!rst_n) begin
      assume (adm_in_valid == {LANES{1'b0}});
    end
  end

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================

  // Requests and occupancies as the admission stage saw them, the decisions
  // one cycle later, and the requests and decisions of the cycle before
  logic [      LANES-1:0] valid_rk_q;
  logic [    LANES*4-1:0] bank_rk_q;
  logic [    LANES*5-1:0] queue_rk_q;
  logic [LANES*PAY_W-1:0] pay_rk_q;
  logic [      LANES-1:0] valid_ad_q;
  logic [    LANES*4-1:0] bank_ad_q;
  logic [    LANES*5-1:0] queue_ad_q;
  logic [LANES*PAY_W-1:0] pay_ad_q;
  logic [       16*5-1:0] xq_count_ad_q;
  logic [       32*5-1:0] fq_level_ad_q;
  logic [      LANES-1:0] valid_pv_q;
  logic [    LANES*4-1:0] bank_pv_q;
  logic [    LANES*5-1:0] queue_pv_q;
  logic [      LANES-1:0] admit_pv_q;
  logic [LANES*RANK_W-1:0] rank_pv_q;
  logic [            4:0] refused_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_rk_q <= {LANES{1'b0}};
      valid_ad_q <= {LANES{1'b0}};
      valid_pv_q <= {LANES{1'b0}};
      admit_pv_q <= {LANES{1'b0}};
    end else begin
      valid_rk_q <= adm_in_valid;
      valid_ad_q <= valid_rk_q;
      valid_pv_q <= valid_ad_q;
      admit_pv_q <= adm_out_valid;
    end
    bank_rk_q     <= adm_in_bank;
    queue_rk_q    <= adm_in_queue;
    pay_rk_q      <= adm_in_pay;
    bank_ad_q     <= bank_rk_q;
    queue_ad_q    <= queue_rk_q;
    pay_ad_q      <= pay_rk_q;
    bank_pv_q     <= bank_ad_q;
    queue_pv_q    <= queue_ad_q;
    rank_pv_q     <= adm_out_rank;
    xq_count_ad_q <= xq_count;
    fq_level_ad_q <= dat_fq_level;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Offers on the last admitting and first refusing value of each check, the
  // room checks with a reserve from the cycle before
  reg xq_slot_admitted;
  reg xq_slot_refused;
  reg xq_room_admitted;
  reg xq_room_refused;
  reg fq_room_admitted;
  reg fq_room_refused;
  reg fq_many_admitted;

  // Every requested lane is admitted exactly when the rule admits it, with
  // the occupancies the admission stage saw and the requests of the cycle
  // before as reserve. Every admitted lane also fits the slots the previous
  // decisions really used, which is the form the queue proofs assume. Sums
  // are taken as integers, so no field width can wrap them.
  always @* begin : p_admitted
    integer i;
    integer j;
    integer bank_rank;
    integer queue_rank;
    integer queue_admitted;
    integer bank_admitted;
    integer bank_prev;
    integer queue_prev;
    integer bank_slots_prev;
    integer queue_pushes_prev;
    integer count;
    integer level;
    integer xq_place;
    integer fq_place;
    reg     slot_ok;
    reg     xq_room;
    reg     fq_room;
    reg     rule;

    xq_slot_admitted = 1'b0;
    xq_slot_refused  = 1'b0;
    xq_room_admitted = 1'b0;
    xq_room_refused  = 1'b0;
    fq_room_admitted = 1'b0;
    fq_room_refused  = 1'b0;
    fq_many_admitted = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      bank_rank         = 0;
      queue_rank        = 0;
      queue_admitted    = 0;
      bank_admitted     = 0;
      bank_prev         = 0;
      queue_prev        = 0;
      bank_slots_prev   = 0;
      queue_pushes_prev = 0;
      for (j = 0; j < i; j = j + 1) begin
        if (valid_ad_q[j] && bank_ad_q[4*j+:4] == bank_ad_q[4*i+:4]) begin
          bank_rank = bank_rank + 1;
        end
        if (valid_ad_q[j] && queue_ad_q[5*j+:5] == queue_ad_q[5*i+:5]) begin
          queue_rank = queue_rank + 1;
        end
        if (adm_out_valid[j] && queue_ad_q[5*j+:5] == queue_ad_q[5*i+:5]) begin
          queue_admitted = queue_admitted + 1;
        end
        if (adm_out_valid[j] && adm_out_bank[4*j+:4] == adm_out_bank[4*i+:4]) begin
          bank_admitted = bank_admitted + 1;
        end
      end

      // Reserve of the cycle before, requested and really pushed
      for (j = 0; j < LANES; j = j + 1) begin
        if (valid_pv_q[j] && bank_pv_q[4*j+:4] == bank_ad_q[4*i+:4]) begin
          bank_prev = bank_prev + 1;
        end
        if (valid_pv_q[j] && queue_pv_q[5*j+:5] == queue_ad_q[5*i+:5]) begin
          queue_prev = queue_prev + 1;
        end
        if (admit_pv_q[j] && bank_pv_q[4*j+:4] == bank_ad_q[4*i+:4] &&
            rank_pv_q[RANK_W*j+:RANK_W] + 1 > bank_slots_prev) begin
          bank_slots_prev = rank_pv_q[RANK_W*j+:RANK_W] + 1;
        end
        if (admit_pv_q[j] && queue_pv_q[5*j+:5] == queue_ad_q[5*i+:5]) begin
          queue_pushes_prev = queue_pushes_prev + 1;
        end
      end

      count    = xq_count_ad_q[5*bank_ad_q[4*i+:4]+:5];
      level    = fq_level_ad_q[5*queue_ad_q[5*i+:5]+:5];
      xq_place = count + bank_prev + bank_rank;
      fq_place = level + queue_prev + queue_rank;
      slot_ok  = bank_rank < XQ_PUSH_MAX;
      xq_room  = xq_place < XQ_DEPTH;
      fq_room  = fq_place < FQ_DEPTH;
      rule     = valid_ad_q[i] && slot_ok && xq_room && fq_room;

      if (valid_ad_q[i] && xq_room && fq_room) begin
        if (bank_rank == XQ_PUSH_MAX - 1 && adm_out_valid[i]) begin
          xq_slot_admitted = 1'b1;
        end
        if (bank_rank == XQ_PUSH_MAX && !adm_out_valid[i]) begin
          xq_slot_refused = 1'b1;
        end
      end
      if (valid_ad_q[i] && slot_ok && fq_room && bank_prev != 0) begin
        if (xq_place == XQ_DEPTH - 1 && adm_out_valid[i]) begin
          xq_room_admitted = 1'b1;
        end
        if (xq_place == XQ_DEPTH && !adm_out_valid[i]) begin
          xq_room_refused = 1'b1;
        end
      end
      if (valid_ad_q[i] && slot_ok && xq_room && queue_prev != 0) begin
        if (fq_place == FQ_DEPTH - 1 && adm_out_valid[i]) begin
          fq_room_admitted = 1'b1;
        end
        if (fq_place == FQ_DEPTH && !adm_out_valid[i]) begin
          fq_room_refused = 1'b1;
        end
      end
      if (adm_out_valid[i] && queue_admitted >= 5) begin
        fq_many_admitted = 1'b1;
      end

      if (rst_n) begin
        assert (!adm_out_valid[i] || valid_ad_q[i]);
        assert (!valid_ad_q[i] || adm_out_valid[i] == rule);
        if (adm_out_valid[i]) begin
          // Pass-through and rank
          assert (adm_out_bank[4*i+:4] == bank_ad_q[4*i+:4]);
          assert (adm_out_pay[PAY_W*i+:PAY_W] == pay_ad_q[PAY_W*i+:PAY_W]);
          assert (adm_out_rank[RANK_W*i+:RANK_W] == bank_rank);

          // Write slots of the bank FIFO
          assert (bank_rank < XQ_PUSH_MAX);
          assert (bank_admitted < XQ_PUSH_MAX);

          // Room against the requests of the cycle before
          assert (count + bank_prev + bank_rank < XQ_DEPTH);
          assert (level + queue_prev + queue_rank < FQ_DEPTH);

          // Room against the pushes of the cycle before, as the queues take it
          assert (bank_slots_prev <= bank_prev);
          assert (queue_pushes_prev <= queue_prev);
          assert (count + bank_slots_prev + bank_rank < XQ_DEPTH);
          assert (level + queue_pushes_prev + queue_admitted < FQ_DEPTH);
        end
      end
    end
  end

  always @(posedge clk) begin : p_refused
    integer i;
    integer total;

    total = 0;
    for (i = 0; i < LANES; i = i + 1) begin
      total = total + (valid_ad_q[i] && !adm_out_valid[i]);
    end
    refused_q <= rst_n ? total : 0;
  end

  always @* begin
    if (rst_n) begin
      a_drop_count : assert (adm_drop_cnt == refused_q);
      c_full_bank : cover (adm_out_valid == {LANES{1'b1}});
      c_refused : cover (adm_out_valid != valid_ad_q && adm_out_valid != 0);
      c_xq_slot_admitted : cover (xq_slot_admitted);
      c_xq_slot_refused : cover (xq_slot_refused);
      c_xq_room_admitted : cover (xq_room_admitted);
      c_xq_room_refused : cover (xq_room_refused);
      c_fq_room_admitted : cover (fq_room_admitted);
      c_fq_room_refused : cover (fq_room_refused);
      c_fq_many_admitted : cover (fq_many_admitted);
    end
  end

endmodule
