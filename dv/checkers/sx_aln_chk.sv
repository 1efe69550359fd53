// =============================================================================
// sx_aln_chk.sv : aligner stream and superframe assertions
// =============================================================================

module sx_aln_rx_chk (
    input logic clk,
    input logic rst_n,
    input logic line_rx_valid,
    input logic aln_rx_valid,
    input logic aln_rx_sof,
    input logic aln_rx_sfs,
    input logic aln_rx_sf_end,
    input logic aln_rx_sf_ok,
    input logic aln_rx_slip,
    input logic aln_rx_lom,
    input logic aln_rx_oof,
    input logic aln_rx_mfas_lock
);

  localparam int LatencyCycles = 2;
  localparam int SfWords = 2040;
  localparam int FrameWords = 510;

  // ---------------------------------------------------------------------------
  // Reference counters
  // ---------------------------------------------------------------------------

  logic        [LatencyCycles-1:0] valid_history_q;
  logic                            sf_active_q;
  int unsigned                     sf_count_q;
  logic                            sf_end_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history_q <= '0;
    end else begin
      valid_history_q <= {valid_history_q[LatencyCycles-2:0], line_rx_valid};
    end
  end

  assign sf_end_due = aln_rx_valid && sf_active_q && (sf_count_q == SfWords);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_active_q <= 1'b0;
      sf_count_q  <= 0;
    end else if (aln_rx_valid) begin
      if (aln_rx_sfs) begin
        sf_active_q <= 1'b1;
        sf_count_q  <= 1;
      end else if (sf_end_due) begin
        sf_active_q <= 1'b0;
        sf_count_q  <= 0;
      end else if (sf_active_q) begin
        sf_count_q <= sf_count_q + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One output word per input word
  // ---------------------------------------------------------------------------

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_valid == valid_history_q[LatencyCycles-1]);

  a_marks_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aln_rx_sof || aln_rx_sfs || aln_rx_sf_end || aln_rx_slip || aln_rx_lom) |-> aln_rx_valid);

  // ---------------------------------------------------------------------------
  // Superframes
  // ---------------------------------------------------------------------------

  a_sfs_not_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_sfs |-> (!sf_active_q || sf_end_due));

  a_sf_end_at_2040 :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_sf_end == sf_end_due);

  a_sf_ok_with_end :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_sf_ok |-> aln_rx_sf_end);

  a_sfs_is_sof :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_sfs |-> aln_rx_sof);

  a_sfs_in_frame_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      aln_rx_sfs |-> (!aln_rx_oof && aln_rx_mfas_lock));

  a_unlocked_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_oof |-> !aln_rx_mfas_lock);

  a_lom_drops_lock :
  assert property (@(posedge clk) disable iff (!rst_n) aln_rx_lom |-> !aln_rx_mfas_lock);

  a_sof_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aln_rx_valid && !aln_rx_sfs) |->
      (aln_rx_sof == (sf_active_q && !sf_end_due && (sf_count_q % FrameWords == 0))));

endmodule

module sx_aln_tx_chk (
    input logic clk,
    input logic rst_n,
    input logic sys_tx_valid,
    input logic aln_tx_valid,
    input logic aln_tx_sof,
    input logic aln_tx_sfs,
    input logic aln_tx_framed,
    input logic aln_tx_sof_err
);

  localparam int FrameWords = 510;

  logic        valid_history_q;
  int unsigned frame_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history_q <= 1'b0;
      frame_count_q   <= 0;
    end else begin
      valid_history_q <= sys_tx_valid;
      if (aln_tx_valid) begin
        frame_count_q <= aln_tx_sof ? 1 : frame_count_q + 1;
      end
    end
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) aln_tx_valid == valid_history_q);

  a_marks_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aln_tx_sof || aln_tx_sfs || aln_tx_sof_err) |-> aln_tx_valid);

  a_sfs_is_sof :
  assert property (@(posedge clk) disable iff (!rst_n) aln_tx_sfs |-> aln_tx_sof);

  a_sof_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (aln_tx_valid && aln_tx_framed && $past(
      aln_tx_framed
  ) && frame_count_q != 0) |-> (aln_tx_sof == (frame_count_q == FrameWords)));

  a_framed_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(aln_tx_framed) |-> aln_tx_framed);

endmodule

bind sx_aln_rx sx_aln_rx_chk u_sx_aln_rx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .line_rx_valid   (line_rx_valid),
    .aln_rx_valid    (aln_rx_valid),
    .aln_rx_sof      (aln_rx_sof),
    .aln_rx_sfs      (aln_rx_sfs),
    .aln_rx_sf_end   (aln_rx_sf_end),
    .aln_rx_sf_ok    (aln_rx_sf_ok),
    .aln_rx_slip     (aln_rx_slip),
    .aln_rx_lom      (aln_rx_lom),
    .aln_rx_oof      (aln_rx_oof),
    .aln_rx_mfas_lock(aln_rx_mfas_lock)
);

bind sx_aln_tx sx_aln_tx_chk u_sx_aln_tx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sys_tx_valid  (sys_tx_valid),
    .aln_tx_valid  (aln_tx_valid),
    .aln_tx_sof    (aln_tx_sof),
    .aln_tx_sfs    (aln_tx_sfs),
    .aln_tx_framed (aln_tx_framed),
    .aln_tx_sof_err(aln_tx_sof_err)
);
