// =============================================================================
// sx_itr_deadline_chk.sv : read-out deadlines, flushes and schedule starts
// =============================================================================

module sx_itr_deadline_chk #(
    parameter DL_W = 13,
    parameter SCAN = 48
) (
    input logic            clk,
    input logic            rst_n,
    input logic            ilv_sf_start,
    input logic            ilv_sf_set,
    input logic [     1:0] state_q,
    input logic [     8:0] step_q,
    input logic [     8:0] left_q,
    input logic            run_set_q,
    input logic [DL_W-1:0] set_left_0,
    input logic [DL_W-1:0] set_left_1,
    input logic            open_set_q,
    input logic            flush_timer,
    input logic            flush_decision,
    input logic [     1:0] set_wait_q,
    input logic [     1:0] set_final_q,
    input logic            tail_done_q,
    input logic            start_q,
    input logic            start_set_q,
    input logic [     3:0] skip_left_q,
    input logic            decoded_q
);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_HALF = 2'd2;
  localparam logic [1:0] ST_SCAN = 2'd3;

  logic [DL_W-1:0] run_left;

  assign run_left = run_set_q ? set_left_1 : set_left_0;

  // ===========================================================================
  // Deadlines
  // ===========================================================================

  // Every running step ends at or before the deadline of its set
  a_half_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_HALF |-> run_left >= DL_W'(left_q))
  else $error("itr: half-iteration of set %0d runs past its deadline, %0d left, %0d in the half",
              run_set_q, run_left, left_q);

  a_scan_before_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_SCAN |-> run_left >= DL_W'(SCAN) - DL_W'(step_q))
  else $error("itr: scan of set %0d runs past its deadline, %0d left at step %0d", run_set_q,
              run_left, step_q);

  // A set in use is never reopened
  a_no_open_on_running_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      ilv_sf_start && state_q != ST_IDLE |-> ilv_sf_set != run_set_q)
  else $error("itr: superframe opened on set %0d while it iterates", ilv_sf_set);

  a_no_open_on_starting_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      ilv_sf_start && start_q |-> ilv_sf_set != start_set_q)
  else $error("itr: superframe opened on set %0d as its schedule starts", ilv_sf_set);

  // ===========================================================================
  // Starts
  // ===========================================================================

  // syn_done comes before the tail ends, so the start is never held by it
  a_final_by_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_done_q |-> (set_final_q | ~set_wait_q) == 2'b11)
  else $error("itr: syndromes not final when the start tail ends, wait %b final %b", set_wait_q,
              set_final_q);

  a_one_set_waits :
  assert property (@(posedge clk) disable iff (!rst_n) set_wait_q != 2'b11)
  else $error("itr: both sets wait for a start");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> state_q == ST_IDLE)
  else $error("itr: schedule start while the sequencer runs");

  a_skips_before_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) decoded_q |-> skip_left_q == 4'd0)
  else $error("itr: decoded with %0d skip pulses still due", skip_left_q);

  // ===========================================================================
  // One outcome per superframe
  // ===========================================================================

  logic [1:0] flushed_q;
  logic [1:0] decoded_once_q;
  logic [1:0] started_q;
  logic       flush_any;

  assign flush_any = flush_timer || flush_decision;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q      <= 2'b00;
      decoded_once_q <= 2'b00;
      started_q      <= 2'b00;
    end else begin
      if (flush_any) flushed_q[open_set_q] <= 1'b1;
      if (start_q) started_q[start_set_q] <= 1'b1;
      if (decoded_q) decoded_once_q[run_set_q] <= 1'b1;
      if (ilv_sf_start) begin
        flushed_q[ilv_sf_set]      <= 1'b0;
        decoded_once_q[ilv_sf_set] <= 1'b0;
        started_q[ilv_sf_set]      <= 1'b0;
      end
    end
  end

  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_any |-> !flushed_q[open_set_q] && !started_q[open_set_q] &&
      !decoded_once_q[open_set_q])
  else $error("itr: set %0d flushed after a flush or a start", open_set_q);

  a_no_start_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> !flushed_q[start_set_q])
  else $error("itr: schedule started for flushed set %0d", start_set_q);

  a_decoded_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoded_q |-> started_q[run_set_q] && !flushed_q[run_set_q] && !decoded_once_q[run_set_q])
  else $error("itr: set %0d counted decoded twice, or flushed and decoded", run_set_q);

endmodule

// =============================================================================
// Bind
// =============================================================================

bind sx_itr_sched sx_itr_deadline_chk #(
    .DL_W(DL_W),
    .SCAN(SX_SCAN_CYCLES)
) u_sx_itr_deadline_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ilv_sf_start  (ilv_sf_start),
    .ilv_sf_set    (ilv_sf_set),
    .state_q       (state_q),
    .step_q        (step_q),
    .left_q        (left_q),
    .run_set_q     (run_set_q),
    .set_left_0    (set_left_q[0]),
    .set_left_1    (set_left_q[1]),
    .open_set_q    (open_set_q),
    .flush_timer   (flush_timer),
    .flush_decision(flush_decision),
    .set_wait_q    (set_wait_q),
    .set_final_q   (set_final_q),
    .tail_done_q   (tail_done_q),
    .start_q       (start_q),
    .start_set_q   (start_set_q),
    .skip_left_q   (skip_left_q),
    .decoded_q     (decoded_q)
);
