// =============================================================================
// sx_syn.v : banked syndrome and remainder store
// =============================================================================

module sx_syn #(
    parameter MODE = 0,
    parameter ROWS = 512
) (
    input wire clk,
    input wire rst_n,

    input wire         ilv_seg_valid,
    input wire         ilv_seg_set,
    input wire [  4:0] ilv_seg_group,
    input wire         ilv_seg_first,
    input wire         ilv_seg_last,
    input wire [  8:0] ilv_seg_hor_row,
    input wire [511:0] ilv_seg_hor_data,
    input wire [  8:0] ilv_seg_slp_row,
    input wire [511:0] ilv_seg_slp_data,

    output wire syn_done,
    output wire syn_done_set,

    input  wire             syn_set,
    input  wire [     31:0] syn_rd_req,
    input  wire [ 32*9-1:0] syn_rd_row,
    output wire [32*32-1:0] syn_rd_data,
    input  wire [     31:0] syn_wb_req,
    input  wire [ 32*9-1:0] syn_wb_row,
    input  wire [32*32-1:0] syn_wb_data,
    input  wire [     31:0] syn_xu_req,
    input  wire [ 32*9-1:0] syn_xu_row,
    input  wire [32*32-1:0] syn_xu_delta
);

  `include "sx_geom.vh"

  localparam DEPTH = ROWS / SX_BANKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam LANES = 2 * SX_BANKS;

  // ---------------------------------------------------------------------------
  // Segment decode
  // ---------------------------------------------------------------------------
  wire seg_start;
  wire seg_fold;

  assign seg_start = (ilv_seg_group == SX_GROUPS[SX_GROUP_W-1:0] - 1'b1);
  assign seg_fold  = (ilv_seg_group == {SX_GROUP_W{1'b0}});

  // Row bank bits are fixed by the lane and checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;
  assign unused_inputs = ^{ilv_seg_first, ilv_seg_hor_row, ilv_seg_slp_row, syn_rd_row, syn_wb_row,
                           syn_xu_row};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      localparam CODE = lane / SX_BANKS;

      wire [ADDR_W-1:0] seg_addr;
      wire [      31:0] seg_data;

      if (CODE == 0) begin : g_hor
        assign seg_addr = ilv_seg_hor_row[SX_BANK_W+:ADDR_W];
        assign seg_data = ilv_seg_hor_data[SX_SYN_W*(lane%SX_BANKS)+:SX_SYN_W];
      end else begin : g_slp
        assign seg_addr = ilv_seg_slp_row[SX_BANK_W+:ADDR_W];
        assign seg_data = ilv_seg_slp_data[SX_SYN_W*(lane%SX_BANKS)+:SX_SYN_W];
      end

      sx_syn_lane #(
          .MODE  (MODE),
          .CODE  (CODE),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .seg_valid   (ilv_seg_valid),
          .seg_set     (ilv_seg_set),
          .seg_start   (seg_start),
          .seg_fold    (seg_fold),
          .seg_addr    (seg_addr),
          .seg_data    (seg_data),
          .itr_set     (syn_set),
          .itr_rd_req  (syn_rd_req[lane]),
          .itr_rd_addr (syn_rd_row[SX_ROW_W*lane+SX_BANK_W+:ADDR_W]),
          .itr_wb_req  (syn_wb_req[lane]),
          .itr_wb_addr (syn_wb_row[SX_ROW_W*lane+SX_BANK_W+:ADDR_W]),
          .itr_wb_data (syn_wb_data[SX_SYN_W*lane+:SX_SYN_W]),
          .itr_xu_req  (syn_xu_req[lane]),
          .itr_xu_addr (syn_xu_row[SX_ROW_W*lane+SX_BANK_W+:ADDR_W]),
          .itr_xu_delta(syn_xu_delta[SX_SYN_W*lane+:SX_SYN_W]),
          .lane_rd_data(syn_rd_data[SX_SYN_W*lane+:SX_SYN_W])
      );

    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  // Follows the lane Horner pipeline, so the pulse comes with the last write
  reg syn_a_last_q;
  reg syn_a_set_q;
  reg syn_b_last_q;
  reg syn_b_set_q;
  reg syn_done_q;
  reg syn_done_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_a_last_q   <= 1'b0;
      syn_a_set_q    <= 1'b0;
      syn_b_last_q   <= 1'b0;
      syn_b_set_q    <= 1'b0;
      syn_done_q     <= 1'b0;
      syn_done_set_q <= 1'b0;
    end else begin
      syn_a_last_q   <= ilv_seg_valid & ilv_seg_last;
      syn_a_set_q    <= ilv_seg_set;
      syn_b_last_q   <= syn_a_last_q;
      syn_b_set_q    <= syn_a_set_q;
      syn_done_q     <= syn_b_last_q;
      syn_done_set_q <= syn_b_set_q;
    end
  end

  assign syn_done     = syn_done_q;
  assign syn_done_set = syn_done_set_q;

endmodule
