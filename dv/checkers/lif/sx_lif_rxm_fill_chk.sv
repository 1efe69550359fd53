// =============================================================================
// sx_lif_rxm_fill_chk.sv : fill words before every aligned word
// =============================================================================

module sx_lif_rxm_fill_chk #(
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
    input logic         rxm_data_mode
);

  // ---------------------------------------------------------------------------
  // Reference rate and fill count
  // ---------------------------------------------------------------------------

  // Fill words are counted from the cycle after a loss of alignment reaches
  // the unit, so a fill word already on its way out at the loss is not
  // counted. This is the definition of the formal proof.
  logic [RATE_W-1:0] acc_q;
  logic [  RATE_W:0] acc_sum;
  logic              tick_q;
  logic              tick_q2;
  logic              aligned_q;
  logic              loss_q;
  logic              mode_q;
  int unsigned       fill_q;

  assign acc_sum = {1'b0, acc_q} + (RATE_W + 1)'(RATE_INC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q     <= '0;
      tick_q    <= 1'b0;
      tick_q2   <= 1'b0;
      aligned_q <= 1'b0;
      loss_q    <= 1'b0;
      mode_q    <= 1'b0;
      fill_q    <= 0;
    end else begin
      acc_q     <= acc_sum[RATE_W-1:0];
      tick_q    <= acc_sum[RATE_W];
      tick_q2   <= tick_q;
      aligned_q <= dsk_aligned;
      loss_q    <= aligned_q && !dsk_aligned;
      mode_q    <= rxm_data_mode;
      if (loss_q) begin
        fill_q <= 0;
      end else if (rx_valid && !rxm_data_mode) begin
        fill_q <= fill_q + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_fill_rate :
  assert property (@(posedge clk) disable iff (!rst_n) !rxm_data_mode |-> (rx_valid == tick_q2))
  else $error("a_fill_rate: fill valid %0b off the accumulator", rx_valid);

  a_fill_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && !rxm_data_mode) |-> (rx_data == {256{1'b1}} && !rx_sof))
  else $error("a_fill_word: fill word is not all ones");

  a_fill_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_valid && rxm_data_mode) |-> (fill_q >= FILL_WORDS))
  else $error("a_fill_first: aligned word after %0d fill words", fill_q);

  a_resume_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rxm_data_mode && !mode_q) |-> (rx_valid && rx_sof))
  else $error("a_resume_sof: aligned data resumes without a frame start");

endmodule

bind sx_lif_rxm sx_lif_rxm_fill_chk u_sx_lif_rxm_fill_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dsk_aligned  (dsk_aligned),
    .rx_data      (rx_data),
    .rx_valid     (rx_valid),
    .rx_sof       (rx_sof),
    .rxm_data_mode(rxm_data_mode)
);
