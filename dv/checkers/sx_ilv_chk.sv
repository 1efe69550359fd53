// =============================================================================
// sx_ilv_chk.sv : interleaver port and cadence assertions
// =============================================================================

module sx_ilv_chk #(
    parameter TX = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ilv_in_valid,
    input logic         ilv_in_sfs,
    input logic         ilv_sf_start,
    input logic         ilv_seg_valid,
    input logic         ilv_seg_set,
    input logic [  4:0] ilv_seg_group,
    input logic         ilv_seg_first,
    input logic         ilv_seg_last,
    input logic [  8:0] ilv_seg_hor_row,
    input logic [511:0] ilv_seg_hor_data,
    input logic [  8:0] ilv_seg_slp_row,
    input logic [511:0] ilv_seg_slp_data,
    input logic [ 15:0] wr_info_en,
    input logic [ 95:0] wr_info_addr,
    input logic [ 15:0] wr_fec_en,
    input logic [ 95:0] wr_fec_addr,
    input logic [ 15:0] rd_info_en,
    input logic [ 15:0] rd_fec_en,
    input logic [ 95:0] rd_addr,
    input logic [  2:0] rd_tokens
);

  localparam SF_WORDS = 2040;
  localparam [8:0] ROW_LAST = 9'd496;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Input superframes
  // ===========================================================================

  int sf_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_words <= 0;
    end else if (ilv_in_valid && ilv_in_sfs) begin
      sf_words <= 1;
    end else if (ilv_in_valid && sf_words != 0) begin
      sf_words <= (sf_words == SF_WORDS) ? 0 : sf_words + 1;
    end
  end

  a_sfs_outside_sf :
  assert property (ilv_in_valid && ilv_in_sfs |-> sf_words == 0 || sf_words == SF_WORDS);

  a_start_after_sfs :
  assert property (ilv_in_valid && ilv_in_sfs |=> ilv_sf_start);
  a_start_only_sfs :
  assert property (ilv_sf_start |-> $past(ilv_in_valid && ilv_in_sfs));

  // ===========================================================================
  // Segment cadence
  // ===========================================================================

  a_rows_aligned :
  assert property (ilv_seg_valid |-> ilv_seg_hor_row[3:0] == 0 && ilv_seg_slp_row[3:0] == 0);

  a_group_run :
  assert property (ilv_seg_valid && ilv_seg_hor_row != ROW_LAST |=>
                   ilv_seg_valid && ilv_seg_hor_row == $past(
      ilv_seg_hor_row
  ) + 9'd16 && ilv_seg_group == $past(
      ilv_seg_group
  ) && ilv_seg_set == $past(
      ilv_seg_set
  ));

  a_first :
  assert property (ilv_seg_valid |->
                   ilv_seg_first == (ilv_seg_group == 5'd31 && ilv_seg_hor_row == 9'd0));
  a_last :
  assert property (ilv_seg_valid |->
                   ilv_seg_last == (ilv_seg_group == 5'd0 && ilv_seg_hor_row == ROW_LAST));
  a_flags_quiet :
  assert property (!ilv_seg_valid |-> !ilv_seg_first && !ilv_seg_last);

  // Slope sub-block b - g/2 in the same half as the horizontal rows
  a_slope_rows :
  assert property (ilv_seg_valid |->
                   ilv_seg_slp_row[8:5] == ilv_seg_hor_row[8:5] - ilv_seg_group[4:1] &&
                   ilv_seg_slp_row[4] == ilv_seg_hor_row[4]);

  // Groups in order, the set held for a whole superframe
  logic [4:0] group_next;
  logic       set_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_next <= 5'd31;
      set_held   <= 1'b0;
    end else if (ilv_seg_valid) begin
      if (ilv_seg_hor_row == ROW_LAST) group_next <= ilv_seg_group - 5'd1;
      if (ilv_seg_first) set_held <= ilv_seg_set;
    end
  end

  a_group_order :
  assert property (ilv_seg_valid && ilv_seg_hor_row == 9'd0 |-> ilv_seg_group == group_next);
  a_set_held :
  assert property (ilv_seg_valid && !ilv_seg_first |-> ilv_seg_set == set_held);

  // ===========================================================================
  // Fill and parity content
  // ===========================================================================

  logic [511:0] fill_mask;
  always_comb begin
    for (int lane = 0; lane < 16; lane++) fill_mask[32*lane+:32] = 32'hf000_0000;
  end

  a_fill_zero :
  assert property (ilv_seg_valid && ilv_seg_group == 5'd31 |->
                   (ilv_seg_hor_data & fill_mask) == 0 && (ilv_seg_slp_data & fill_mask) == 0);

  if (TX != 0) begin : g_tx
    a_parity_zero :
    assert property (ilv_seg_valid && ilv_seg_group <= 5'd1 |->
                     ilv_seg_hor_data == 0 && ilv_seg_slp_data == 0);
  end

  // ===========================================================================
  // Pages
  // ===========================================================================

  // A page is never written while it is read, which would mean the reader
  // fell behind by a whole group
  logic info_overrun;
  logic fec_overrun;

  always_comb begin
    info_overrun = 1'b0;
    fec_overrun  = 1'b0;
    for (int bank = 0; bank < 16; bank++) begin
      if (wr_info_en[bank] && rd_info_en[0] && wr_info_addr[6*bank+5] == rd_addr[5])
        info_overrun = 1'b1;
      if (wr_fec_en[bank] && rd_fec_en[0] && wr_fec_addr[6*bank+5] == rd_addr[5])
        fec_overrun = 1'b1;
    end
  end

  a_info_overrun :
  assert property (!info_overrun);
  a_fec_overrun :
  assert property (!fec_overrun);

  // Group tokens waiting for the reader
  a_tokens_bounded :
  assert property (rd_tokens <= 3'd4);

endmodule

bind sx_ilv sx_ilv_chk #(
    .TX(TX)
) u_sx_ilv_chk (
    .rd_tokens(u_rd.rd_tokens_q),
    .*
);
