// =============================================================================
// sx_itr_chk.sv : bound assertions for sx_itr and its FIFOs
// =============================================================================

// =============================================================================
// Cross-update FIFO
// =============================================================================

module sx_itr_xq_chk #(
    parameter DEPTH    = 18,
    parameter PUSH_MAX = 10
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         4:0] count_q,
    input logic [         4:0] slot_used,
    input logic [PUSH_MAX-1:0] slot_valid,
    input logic [        31:0] push_count,
    input logic                pop
);

  a_xq_push_limit :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used <= PUSH_MAX)
  else $error("xq: %0d slots in one cycle", slot_used);

  // Every admitted lane fills its own slot, holes only below the last one
  a_xq_admitted_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid) == push_count)
  else $error("xq: %0d admitted, %0d slots", push_count, $countones(slot_valid));

  a_xq_last_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) slot_used != 0 |-> slot_valid[slot_used-1]);

  a_xq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count_q) + int'(slot_used) - int'(pop) <= DEPTH)
  else $error("xq: overflow, count %0d slots %0d", count_q, slot_used);

  a_xq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != 0);

  a_xq_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == $past(
      count_q
  ) + $past(
      slot_used
  ) - $past(
      pop
  ) || $past(
      !rst_n
  ));

endmodule

// =============================================================================
// Sequencer
// =============================================================================

module sx_itr_sched_chk #(
    parameter ITERATIONS = 4,
    parameter HALF       = 192,
    parameter SCAN       = 48
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state_q,
    input logic [3:0] half_q,
    input logic [8:0] step_q,
    input logic       skip_q,
    input logic       scan_end_q,
    input logic       decoded_q
);

  localparam [1:0] ST_HALF = 2'd2;
  localparam [1:0] ST_SCAN = 2'd3;

  a_half_index :
  assert property (@(posedge clk) disable iff (!rst_n) half_q <= 2 * ITERATIONS);

  a_half_length :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ST_HALF |-> step_q < HALF);

  a_half_code_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_HALF |-> half_q < 2 * ITERATIONS);

  a_scan_length :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == ST_SCAN |-> step_q < SCAN);

  a_scan_ends_decode :
  assert property (@(posedge clk) disable iff (!rst_n) scan_end_q |-> decoded_q);

  a_skip_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) skip_q |-> !scan_end_q);

endmodule

// =============================================================================
// Top level: admission, queues and syndrome ports
// =============================================================================

