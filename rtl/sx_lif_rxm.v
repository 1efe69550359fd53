// =============================================================================
// sx_lif_rxm.v : lane reorder, recombination, descrambling and fill
// =============================================================================

module sx_lif_rxm (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         dsk_valid,
    input  wire [255:0] dsk_data,
    input  wire         dsk_sof,
    // The frame count sets only the rotation, its low two bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  7:0] dsk_fcnt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         dsk_aligned,
    input  wire [  7:0] dsk_map,
    input  wire         ctrl_descr_en,
    output wire [255:0] rx_data,
    output wire         rx_valid,
    output wire         rx_sof,
    output wire         rxm_data_mode
);

  `include "sx_lif_params.vh"
  `include "sx_lif_scr.vh"

  localparam LANES = SX_LIF_LANES;
  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam WORD_W = SX_LIF_WORD_BITS;
  localparam IDX_W = SX_LIF_LANE_IDX_W;
  localparam RATE_W = SX_LIF_RATE_W;
  localparam FILL_W = SX_LIF_FILL_CNT_W;

  localparam [RATE_W-1:0] RATE_INC = SX_LIF_RATE_INC;
  localparam [FILL_W-1:0] FILL_WORDS = SX_LIF_FILL_WORDS;
  localparam [WORD_W-1:0] FILL_WORD = SX_LIF_FILL_WORD;
  localparam [15:0] SCR_STATE1 = SX_LIF_SCR_STATE1;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  reg              rxm_in_valid_q;
  reg              rxm_in_sof_q;
  reg [ IDX_W-1:0] rxm_in_rot_q;
  reg [WORD_W-1:0] rxm_in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_in_valid_q <= 1'b0;
      rxm_in_sof_q   <= 1'b0;
      rxm_in_rot_q   <= {IDX_W{1'b0}};
    end else begin
      rxm_in_valid_q <= dsk_valid && dsk_aligned;
      rxm_in_sof_q   <= dsk_valid && dsk_aligned && dsk_sof;
      if (dsk_valid && dsk_sof) begin
        rxm_in_rot_q <= dsk_fcnt[IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (dsk_valid) begin
      rxm_in_data_q <= dsk_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame lane select
  // ---------------------------------------------------------------------------

  // Block slot j of a read pair comes from logical lane (m + j) mod 4, which
  // physical lane p carries when its map entry equals it.
  reg [LANES*IDX_W-1:0] rxm_frame_sel;
  reg [LANES*IDX_W-1:0] rxm_sel_q;
  reg [      IDX_W-1:0] rxm_slot_lane;

  always @* begin : p_frame_sel
    integer slot;
    integer phys;
    rxm_frame_sel = {(LANES * IDX_W) {1'b0}};
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      rxm_slot_lane = rxm_in_rot_q + slot[IDX_W-1:0];
      for (phys = 0; phys < LANES; phys = phys + 1) begin
        if (dsk_map[phys*IDX_W+:IDX_W] == rxm_slot_lane) begin
          rxm_frame_sel[slot*IDX_W+:IDX_W] = phys[IDX_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_sel_q <= {(LANES * IDX_W) {1'b0}};
    end else if (rxm_in_sof_q) begin
      rxm_sel_q <= rxm_frame_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Recombination
  // ---------------------------------------------------------------------------

  // Reads 2q and 2q + 1 hold the two halves of block q of every lane. The
  // even read is kept, the odd read forms words 2q and 2q + 1, and the odd
  // word waits for the next read so that every read yields one word.
  wire              rxm_odd_read;
  wire              rxm_even_read;
  reg               rxm_par_q;
  reg               rxm_first_q;
  reg               rxm_held_q;
  reg  [WORD_W-1:0] rxm_even_q;
  reg  [WORD_W-1:0] rxm_held_word_q;
  reg  [WORD_W-1:0] rxm_pair_even;
  reg  [WORD_W-1:0] rxm_pair_odd;
  reg  [ IDX_W-1:0] rxm_slot_phys;

  assign rxm_odd_read  = rxm_in_valid_q && rxm_par_q && !rxm_in_sof_q;
  assign rxm_even_read = rxm_in_valid_q && !rxm_odd_read;

  // Word 2q is slots 0 and 1, word 2q + 1 slots 2 and 3, each block first
  // half from the even read.
  always @* begin : p_pair
    integer slot;
    rxm_pair_even = {WORD_W{1'b0}};
    rxm_pair_odd  = {WORD_W{1'b0}};
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      rxm_slot_phys = rxm_sel_q[slot*IDX_W+:IDX_W];
      if (slot < 2) begin
        rxm_pair_even[WORD_W-1-slot*2*LANE_W-:LANE_W] = rxm_even_q[rxm_slot_phys*LANE_W+:LANE_W];
        rxm_pair_even[WORD_W-1-(slot*2+1)*LANE_W-:LANE_W] =
            rxm_in_data_q[rxm_slot_phys*LANE_W+:LANE_W];
      end else begin
        rxm_pair_odd[WORD_W-1-(slot-2)*2*LANE_W-:LANE_W] = rxm_even_q[rxm_slot_phys*LANE_W+:LANE_W];
        rxm_pair_odd[WORD_W-1-((slot-2)*2+1)*LANE_W-:LANE_W] =
            rxm_in_data_q[rxm_slot_phys*LANE_W+:LANE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_par_q   <= 1'b0;
      rxm_first_q <= 1'b0;
      rxm_held_q  <= 1'b0;
    end else if (!dsk_aligned) begin
      rxm_par_q   <= 1'b0;
      rxm_first_q <= 1'b0;
      rxm_held_q  <= 1'b0;
    end else if (rxm_odd_read) begin
      rxm_par_q  <= 1'b0;
      rxm_held_q <= 1'b1;
    end else if (rxm_even_read) begin
      rxm_par_q   <= 1'b1;
      rxm_first_q <= rxm_in_sof_q;
      rxm_held_q  <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rxm_even_read) begin
      rxm_even_q <= rxm_in_data_q;
    end
    if (rxm_odd_read) begin
      rxm_held_word_q <= rxm_pair_odd;
    end
  end

  // ---------------------------------------------------------------------------
  // Word emission and descrambler mask
  // ---------------------------------------------------------------------------

  // The register state belongs to the next word after word 0. The enable is
  // taken at word 0, so a frame is never half descrambled.
  wire              rxm_emit;
  wire              rxm_emit_word0;
  reg               rxm_emit_valid_q;
  reg               rxm_emit_word0_q;
  reg  [WORD_W-1:0] rxm_emit_data_q;
  reg  [WORD_W-1:0] rxm_emit_mask_q;
  reg  [      15:0] rxm_scr_state_q;
  reg               rxm_descr_q;
  wire              rxm_descr;
  wire [WORD_W-1:0] rxm_scr_mask;
  wire [      15:0] rxm_scr_step;
  wire [      15:0] rxm_scr_next;
  reg  [WORD_W-1:0] rxm_mask;

  assign rxm_emit = rxm_odd_read || (rxm_even_read && rxm_held_q);
  assign rxm_emit_word0 = rxm_odd_read && rxm_first_q;
  assign rxm_descr = rxm_emit_word0 ? ctrl_descr_en : rxm_descr_q;
  assign rxm_scr_mask = sx_lif_scr_mask(rxm_scr_state_q);
  assign rxm_scr_step = sx_lif_scr_step(rxm_scr_state_q);
  assign rxm_scr_next = rxm_emit_word0 ? SCR_STATE1 : rxm_scr_step;

  always @* begin
    if (!rxm_descr) begin
      rxm_mask = {WORD_W{1'b0}};
    end else if (rxm_emit_word0) begin
      rxm_mask = SX_LIF_SCR_WORD0;
    end else begin
      rxm_mask = rxm_scr_mask;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_emit_valid_q <= 1'b0;
      rxm_emit_word0_q <= 1'b0;
      rxm_scr_state_q  <= SCR_STATE1;
      rxm_descr_q      <= 1'b0;
    end else begin
      rxm_emit_valid_q <= rxm_emit && dsk_aligned;
      rxm_emit_word0_q <= rxm_emit_word0;
      if (rxm_emit) begin
        rxm_scr_state_q <= rxm_scr_next;
        rxm_descr_q     <= rxm_descr;
      end
    end
  end

  always @(posedge clk) begin
    if (rxm_emit) begin
      rxm_emit_data_q <= rxm_odd_read ? rxm_pair_even : rxm_held_word_q;
      rxm_emit_mask_q <= rxm_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Rate accumulator and fill
  // ---------------------------------------------------------------------------

  reg  [RATE_W-1:0] rxm_acc_q;
  wire [  RATE_W:0] rxm_acc_sum;
  wire              rxm_tick;

  assign rxm_acc_sum = {1'b0, rxm_acc_q} + {1'b0, RATE_INC};
  assign rxm_tick    = rxm_acc_sum[RATE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_acc_q <= {RATE_W{1'b0}};
    end else begin
      rxm_acc_q <= rxm_acc_sum[RATE_W-1:0];
    end
  end

  // Data resumes at word 0 of an aligned frame after the fill of a loss. A
  // fill tick in the cycle of the loss is not counted, so the fill is never
  // short by the word already on its way.
  reg               rxm_aligned_q;
  reg               rxm_mode_q;
  reg  [FILL_W-1:0] rxm_fill_cnt_q;
  wire              rxm_loss;
  wire              rxm_fill_done;
  wire              rxm_resume;
  wire              rxm_mode;

  assign rxm_loss = rxm_aligned_q && !dsk_aligned;
  assign rxm_fill_done = (rxm_fill_cnt_q == FILL_WORDS);
  assign rxm_resume = rxm_emit_valid_q && rxm_emit_word0_q && rxm_fill_done;
  assign rxm_mode = dsk_aligned && (rxm_mode_q || rxm_resume);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_aligned_q  <= 1'b0;
      rxm_mode_q     <= 1'b0;
      rxm_fill_cnt_q <= {FILL_W{1'b0}};
    end else begin
      rxm_aligned_q <= dsk_aligned;
      rxm_mode_q    <= rxm_mode;
      if (rxm_loss) begin
        rxm_fill_cnt_q <= {FILL_W{1'b0}};
      end else if (!rxm_mode && rxm_tick && !rxm_fill_done) begin
        rxm_fill_cnt_q <= rxm_fill_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  reg              rx_valid_q;
  reg              rx_sof_q;
  reg [WORD_W-1:0] rx_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      rx_sof_q   <= 1'b0;
    end else begin
      rx_valid_q <= rxm_mode ? rxm_emit_valid_q : rxm_tick;
      rx_sof_q   <= rxm_mode && rxm_emit_valid_q && rxm_emit_word0_q;
    end
  end

  always @(posedge clk) begin
    if (rxm_mode) begin
      if (rxm_emit_valid_q) begin
        rx_data_q <= rxm_emit_data_q ^ rxm_emit_mask_q;
      end
    end else if (rxm_tick) begin
      rx_data_q <= FILL_WORD;
    end
  end

  assign rx_data       = rx_data_q;
  assign rx_valid      = rx_valid_q;
  assign rx_sof        = rx_sof_q;
  assign rxm_data_mode = rxm_mode_q;

endmodule
