// =============================================================================
// sx_lif_rxm_fv.sv : receive fill rate and resume rule proof
// =============================================================================

module sx_lif_rxm_fv (
    input logic         clk,
    input logic         dsk_valid,
    input logic [255:0] dsk_data,
    input logic         dsk_sof,
    input logic [  7:0] dsk_fcnt,
    input logic         dsk_aligned,
    input logic [  7:0] dsk_map,
    input logic         ctrl_descr_en
);

  `include "sx_lif_params.vh"

  // verilog_format: off
  localparam RATE_W     = SX_LIF_RATE_W;
  localparam FILL_W     = SX_LIF_FILL_CNT_W;
  localparam [RATE_W-1:0] RATE_INC   = SX_LIF_RATE_INC;
  localparam [FILL_W-1:0] FILL_WORDS = SX_LIF_FILL_WORDS;
  localparam [255:0]      FILL_WORD  = SX_LIF_FILL_WORD;
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  // Reset is low in the first cycle only
  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic [255:0] rx_data;
  logic         rx_valid;
  logic         rx_sof;
  logic         rxm_data_mode;

  sx_lif_rxm u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dsk_valid    (dsk_valid),
      .dsk_data     (dsk_data),
      .dsk_sof      (dsk_sof),
      .dsk_fcnt     (dsk_fcnt),
      .dsk_aligned  (dsk_aligned),
      .dsk_map      (dsk_map),
      .ctrl_descr_en(ctrl_descr_en),
      .rx_data      (rx_data),
      .rx_valid     (rx_valid),
      .rx_sof       (rx_sof),
      .rxm_data_mode(rxm_data_mode)
  );

  // ===========================================================================
  // Deskew contract
  // ===========================================================================

  // Lockstep reads leave only while aligned, the first aligned cycle carries
  // the read of a frame start, and the lane map is held while aligned. Frame
  // lengths and counts are left free.
  logic       aligned_q;
  logic [7:0] map_q;

  always @(posedge clk) begin
    aligned_q <= rst_n && dsk_aligned;
    map_q     <= dsk_map;
  end

  always @* begin
    if (rst_n) begin
      m_valid_aligned : assume (!dsk_valid || dsk_aligned);
      m_sof_valid : assume (!dsk_sof || dsk_valid);
      m_start_sof : assume (!(dsk_aligned && !aligned_q) || (dsk_valid && dsk_sof));
      m_map_held : assume (!(dsk_aligned && aligned_q) || dsk_map == map_q);
    end
  end

  // ===========================================================================
  // Reference rate and fill count
  // ===========================================================================

  // The accumulator runs from reset and is never restarted. Fill words are
  // counted from the cycle after a loss of alignment reaches the unit, so
  // a fill word already on its way out at the loss is not counted.
  logic [RATE_W-1:0] acc_q;
  logic [  RATE_W:0] acc_sum;
  logic              tick_q;
  logic              tick_q2;
  logic              loss;
  logic              loss_q;
  logic [FILL_W-1:0] fill_q;
  logic              mode_q;

  assign acc_sum = {1'b0, acc_q} + {1'b0, RATE_INC};
  assign loss    = aligned_q && !dsk_aligned;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_q   <= {RATE_W{1'b0}};
      tick_q  <= 1'b0;
      tick_q2 <= 1'b0;
      loss_q  <= 1'b0;
      fill_q  <= {FILL_W{1'b0}};
      mode_q  <= 1'b0;
    end else begin
      acc_q   <= acc_sum[RATE_W-1:0];
      tick_q  <= acc_sum[RATE_W];
      tick_q2 <= tick_q;
      loss_q  <= loss;
      mode_q  <= rxm_data_mode;
      if (loss_q) begin
        fill_q <= {FILL_W{1'b0}};
      end else if (rx_valid && !rxm_data_mode && fill_q != FILL_WORDS) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      // Fill at the nominal rate, as the fill word, without a frame start
      if (!rxm_data_mode) begin
        a_fill_rate : assert (rx_valid == tick_q2);
        a_fill_no_sof : assert (!rx_sof);
      end
      if (rx_valid && !rxm_data_mode) begin
        a_fill_word : assert (rx_data == FILL_WORD);
      end

      // No aligned word before the fill of the last loss is complete
      if (rx_valid && rxm_data_mode) begin
        a_fill_first : assert (fill_q == FILL_WORDS);
      end

      // Aligned data resumes with word 0 of a frame
      if (rxm_data_mode && !mode_q) begin
        a_resume_sof : assert (rx_valid && rx_sof);
      end
      if (rx_sof) begin
        a_sof_data : assert (rx_valid && rxm_data_mode);
      end
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  logic [FILL_W-1:0] fill_seen;

  assign fill_seen = (rx_valid && !rxm_data_mode && fill_q != FILL_WORDS) ? fill_q + 1'b1 : fill_q;

  always @* begin
    if (rst_n) begin
      a_acc : assert (u_dut.rxm_acc_q == acc_q && u_dut.rxm_tick_q == tick_q);
      a_aligned : assert (u_dut.rxm_aligned_q == aligned_q);
      a_fill_max : assert (fill_q <= FILL_WORDS && u_dut.rxm_fill_cnt_q <= FILL_WORDS);
      if (loss_q) begin
        a_loss_count : assert (u_dut.rxm_fill_cnt_q <= 1'b1 && !u_dut.rxm_mode_q);
      end else begin
        a_count : assert (u_dut.rxm_fill_cnt_q == fill_seen);
      end
      if (u_dut.rxm_mode_q) begin
        a_mode_full : assert (u_dut.rxm_fill_cnt_q == FILL_WORDS);
      end
      if (rxm_data_mode) begin
        a_data_full : assert (fill_q == FILL_WORDS);
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      c_fill : cover (rx_valid && !rxm_data_mode && fill_q == 3);
    end
  end

endmodule
