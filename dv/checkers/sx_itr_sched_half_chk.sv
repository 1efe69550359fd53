// =============================================================================
// sx_itr_sched_half_chk.sv : half-iteration contract of the sequencer
// =============================================================================

module sx_itr_sched_half_chk #(
    parameter DEC_ENGINES = 4,
    parameter ROWS        = 512
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state_q,
    input logic [8:0] step_q,
    input logic       sched_code,
    input logic       sched_rd_valid,
    input logic       sched_scan_valid
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // The drain is read from the table here rather than taken from the
  // sequencer, so a wrong table index in the RTL shows as a wrong length.
  // verilog_format: off
  localparam int ENG_INDEX   = DEC_ENGINES < 1 ? 0 : DEC_ENGINES > 8 ? 7 : DEC_ENGINES - 1;
  localparam int HALF_DRAIN  = int'(SX_HALF_DRAIN_TABLE[8*ENG_INDEX+:8]);
  localparam int READ_CYCLES = (ROWS + DEC_ENGINES - 1) / DEC_ENGINES;
  localparam int READ_STEPS  = 2 * ((ROWS / 2 + DEC_ENGINES - 1) / DEC_ENGINES);
  localparam int HALF        = READ_CYCLES + HALF_DRAIN;
  localparam [1:0] ST_HALF   = 2'd2;
  localparam [1:0] ST_SCAN   = 2'd3;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic running;

  assign running = state_q == ST_HALF && step_q != HALF - 1;

  // Reads fill the first READ_STEPS steps of a half-iteration
  a_sched_reads :
  assert property (sched_rd_valid == (state_q == ST_HALF && step_q < READ_STEPS))
  else $error("a_sched_reads: read valid %0b in state %0d step %0d", sched_rd_valid, state_q, step_q);

  // The scan never overlaps a half-iteration
  a_sched_scan :
  assert property (sched_scan_valid |-> state_q == ST_SCAN)
  else $error("a_sched_scan: scan read in state %0d", state_q);

  // A half-iteration runs its steps back to back with one code
  a_sched_continues :
  assert property (running |=> state_q == ST_HALF && step_q == $past(step_q) + 1 &&
                   sched_code == $past(sched_code))
  else $error("a_sched_continues: half-iteration broken after step %0d", $past(step_q));

  // and starts from step 0
  a_sched_starts :
  assert property (!running ##1 state_q == ST_HALF |-> step_q == 0)
  else $error("a_sched_starts: half-iteration entered at step %0d", step_q);

endmodule

bind sx_itr_sched sx_itr_sched_half_chk #(
    .DEC_ENGINES(DEC_ENGINES),
    .ROWS       (ROWS)
) u_sx_itr_sched_half_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_q         (state_q),
    .step_q          (step_q),
    .sched_code      (sched_code),
    .sched_rd_valid  (sched_rd_valid),
    .sched_scan_valid(sched_scan_valid)
);
