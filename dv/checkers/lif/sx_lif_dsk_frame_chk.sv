// =============================================================================
// sx_lif_dsk_frame_chk.sv : deskew read order and frame counts
// =============================================================================

module sx_lif_dsk_frame_chk #(
    parameter LANES  = 4,
    parameter LANE_W = 64,
    parameter FCNT_W = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    dsk_flush,
    input logic [       LANES-1:0] dsk_wr_en,
    input logic                    dsk_rd_en,
    input logic [LANES*LANE_W-1:0] dsk_in_data_q,
    input logic [       LANES-1:0] dsk_in_sof_q,
    input logic [LANES*FCNT_W-1:0] dsk_in_fcnt_q,
    input logic                    dsk_valid,
    input logic [LANES*LANE_W-1:0] dsk_data,
    input logic                    dsk_sof,
    input logic [      FCNT_W-1:0] dsk_fcnt
);

  localparam int EntryW = LANE_W + FCNT_W + 1;

  // ---------------------------------------------------------------------------
  // Shadow of each buffer
  // ---------------------------------------------------------------------------

  // Every written word with its frame start flag and count, emptied at each
  // flush. A lockstep read takes the head of all four, and the words leave
  // on dsk_data one edge later.
  logic [EntryW-1:0] shadow        [LANES][$];
  logic [EntryW-1:0] head_q        [LANES];
  logic              head_valid_q;
  logic              head_missing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) shadow[lane].delete();
      head_valid_q   <= 1'b0;
      head_missing_q <= 1'b0;
    end else begin
      head_valid_q   <= dsk_rd_en;
      head_missing_q <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (dsk_rd_en) begin
          if (shadow[lane].size() == 0) begin
            head_missing_q <= 1'b1;
          end else begin
            head_q[lane] <= shadow[lane].pop_front();
          end
        end
        if (dsk_flush) begin
          shadow[lane].delete();
        end else if (dsk_wr_en[lane]) begin
          shadow[lane].push_back({dsk_in_sof_q[lane], dsk_in_fcnt_q[lane*FCNT_W+:FCNT_W],
                                  dsk_in_data_q[lane*LANE_W+:LANE_W]});
        end
      end
    end
  end

  logic all_sof;
  logic any_sof;
  logic fcnt_same;

  always_comb begin
    all_sof   = 1'b1;
    any_sof   = 1'b0;
    fcnt_same = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!head_q[lane][EntryW-1]) all_sof = 1'b0;
      if (head_q[lane][EntryW-1]) any_sof = 1'b1;
      if (head_q[lane][LANE_W+:FCNT_W] != head_q[0][LANE_W+:FCNT_W]) fcnt_same = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Order and frame starts
  // ---------------------------------------------------------------------------

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) !head_missing_q)
  else $error("a_read_written: lockstep read of a buffer with no word written");

  a_sof_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid_q && dsk_valid) |-> (dsk_sof == all_sof && any_sof == all_sof))
  else $error("a_sof_all: frame start %0b, lanes of the read all %0b, any %0b", dsk_sof, all_sof, any_sof);

  a_fcnt_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_valid_q && dsk_valid && dsk_sof) |->
      (fcnt_same && dsk_fcnt == head_q[0][LANE_W+:FCNT_W]))
  else $error("a_fcnt_same: frame start with count %0d and lanes of other counts", dsk_fcnt);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      a_data_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          (head_valid_q && dsk_valid) |->
          (dsk_data[lane*LANE_W+:LANE_W] == head_q[lane][LANE_W-1:0]))
      else $error("a_data_order: lane %0d read out of write order", lane);
    end
  endgenerate

endmodule

bind sx_lif_dsk sx_lif_dsk_frame_chk u_sx_lif_dsk_frame_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dsk_flush    (dsk_flush),
    .dsk_wr_en    (dsk_wr_en),
    .dsk_rd_en    (dsk_rd_en),
    .dsk_in_data_q(dsk_in_data_q),
    .dsk_in_sof_q (dsk_in_sof_q),
    .dsk_in_fcnt_q(dsk_in_fcnt_q),
    .dsk_valid    (dsk_valid),
    .dsk_data     (dsk_data),
    .dsk_sof      (dsk_sof),
    .dsk_fcnt     (dsk_fcnt)
);
