// =============================================================================
// sx_bdc_chk.sv : bound assertions for sx_bdc
// =============================================================================

module sx_bdc_chk #(
    parameter TAG_W = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             bdc_in_valid,
    input logic             bdc_in_code,
    input logic [     31:0] bdc_in_syn,
    input logic [TAG_W-1:0] bdc_in_tag,
    input logic             bdc_out_valid,
    input logic [TAG_W-1:0] bdc_out_tag,
    input logic             bdc_out_code,
    input logic             bdc_out_fail,
    input logic [      1:0] bdc_out_cnt,
    input logic [     29:0] bdc_out_pos,
    input logic [     95:0] bdc_out_own,
    input logic [     95:0] bdc_out_cross
);

  `include "sx_geom.vh"
  `include "sx_field.vh"
  `include "sx_params.vh"

  localparam CHK_SLOTS = 3;
  localparam CHK_RES_W = SX_SYN_W - SX_RES_LSB;

  // Failures, read by testbenches for their summary line
  int chk_errors;

  initial begin
    chk_errors = 0;
  end

  // ---------------------------------------------------------------------------
  // Reference delay line
  // ---------------------------------------------------------------------------

  logic [SX_BDC_LAT-1:0] chk_valid_pipe;
  logic [SX_BDC_LAT-1:0] chk_code_pipe;
  logic [     TAG_W-1:0] chk_tag_pipe   [SX_BDC_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_pipe <= '0;
    end else begin
      chk_valid_pipe <= {chk_valid_pipe[SX_BDC_LAT-2:0], bdc_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    chk_code_pipe   <= {chk_code_pipe[SX_BDC_LAT-2:0], bdc_in_code};
    chk_tag_pipe[0] <= bdc_in_tag;
    for (int i = 1; i < SX_BDC_LAT; i++) begin
      chk_tag_pipe[i] <= chk_tag_pipe[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Result fields
  // ---------------------------------------------------------------------------

  logic [CHK_SLOTS-1:0] chk_live;
  logic [CHK_SLOTS-1:0] chk_slot_zero;
  logic [CHK_SLOTS-1:0] chk_slot_range;
  logic [CHK_SLOTS-1:0] chk_own_res_ok;
  logic [CHK_SLOTS-1:0] chk_cross_res_ok;

  // Residue of one bit at column J in either code
  function automatic logic [CHK_RES_W-1:0] chk_res(input logic code, input logic [9:0] column);
    int position;
    position = code ? (SX_CODE_LEN - 1 - int'(column)) : int'(column);
    if (code) begin
      return (position % 2 == 0) ? 2'b01 : 2'b10;
    end
    case (position % 3)
      0:       return 2'b01;
      1:       return 2'b10;
      default: return 2'b11;
    endcase
  endfunction

  always_comb begin
    for (int k = 0; k < CHK_SLOTS; k++) begin
      chk_live[k] = (int'(bdc_out_cnt) > k);
      chk_slot_zero[k] = (bdc_out_pos[10*k+:10] == '0) && (bdc_out_own[32*k+:32] == '0) &&
          (bdc_out_cross[32*k+:32] == '0);
      chk_slot_range[k] = (int'(bdc_out_pos[10*k+:10]) < SX_CODE_LEN);
      chk_own_res_ok[k] = (bdc_out_own[32*k+SX_RES_LSB+:CHK_RES_W] ==
                           chk_res(bdc_out_code, bdc_out_pos[10*k+:10]));
      chk_cross_res_ok[k] = (bdc_out_cross[32*k+SX_RES_LSB+:CHK_RES_W] ==
                             chk_res(!bdc_out_code, bdc_out_pos[10*k+:10]));
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bdc_out_valid == chk_valid_pipe[SX_BDC_LAT-1])
  else begin
    chk_errors++;
    $error("sx_bdc: out_valid does not follow in_valid by %0d cycles", SX_BDC_LAT);
  end

  a_tag_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid |-> bdc_out_tag == chk_tag_pipe[SX_BDC_LAT-1])
  else begin
    chk_errors++;
    $error("sx_bdc: tag mismatch");
  end

  a_code_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid |-> bdc_out_code == chk_code_pipe[SX_BDC_LAT-1])
  else begin
    chk_errors++;
    $error("sx_bdc: code mismatch");
  end

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) bdc_in_valid |-> !$isunknown(
      {bdc_in_code, bdc_in_syn}
  ))
  else begin
    chk_errors++;
    $error("sx_bdc: unknown input word");
  end

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) bdc_out_valid |-> !$isunknown(
      {bdc_out_fail, bdc_out_cnt, bdc_out_pos, bdc_out_own, bdc_out_cross}
  ))
  else begin
    chk_errors++;
    $error("sx_bdc: unknown result");
  end

  // ---------------------------------------------------------------------------
  // Result consistency
  // ---------------------------------------------------------------------------

  a_fail_no_cnt :
  assert property (@(posedge clk) disable iff (!rst_n) bdc_out_valid && bdc_out_fail |-> bdc_out_cnt == 2'd0)
  else begin
    chk_errors++;
    $error("sx_bdc: failing word with corrections");
  end

  a_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid |-> (chk_slot_zero | chk_live) == '1)
  else begin
    chk_errors++;
    $error("sx_bdc: unused slot not zero");
  end

  a_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid |-> (chk_slot_range | ~chk_live) == '1)
  else begin
    chk_errors++;
    $error("sx_bdc: correction outside the code");
  end

  a_pos_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid && chk_live[1] |-> bdc_out_pos[0+:10] < bdc_out_pos[10+:10] &&
      (!chk_live[2] || bdc_out_pos[10+:10] < bdc_out_pos[20+:10]))
  else begin
    chk_errors++;
    $error("sx_bdc: positions not increasing");
  end

  a_own_s1_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid && chk_live[0] |-> bdc_out_own[0+:10] != '0)
  else begin
    chk_errors++;
    $error("sx_bdc: zero locator in a live slot");
  end

  a_res_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      bdc_out_valid |-> ((chk_own_res_ok & chk_cross_res_ok) | ~chk_live) == '1)
  else begin
    chk_errors++;
    $error("sx_bdc: contribution residue does not match its column");
  end

endmodule

bind sx_bdc sx_bdc_chk #(
    .TAG_W(TAG_W)
) u_sx_bdc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bdc_in_valid (bdc_in_valid),
    .bdc_in_code  (bdc_in_code),
    .bdc_in_syn   (bdc_in_syn),
    .bdc_in_tag   (bdc_in_tag),
    .bdc_out_valid(bdc_out_valid),
    .bdc_out_tag  (bdc_out_tag),
    .bdc_out_code (bdc_out_code),
    .bdc_out_fail (bdc_out_fail),
    .bdc_out_cnt  (bdc_out_cnt),
    .bdc_out_pos  (bdc_out_pos),
    .bdc_out_own  (bdc_out_own),
    .bdc_out_cross(bdc_out_cross)
);
