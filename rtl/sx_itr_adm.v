// =============================================================================
// sx_itr_adm.v : correction ranking and admission
// =============================================================================

module sx_itr_adm #(
    parameter LANES       = 12,
    parameter PAY_W       = 61,
    parameter XQ_PUSH_MAX = 10,
    parameter XQ_DEPTH    = 18,
    parameter FQ_DEPTH    = 20
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      LANES-1:0] adm_in_valid,
    input  wire [    LANES*4-1:0] adm_in_bank,
    input  wire [    LANES*5-1:0] adm_in_queue,
    input  wire [LANES*PAY_W-1:0] adm_in_pay,
    input  wire [       16*5-1:0] xq_count,
    input  wire [       32*5-1:0] dat_fq_level,
    output wire [      LANES-1:0] adm_out_valid,
    output wire [    LANES*4-1:0] adm_out_bank,
    output wire [    LANES*5-1:0] adm_out_rank,
    output wire [LANES*PAY_W-1:0] adm_out_pay,
    output wire [            4:0] adm_drop_cnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sx_geom.vh"
  `include "sx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam RANK_W = 5;
  localparam POS_W  = 7;
  // verilog_format: on

  // ===========================================================================
  // Rank stage
  // ===========================================================================

  reg [LANES*RANK_W-1:0] bank_rank_m2;
  reg [LANES*RANK_W-1:0] queue_rank_m2;
  reg [LANES*RANK_W-1:0] bank_prev_m2;
  reg [LANES*RANK_W-1:0] queue_prev_m2;

  reg [       LANES-1:0] valid_rk;
  reg [     LANES*4-1:0] bank_rk;
  reg [     LANES*5-1:0] queue_rk;

  always @* begin : p_rank
    integer i;
    integer j;

    bank_rank_m2  = {LANES * RANK_W{1'b0}};
    queue_rank_m2 = {LANES * RANK_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < i; j = j + 1) begin
        if (adm_in_valid[j] && adm_in_bank[4*j+:4] == adm_in_bank[4*i+:4]) begin
          bank_rank_m2[RANK_W*i+:RANK_W] = bank_rank_m2[RANK_W*i+:RANK_W] + 1'b1;
        end
        if (adm_in_valid[j] && adm_in_queue[5*j+:5] == adm_in_queue[5*i+:5]) begin
          queue_rank_m2[RANK_W*i+:RANK_W] = queue_rank_m2[RANK_W*i+:RANK_W] + 1'b1;
        end
      end
    end
  end

  // Requests of the cycle now at admission, per bank and queue of each new
  // lane. Their pushes are missing from the occupancies that the new lanes
  // will be checked against, so they are the reserve.
  always @* begin : p_prev
    integer i;
    integer j;

    bank_prev_m2  = {LANES * RANK_W{1'b0}};
    queue_prev_m2 = {LANES * RANK_W{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        if (valid_rk[j] && bank_rk[4*j+:4] == adm_in_bank[4*i+:4]) begin
          bank_prev_m2[RANK_W*i+:RANK_W] = bank_prev_m2[RANK_W*i+:RANK_W] + 1'b1;
        end
        if (valid_rk[j] && queue_rk[5*j+:5] == adm_in_queue[5*i+:5]) begin
          queue_prev_m2[RANK_W*i+:RANK_W] = queue_prev_m2[RANK_W*i+:RANK_W] + 1'b1;
        end
      end
    end
  end

  reg [LANES*RANK_W-1:0] bank_rank_rk;
  reg [LANES*RANK_W-1:0] queue_rank_rk;
  reg [LANES*RANK_W-1:0] bank_prev_rk;
  reg [LANES*RANK_W-1:0] queue_prev_rk;
  reg [ LANES*PAY_W-1:0] pay_rk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_rk <= {LANES{1'b0}};
    end else begin
      valid_rk <= adm_in_valid;
    end
  end

  always @(posedge clk) begin
    bank_rk       <= adm_in_bank;
    queue_rk      <= adm_in_queue;
    bank_rank_rk  <= bank_rank_m2;
    queue_rank_rk <= queue_rank_m2;
    bank_prev_rk  <= bank_prev_m2;
    queue_prev_rk <= queue_prev_m2;
    pay_rk        <= adm_in_pay;
  end

  // ===========================================================================
  // Admission stage
  // ===========================================================================

  // Occupancies are a cycle old, so each check reserves the requests of the
  // cycle before, admitted or not. Positions are upper bounds and every
  // refusal is conservative. There is no check against the time left in the
  // half-iteration. sx_itr stops elaboration when a correction admitted at
  // the last read step could land after the end of its half-iteration.
  reg [LANES-1:0] admit_rk;
  reg [LANES-1:0] refuse_rk;
  reg [POS_W-1:0] xq_pos;
  reg [POS_W-1:0] fq_pos;
  reg             xq_ok;
  reg             fq_ok;

  always @* begin : p_admit
    integer i;

    admit_rk  = {LANES{1'b0}};
    refuse_rk = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      xq_pos = {2'd0, xq_count[5*bank_rk[4*i+:4]+:5]} + {2'd0, bank_prev_rk[RANK_W*i+:RANK_W]} +
          {2'd0, bank_rank_rk[RANK_W*i+:RANK_W]};
      fq_pos = {2'd0, dat_fq_level[5*queue_rk[5*i+:5]+:5]} + {2'd0, queue_prev_rk[RANK_W*i+:RANK_W]} +
          {2'd0, queue_rank_rk[RANK_W*i+:RANK_W]};
      xq_ok = (bank_rank_rk[RANK_W*i+:RANK_W] < XQ_PUSH_MAX[RANK_W-1:0]) &&
          (xq_pos < XQ_DEPTH[POS_W-1:0]);
      fq_ok = fq_pos < FQ_DEPTH[POS_W-1:0];
      admit_rk[i] = valid_rk[i] && xq_ok && fq_ok;
      refuse_rk[i] = valid_rk[i] && !(xq_ok && fq_ok);
    end
  end

  reg [       LANES-1:0] admit_ad;
  reg [       LANES-1:0] refuse_ad;
  reg [     LANES*4-1:0] bank_ad;
  reg [LANES*RANK_W-1:0] bank_rank_ad;
  reg [ LANES*PAY_W-1:0] pay_ad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_ad  <= {LANES{1'b0}};
      refuse_ad <= {LANES{1'b0}};
    end else begin
      admit_ad  <= admit_rk;
      refuse_ad <= refuse_rk;
    end
  end

  always @(posedge clk) begin
    bank_ad      <= bank_rk;
    bank_rank_ad <= bank_rank_rk;
    pay_ad       <= pay_rk;
  end

  // ===========================================================================
  // Refusal count
  // ===========================================================================

  reg [4:0] drop_sum;
  reg [4:0] drop_cnt_q;

  always @* begin : p_drop_sum
    integer i;

    drop_sum = 5'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      drop_sum = drop_sum + {4'd0, refuse_ad[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_cnt_q <= 5'd0;
    end else begin
      drop_cnt_q <= drop_sum;
    end
  end

  assign adm_out_valid = admit_ad;
  assign adm_out_bank  = bank_ad;
  assign adm_out_rank  = bank_rank_ad;
  assign adm_out_pay   = pay_ad;
  assign adm_drop_cnt  = drop_cnt_q;

endmodule
