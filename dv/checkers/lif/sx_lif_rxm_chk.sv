// =============================================================================
// sx_lif_rxm_chk.sv : receive fill rate and resume rule
// =============================================================================

module sx_lif_rxm_chk #(
    parameter RATE_W     = 16,
    parameter RATE_INC   = 53669,
    parameter FILL_WORDS = 2550
) (
    input logic         clk,
    input logic         rst_n,
    input logic         dsk_aligned,
    input logic [255:0] rx_data,
    input logic         rx_valid,
    input logic         rx_sof,
    input logic         rxm_data_mode,
    input logic         rxm_odd_read,
    input logic         rxm_even_read,
    input logic         rxm_emit,
    input logic         rxm_emit_word0,
    input logic         rxm_descr,
    input logic [  3:0] rxm_even_ld,
    input logic [  3:0] rxm_hold_ld,
    input logic [  3:0] rxm_emit_sel,
    input logic [  3:0] rxm_mzero,
    input logic [  3:0] rxm_mword0,
    input logic [ 63:0] rxm_scr
);

  // ---------------------------------------------------------------------------
  // Shadow rate accumulator and fill count
  // ---------------------------------------------------------------------------

  // The accumulator runs every cycle from reset, and its carry reaches
  // rx_valid two edges after the add. The fill count holds the fill words
  // sent after the last loss of alignment.
  logic        [RATE_W-1:0] chk_acc_q;
  logic        [  RATE_W:0] chk_acc_sum;
  logic                     chk_tick_q;
  logic                     chk_tick_q2;
  logic                     chk_aligned_q;
  int unsigned              chk_fill_q;

  assign chk_acc_sum = {1'b0, chk_acc_q} + (RATE_W + 1)'(RATE_INC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_acc_q     <= '0;
      chk_tick_q    <= 1'b0;
      chk_tick_q2   <= 1'b0;
      chk_aligned_q <= 1'b0;
      chk_fill_q    <= 0;
    end else begin
      chk_acc_q     <= chk_acc_sum[RATE_W-1:0];
      chk_tick_q    <= chk_acc_sum[RATE_W];
      chk_tick_q2   <= chk_tick_q;
      chk_aligned_q <= dsk_aligned;
      if (chk_aligned_q && !dsk_aligned) begin
        chk_fill_q <= 0;
      end else if (rx_valid && !rxm_data_mode) begin
        chk_fill_q <= chk_fill_q + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill and resume
  // ---------------------------------------------------------------------------

  a_fill_follows_accumulator :
  assert property (@(posedge clk) disable iff (!rst_n) !rxm_data_mode |-> (rx_valid == chk_tick_q2));

  a_fill_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && !rxm_data_mode) |-> (rx_data == {256{1'b1}}));

  a_no_sof_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sof |-> (rx_valid && rxm_data_mode));

  a_resume_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rxm_data_mode
  ) |-> (rx_sof && chk_fill_q >= FILL_WORDS));

  a_no_sof_before_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sof |-> (chk_fill_q >= FILL_WORDS));

  a_data_only_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_data_mode |-> $past(dsk_aligned, 2));

  // ---------------------------------------------------------------------------
  // Field copies
  // ---------------------------------------------------------------------------

  a_copies_even :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_even_ld == {4{rxm_even_read}});

  a_copies_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rxm_hold_ld == {4{rxm_odd_read}}) && (rxm_emit_sel == {4{rxm_odd_read}}));

  a_copies_mask_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_emit |-> ((rxm_mword0 == {4{rxm_emit_word0}}) && (rxm_mzero == {4{!rxm_descr}})));

  a_copies_scrambler :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rxm_scr[15:0] == rxm_scr[31:16]) && (rxm_scr[15:0] == rxm_scr[47:32]) &&
      (rxm_scr[15:0] == rxm_scr[63:48]));

endmodule

bind sx_lif_rxm sx_lif_rxm_chk u_sx_lif_rxm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dsk_aligned(dsk_aligned),
    .rx_data(rx_data),
    .rx_valid(rx_valid),
    .rx_sof(rx_sof),
    .rxm_data_mode(rxm_data_mode),
    .rxm_odd_read(rxm_odd_read),
    .rxm_even_read(rxm_even_read),
    .rxm_emit(rxm_emit),
    .rxm_emit_word0(rxm_emit_word0),
    .rxm_descr(rxm_descr),
    .rxm_even_ld({
      g_field[3].rxm_even_ld_q,
      g_field[2].rxm_even_ld_q,
      g_field[1].rxm_even_ld_q,
      g_field[0].rxm_even_ld_q
    }),
    .rxm_hold_ld({
      g_field[3].rxm_hold_ld_q,
      g_field[2].rxm_hold_ld_q,
      g_field[1].rxm_hold_ld_q,
      g_field[0].rxm_hold_ld_q
    }),
    .rxm_emit_sel({
      g_field[3].rxm_emit_sel_q,
      g_field[2].rxm_emit_sel_q,
      g_field[1].rxm_emit_sel_q,
      g_field[0].rxm_emit_sel_q
    }),
    .rxm_mzero({
      g_field[3].rxm_mzero_q, g_field[2].rxm_mzero_q, g_field[1].rxm_mzero_q, g_field[0].rxm_mzero_q
    }),
    .rxm_mword0({
      g_field[3].rxm_mword0_q,
      g_field[2].rxm_mword0_q,
      g_field[1].rxm_mword0_q,
      g_field[0].rxm_mword0_q
    }),
    .rxm_scr({
      g_field[3].rxm_scr_q, g_field[2].rxm_scr_q, g_field[1].rxm_scr_q, g_field[0].rxm_scr_q
    })
);