module sx_itr_chk #(
    parameter NF          = 12,
    parameter HALF        = 192,
    parameter OFFER_LEFT  = 46,
    parameter XQ_LAND_MAX = 23,
    parameter FQ_LAND_MAX = 44
) (
    input logic            clk,
    input logic            rst_n,
    input logic [    31:0] itr_rd_req,
    input logic [    31:0] itr_wb_req,
    input logic [    31:0] itr_xu_req,
    input logic [  NF-1:0] adm_valid,
    input logic [NF*4-1:0] adm_bank,
    input logic [16*5-1:0] xq_count,
    input logic [     4:0] itr_drop_cnt,
    input logic            sched_busy,
    input logic            half_end,
    input logic            itr_scan_valid,
    input logic            itr_decoded,
    input logic            adm_offer,
    input logic [     1:0] sched_state,
    input logic [     8:0] sched_step
);

  // Least time left for the last place that the room limits admit to land
  localparam int SLACK_FREE = FQ_LAND_MAX > XQ_LAND_MAX ? FQ_LAND_MAX : XQ_LAND_MAX;

  localparam [1:0] ST_HALF = 2'd2;

  // Time left in the half-iteration, SX_HALF in its first step
  int sched_left;

  assign sched_left = HALF - int'(sched_step);

  logic [16*5-1:0] admitted_bank;

  always_comb begin
    admitted_bank = '0;
    for (int b = 0; b < 16; b++) begin
      for (int i = 0; i < NF; i++) begin
        if (adm_valid[i] && adm_bank[4*i+:4] == b) admitted_bank[5*b+:5] += 5'd1;
      end
    end
  end

  // Every admitted correction takes a FIFO slot, holes only add to that
  for (genvar b = 0; b < 16; b++) begin : g_bank
    a_admitted_pushed :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> int'(xq_count[5*b+:5]) + int'($past(
        xq_count[5*b+:5]
    ) != 0) >= int'($past(
        xq_count[5*b+:5]
    )) + int'($past(
        admitted_bank[5*b+:5]
    )))
    else $error("xq %0d: count does not follow admissions", b);
  end

  a_rd_xu_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (itr_rd_req & itr_xu_req) == 0);

  a_wb_xu_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (itr_wb_req & itr_xu_req) == 0);

  a_wb_xu_other_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((|itr_wb_req[15:0]) && (|itr_xu_req[15:0])) &&
      !((|itr_wb_req[31:16]) && (|itr_xu_req[31:16])));

  a_flips_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid != 0 |-> sched_busy);

  a_drop_limit :
  assert property (@(posedge clk) disable iff (!rst_n) itr_drop_cnt <= NF);

  // Queues are empty when a half-iteration hands over to the next
  a_boundary_drained :
  assert property (@(posedge clk) disable iff (!rst_n) half_end |-> xq_count == 0 &&
      itr_xu_req == 0 && adm_valid == 0)
  else $error("half-iteration boundary with corrections in flight");

  // Every offer is decided early enough for the last admitted place to land
  // in its half-iteration, and no later than the elaboration check allows
  a_slack_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_offer |-> sched_state == ST_HALF && sched_left >= SLACK_FREE)
  else $error("admission offer with %0d cycles left", sched_left);

  a_offer_left :
  assert property (@(posedge clk) disable iff (!rst_n) adm_offer |-> sched_left >= OFFER_LEFT)
  else $error("admission offer with %0d cycles left, %0d expected", sched_left, OFFER_LEFT);

  // Least time left at any offer, which the benches print
  int least_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      least_left <= 1 << 30;
    end else if (adm_offer && sched_left < least_left) begin
      least_left <= sched_left;
    end
  end

  a_scan_with_decode :
  assert property (@(posedge clk) disable iff (!rst_n) itr_scan_valid |-> itr_decoded);

endmodule

// =============================================================================
// Binds
// =============================================================================

bind sx_itr_xq sx_itr_xq_chk #(
    .DEPTH   (DEPTH),
    .PUSH_MAX(PUSH_MAX)
) u_sx_itr_xq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .count_q   (count_q),
    .slot_used (slot_used),
    .slot_valid(slot_valid),
    .push_count($countones(xq_push)),
    .pop       (pop)
);

bind sx_itr_sched sx_itr_sched_chk #(
    .ITERATIONS(ITERATIONS),
    .HALF      (SX_HALF),
    .SCAN      (SX_SCAN_CYCLES)
) u_sx_itr_sched_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .state_q   (state_q),
    .half_q    (half_q),
    .step_q    (step_q),
    .skip_q    (skip_q),
    .scan_end_q(scan_end_q),
    .decoded_q (decoded_q)
);

bind sx_itr sx_itr_chk #(
    .NF         (NF),
    .HALF       (SX_HALF),
    .OFFER_LEFT (ITR_OFFER_LEFT),
    .XQ_LAND_MAX(ITR_XQ_LAND_MAX),
    .FQ_LAND_MAX(ITR_FQ_LAND_MAX)
) u_sx_itr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .itr_rd_req    (itr_rd_req),
    .itr_wb_req    (itr_wb_req),
    .itr_xu_req    (itr_xu_req),
    .adm_valid     (adm_valid),
    .adm_bank      (adm_bank),
    .xq_count      (xq_count),
    .itr_drop_cnt  (itr_drop_cnt),
    .sched_busy    (sched_busy),
    .half_end      (u_sched.half_end),
    .itr_scan_valid(itr_scan_valid),
    .itr_decoded   (itr_decoded),
    .adm_offer     (|u_adm.valid_rk),
    .sched_state   (u_sched.state_q),
    .sched_step    (u_sched.step_q)
);
