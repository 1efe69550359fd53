// =============================================================================
// sx_itr_sched_contract.sv : half-iteration contract of sx_itr_sched
// =============================================================================

module sx_itr_sched_contract #(
    parameter DEC_ENGINES = 2,
    parameter ROWS        = 32,
    parameter GUARANTEE   = 1
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state,
    input logic [8:0] step,
    input logic       code,
    input logic       rd_valid,
    input logic       scan_valid
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam READ_CYCLES = (ROWS + DEC_ENGINES - 1) / DEC_ENGINES;
  localparam READ_STEPS  = 2 * ((ROWS / 2 + DEC_ENGINES - 1) / DEC_ENGINES);
  localparam ENG_INDEX   = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam HALF_DRAIN  = {24'd0, SX_HALF_DRAIN_TABLE[8*ENG_INDEX+:8]};
  localparam HALF        = READ_CYCLES + HALF_DRAIN;
  localparam HALF_LAST   = HALF - 1;
  localparam [1:0] ST_HALF = 2'd2;
  localparam [1:0] ST_SCAN = 2'd3;
  // verilog_format: on

  // ===========================================================================
  // Previous cycle
  // ===========================================================================

  logic       past_q;
  logic       running_q;
  logic [8:0] step_q;
  logic       code_q;

  always @(posedge clk) begin
    past_q    <= rst_n;
    running_q <= state == ST_HALF && step != HALF_LAST;
    step_q    <= step;
    code_q    <= code;
  end

  // ===========================================================================
  // Terms
  // ===========================================================================

  // A half-iteration is HALF consecutive steps from 0 with one code
  // throughout. Reads fill its first READ_STEPS steps, and the scan never
  // overlaps it.
  logic in_range;
  logic reads;
  logic scan_apart;
  logic continues;
  logic starts;

  assign in_range   = state != ST_HALF || step <= HALF_LAST;
  assign reads      = rd_valid == (state == ST_HALF && step < READ_STEPS);
  assign scan_apart = !scan_valid || state == ST_SCAN;
  assign continues  = !(past_q && running_q) ||
      (state == ST_HALF && step == step_q + 1'b1 && code == code_q);
  assign starts     = !(state == ST_HALF && step != 9'd0) || (past_q && running_q);

  generate
    if (GUARANTEE) begin : g_assert
      always @* begin
        if (rst_n) begin
          a_sched_range : assert (in_range);
          a_sched_reads : assert (reads);
          a_sched_scan : assert (scan_apart);
          a_sched_continues : assert (continues);
          a_sched_starts : assert (starts);
        end
      end
    end else begin : g_assume
      always @* begin
        if (rst_n) begin
          assume (in_range);
          assume (reads);
          assume (scan_apart);
          assume (continues);
          assume (starts);
        end
      end
    end
  endgenerate

endmodule
