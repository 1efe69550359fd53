// =============================================================================
// sx_itr_adm_fv.sv : admission push limits and room proof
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
    input logic [       32*4-1:0] dat_fq_level
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam RANK_W = 5;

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
      .LANES(LANES),
      .PAY_W(PAY_W)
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
      assume (xq_count[5*b+:5] <= SX_XQ_DEPTH);
    end
    for (q = 0; q < 32; q = q + 1) begin
      assume (dat_fq_level[4*q+:4] <= SX_FQ_DEPTH);
    end
    if (!rst_n) begin
      assume (adm_in_valid == {LANES{1'b0}});
    end
  end

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================

  // Requests and occupancies as the admission stage saw them, and the
  // decisions one cycle later
  logic [      LANES-1:0] valid_rk_q;
  logic [    LANES*4-1:0] bank_rk_q;
  logic [    LANES*5-1:0] queue_rk_q;
  logic [LANES*PAY_W-1:0] pay_rk_q;
  logic [      LANES-1:0] valid_ad_q;
  logic [    LANES*4-1:0] bank_ad_q;
  logic [    LANES*5-1:0] queue_ad_q;
  logic [LANES*PAY_W-1:0] pay_ad_q;
  logic [       16*5-1:0] xq_count_ad_q;
  logic [       32*4-1:0] fq_level_ad_q;
  logic [            4:0] refused_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_rk_q <= {LANES{1'b0}};
      valid_ad_q <= {LANES{1'b0}};
    end else begin
      valid_rk_q <= adm_in_valid;
      valid_ad_q <= valid_rk_q;
    end
    bank_rk_q     <= adm_in_bank;
    queue_rk_q    <= adm_in_queue;
    pay_rk_q      <= adm_in_pay;
    bank_ad_q     <= bank_rk_q;
    queue_ad_q    <= queue_rk_q;
    pay_ad_q      <= pay_rk_q;
    xq_count_ad_q <= xq_count;
    fq_level_ad_q <= dat_fq_level;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Offers on the last admitting and first refusing value of a room limit
  reg xq_room_admitted;
  reg xq_room_refused;
  reg fq_room_admitted;
  reg fq_room_refused;

  // Every admitted lane is checked against the occupancy the admission stage
  // saw, which the queue proofs assume, and every requested lane is admitted
  // exactly when the rule admits it. Sums are taken as integers, so no field
  // width can wrap them.
  always @* begin : p_admitted
    integer i;
    integer j;
    integer bank_rank;
    integer queue_rank;
    integer queue_admitted;
    integer bank_admitted;
    integer count;
    integer level;
    integer xq_place;
    integer fq_place;
    reg     push_ok;
    reg     xq_room;
    reg     fq_room;
    reg     rule;

    xq_room_admitted = 1'b0;
    xq_room_refused  = 1'b0;
    fq_room_admitted = 1'b0;
    fq_room_refused  = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      bank_rank      = 0;
      queue_rank     = 0;
      queue_admitted = 0;
      bank_admitted  = 0;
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
      count    = xq_count_ad_q[5*bank_ad_q[4*i+:4]+:5];
      level    = fq_level_ad_q[4*queue_ad_q[5*i+:5]+:4];
      xq_place = count + SX_XQ_PUSH_MAX + bank_rank;
      fq_place = level + SX_FQ_PUSH_MAX + queue_rank;
      push_ok  = valid_ad_q[i] && bank_rank < SX_XQ_PUSH_MAX && queue_rank < SX_FQ_PUSH_MAX;
      xq_room  = xq_place < SX_XQ_DEPTH;
      fq_room  = fq_place < SX_FQ_DEPTH;
      rule     = push_ok && xq_room && fq_room;

      if (push_ok && fq_room && xq_place == SX_XQ_DEPTH - 1 && adm_out_valid[i]) begin
        xq_room_admitted = 1'b1;
      end
      if (push_ok && fq_room && xq_place == SX_XQ_DEPTH && !adm_out_valid[i]) begin
        xq_room_refused = 1'b1;
      end
      if (push_ok && xq_room && fq_place == SX_FQ_DEPTH - 1 && adm_out_valid[i]) begin
        fq_room_admitted = 1'b1;
      end
      if (push_ok && xq_room && fq_place == SX_FQ_DEPTH && !adm_out_valid[i]) begin
        fq_room_refused = 1'b1;
      end

      if (rst_n) begin
        assert (!adm_out_valid[i] || valid_ad_q[i]);
        assert (!valid_ad_q[i] || adm_out_valid[i] == rule);
        if (adm_out_valid[i]) begin
          // Pass-through and rank
          assert (adm_out_bank[4*i+:4] == bank_ad_q[4*i+:4]);
          assert (adm_out_pay[PAY_W*i+:PAY_W] == pay_ad_q[PAY_W*i+:PAY_W]);
          assert (adm_out_rank[RANK_W*i+:RANK_W] == bank_rank);

          // Per-cycle push limits
          assert (bank_rank < SX_XQ_PUSH_MAX);
          assert (bank_admitted < SX_XQ_PUSH_MAX);
          assert (queue_admitted < SX_FQ_PUSH_MAX);

          // Room in the bank FIFO and the flip queue
          assert (count + SX_XQ_PUSH_MAX + bank_rank < SX_XQ_DEPTH);
          assert (level + SX_FQ_PUSH_MAX + queue_admitted < SX_FQ_DEPTH);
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
      c_xq_room_admitted : cover (xq_room_admitted);
      c_xq_room_refused : cover (xq_room_refused);
      c_fq_room_admitted : cover (fq_room_admitted);
      c_fq_room_refused : cover (fq_room_refused);
    end
  end

endmodule
