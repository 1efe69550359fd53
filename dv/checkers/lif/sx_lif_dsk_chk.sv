// =============================================================================
// sx_lif_dsk_chk.sv : deskew lockstep, frame counts and word accounting
// =============================================================================

module sx_lif_dsk_chk #(
    parameter LANES   = 4,
    parameter FCNT_W  = 8,
    parameter LEVEL_W = 8,
    parameter STATE_W = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      STATE_W-1:0] dsk_state_q,
    input logic [        LANES-1:0] dsk_in_valid_q,
    input logic [        LANES-1:0] dsk_wr_en,
    input logic                     dsk_rd_en,
    input logic [LANES*LEVEL_W-1:0] dsk_level_q,
    input logic [        LANES-1:0] dsk_rd_sof,
    input logic [ LANES*FCNT_W-1:0] dsk_sof_fcnt_q,
    input logic                     dsk_aligned,
    input logic                     dsk_valid,
    input logic                     dsk_sof
);

  localparam int CntW = 32;
  localparam int Depth = 1 << (LEVEL_W - 1);

  // ---------------------------------------------------------------------------
  // Lockstep read
  // ---------------------------------------------------------------------------

  logic chk_all_hold;
  logic chk_fcnt_same;

  always_comb begin
    chk_all_hold  = 1'b1;
    chk_fcnt_same = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dsk_level_q[lane*LEVEL_W+:LEVEL_W] == '0) chk_all_hold = 1'b0;
      if (dsk_sof_fcnt_q[lane*FCNT_W+:FCNT_W] != dsk_sof_fcnt_q[0+:FCNT_W]) chk_fcnt_same = 1'b0;
    end
  end

  a_read_when_all_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_rd_en |-> chk_all_hold);

  a_frame_start_same_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dsk_rd_en && (|dsk_rd_sof) && !((&dsk_rd_sof) && chk_fcnt_same)) |=> !dsk_aligned);

  a_aligned_on_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dsk_aligned
  ) |-> (dsk_valid && dsk_sof));

  a_valid_only_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) dsk_valid |-> dsk_aligned);

  // ---------------------------------------------------------------------------
  // Word accounting
  // ---------------------------------------------------------------------------

  // Shadow counts of each lane since the deskew last left idle: words that
  // arrived after the lane's first write, words written and words read.
  logic [LANES-1:0] chk_open_q;
  logic [CntW-1:0] chk_in_q[LANES];
  logic [CntW-1:0] chk_wr_q[LANES];
  logic [CntW-1:0] chk_rd_q[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        chk_in_q[lane] <= '0;
        chk_wr_q[lane] <= '0;
        chk_rd_q[lane] <= '0;
      end
    end else if (dsk_state_q == '0) begin
      chk_open_q <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        chk_in_q[lane] <= '0;
        chk_wr_q[lane] <= '0;
        chk_rd_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (dsk_wr_en[lane]) chk_open_q[lane] <= 1'b1;
        if (dsk_in_valid_q[lane] && (chk_open_q[lane] || dsk_wr_en[lane])) begin
          chk_in_q[lane] <= chk_in_q[lane] + 1;
        end
        if (dsk_wr_en[lane]) chk_wr_q[lane] <= chk_wr_q[lane] + 1;
        if (dsk_rd_en) chk_rd_q[lane] <= chk_rd_q[lane] + 1;
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane

      a_no_word_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          dsk_aligned |-> (chk_in_q[lane] == chk_wr_q[lane]));

      a_level_matches_counts :
      assert property (@(posedge clk) disable iff (!rst_n)
          (dsk_state_q != '0) |->
          (chk_wr_q[lane] - chk_rd_q[lane] == CntW'(dsk_level_q[lane*LEVEL_W+:LEVEL_W])));

      a_no_write_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          dsk_wr_en[lane] |-> (int'(dsk_level_q[lane*LEVEL_W+:LEVEL_W]) < Depth));

      a_reads_in_lockstep :
      assert property (@(posedge clk) disable iff (!rst_n) chk_rd_q[lane] == chk_rd_q[0]);

      a_aligned_word_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          (dsk_aligned && dsk_in_valid_q[lane] && !dsk_wr_en[lane]) |=> !dsk_aligned);

    end
  endgenerate

endmodule

bind sx_lif_dsk sx_lif_dsk_chk u_sx_lif_dsk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dsk_state_q   (dsk_state_q),
    .dsk_in_valid_q(dsk_in_valid_q),
    .dsk_wr_en     (dsk_wr_en),
    .dsk_rd_en     (dsk_rd_en),
    .dsk_level_q   (dsk_level_q),
    .dsk_rd_sof    (dsk_rd_sof),
    .dsk_sof_fcnt_q(dsk_sof_fcnt_q),
    .dsk_aligned   (dsk_aligned),
    .dsk_valid     (dsk_valid),
    .dsk_sof       (dsk_sof)
);
