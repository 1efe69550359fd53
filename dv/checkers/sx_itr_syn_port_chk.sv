// =============================================================================
// sx_itr_syn_port_chk.sv : syndrome port use inside half-iterations
// =============================================================================

module sx_itr_syn_port_chk (
    input logic            clk,
    input logic            rst_n,
    input logic [     1:0] state_q,
    input logic [     8:0] step_q,
    input logic            sched_code,
    input logic [    31:0] itr_rd_req,
    input logic [32*9-1:0] itr_rd_row,
    input logic [    31:0] itr_wb_req,
    input logic [32*9-1:0] itr_wb_row
);

  localparam [1:0] ST_HALF = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [31:0] code_lanes;
  logic        in_half;

  assign code_lanes = sched_code ? 32'hffff_0000 : 32'h0000_ffff;
  assign in_half    = state_q == ST_HALF && step_q != 0;

  // Write-backs stay in their half-iteration and its code, so no cross
  // update of the next one can meet a read-modify-write in flight
  a_wb_in_half :
  assert property (itr_wb_req != 0 |-> in_half && (itr_wb_req & ~code_lanes) == 0)
  else $error("a_wb_in_half: write-back %h in state %0d step %0d code %0b", itr_wb_req, state_q,
              step_q, sched_code);

  // Reads in a half-iteration are of its code
  a_rd_in_half :
  assert property (in_half |-> (itr_rd_req & ~code_lanes) == 0)
  else $error("a_rd_in_half: read %h in code %0b", itr_rd_req, sched_code);

  // Every row lies in the bank of its lane
  for (genvar lane = 0; lane < 32; lane++) begin : g_lane
    a_rd_lane_bank :
    assert property (itr_rd_req[lane] |-> itr_rd_row[9*lane+:4] == lane % 16)
    else $error("a_rd_lane_bank: lane %0d row %0d", lane, itr_rd_row[9*lane+:9]);
    a_wb_lane_bank :
    assert property (itr_wb_req[lane] |-> itr_wb_row[9*lane+:4] == lane % 16)
    else $error("a_wb_lane_bank: lane %0d row %0d", lane, itr_wb_row[9*lane+:9]);
  end

endmodule

bind sx_itr sx_itr_syn_port_chk u_sx_itr_syn_port_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .state_q   (u_sched.state_q),
    .step_q    (u_sched.step_q),
    .sched_code(sched_code),
    .itr_rd_req(itr_rd_req),
    .itr_rd_row(itr_rd_row),
    .itr_wb_req(itr_wb_req),
    .itr_wb_row(itr_wb_row)
);
