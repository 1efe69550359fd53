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
  localparam SCR_W = 16;
  localparam FIELDS = WORD_W / LANE_W;

  localparam [RATE_W-1:0] RATE_INC = SX_LIF_RATE_INC;
  localparam [FILL_W-1:0] FILL_WORDS = SX_LIF_FILL_WORDS;
  localparam [WORD_W-1:0] FILL_WORD = SX_LIF_FILL_WORD;
  localparam [WORD_W-1:0] SCR_WORD0 = SX_LIF_SCR_WORD0;
  localparam [SCR_W-1:0] SCR_STATE1 = SX_LIF_SCR_STATE1;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------

  wire              rxm_in_valid;
  wire              rxm_in_sof;
  reg               rxm_in_valid_q;
  reg               rxm_in_sof_q;
  reg  [ IDX_W-1:0] rxm_in_rot_q;
  reg               rxm_ctrl_descr_q;
  reg  [WORD_W-1:0] rxm_in_data_q;

  assign rxm_in_valid = dsk_valid && dsk_aligned;
  assign rxm_in_sof   = rxm_in_valid && dsk_sof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_in_valid_q   <= 1'b0;
      rxm_in_sof_q     <= 1'b0;
      rxm_in_rot_q     <= {IDX_W{1'b0}};
      rxm_ctrl_descr_q <= 1'b0;
    end else begin
      rxm_in_valid_q   <= rxm_in_valid;
      rxm_in_sof_q     <= rxm_in_sof;
      rxm_ctrl_descr_q <= ctrl_descr_en;
      if (rxm_in_sof) begin
        rxm_in_rot_q <= dsk_fcnt[IDX_W-1:0];
      end
    end
  end

  // Taken every cycle, because it is used only in the cycle after a valid
  always @(posedge clk) begin
    rxm_in_data_q <= dsk_data;
  end

  // ---------------------------------------------------------------------------
  // Read pairing
  // ---------------------------------------------------------------------------

  // Reads 2q and 2q + 1 hold the two halves of block q of every lane. The
  // even read is kept, the odd read forms words 2q and 2q + 1, and the odd
  // word waits for the next read so that every read yields one word.
  wire rxm_odd_read;
  wire rxm_even_read;
  wire rxm_emit;
  wire rxm_emit_word0;
  wire rxm_descr;
  reg  rxm_par_q;
  reg  rxm_first_q;
  reg  rxm_held_q;
  reg  rxm_descr_q;
  reg  rxm_par_next;
  reg  rxm_first_next;
  reg  rxm_held_next;
  wire rxm_descr_next;

  assign rxm_odd_read   = rxm_in_valid_q && rxm_par_q && !rxm_in_sof_q;
  assign rxm_even_read  = rxm_in_valid_q && !rxm_odd_read;
  assign rxm_emit       = rxm_odd_read || (rxm_even_read && rxm_held_q);
  assign rxm_emit_word0 = rxm_odd_read && rxm_first_q;
  assign rxm_descr      = rxm_emit_word0 ? rxm_ctrl_descr_q : rxm_descr_q;
  assign rxm_descr_next = rxm_emit ? rxm_descr : rxm_descr_q;

  always @* begin
    rxm_par_next   = rxm_par_q;
    rxm_first_next = rxm_first_q;
    rxm_held_next  = rxm_held_q;
    if (!dsk_aligned) begin
      rxm_par_next   = 1'b0;
      rxm_first_next = 1'b0;
      rxm_held_next  = 1'b0;
    end else if (rxm_odd_read) begin
      rxm_par_next  = 1'b0;
      rxm_held_next = 1'b1;
    end else if (rxm_even_read) begin
      rxm_par_next   = 1'b1;
      rxm_first_next = rxm_in_sof_q;
      rxm_held_next  = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_par_q   <= 1'b0;
      rxm_first_q <= 1'b0;
      rxm_held_q  <= 1'b0;
      rxm_descr_q <= 1'b0;
    end else begin
      rxm_par_q   <= rxm_par_next;
      rxm_first_q <= rxm_first_next;
      rxm_held_q  <= rxm_held_next;
      rxm_descr_q <= rxm_descr_next;
    end
  end

  // The wide data registers take their enables and selects from copies
  // decoded a cycle early, each copy serving one 64-bit field. One register
  // drove close to 400 mux inputs and missed the clock by 570 ps as mapped.
  wire rxm_odd_ahead;
  wire rxm_even_ahead;
  wire rxm_word0_ahead;
  wire rxm_mzero_ahead;

  assign rxm_odd_ahead   = rxm_in_valid && rxm_par_next && !rxm_in_sof;
  assign rxm_even_ahead  = rxm_in_valid && !rxm_odd_ahead;
  assign rxm_word0_ahead = rxm_odd_ahead && rxm_first_next;
  assign rxm_mzero_ahead = !(rxm_word0_ahead ? ctrl_descr_en : rxm_descr_next);

  // ---------------------------------------------------------------------------
  // Frame lane picks
  // ---------------------------------------------------------------------------

  // Field f of a pair word carries block slot j, half h, where slot j comes
  // from logical lane (m + j) mod 4. Each field keeps a one-hot pick of the
  // physical lane that carries it.
  reg [2*FIELDS*LANES-1:0] rxm_pick;
  reg [2*FIELDS*LANES-1:0] rxm_pick_q;

  always @* begin : p_pick
    integer pair;
    integer field;
    integer phys;
    reg [IDX_W-1:0] lane;
    for (pair = 0; pair < 2; pair = pair + 1) begin
      for (field = 0; field < FIELDS; field = field + 1) begin
        lane = rxm_in_rot_q + ((pair == 1) ? 2'd2 : 2'd0) + ((field >= 2) ? 2'd0 : 2'd1);
        for (phys = 0; phys < LANES; phys = phys + 1) begin
          rxm_pick[(pair*FIELDS+field)*LANES+phys] = (dsk_map[phys*IDX_W+:IDX_W] == lane);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_pick_q <= {(2 * FIELDS * LANES) {1'b0}};
    end else if (rxm_in_sof_q) begin
      rxm_pick_q <= rxm_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Recombination, emission and descrambler mask
  // ---------------------------------------------------------------------------

  // The register state belongs to the next word after word 0, and word 0
  // loads it, so its reset value is never used.
  wire [ SCR_W-1:0] rxm_scr_next   [0:FIELDS-1];
  reg  [WORD_W-1:0] rxm_even_q;
  reg  [WORD_W-1:0] rxm_held_word_q;
  reg  [WORD_W-1:0] rxm_emit_data_q;
  reg  [WORD_W-1:0] rxm_emit_mask_q;
  reg  [WORD_W-1:0] rxm_pair_even;
  reg  [WORD_W-1:0] rxm_pair_odd;

  genvar field;
  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_field

      localparam LSB = field * LANE_W;
      localparam HALF = (field % 2 == 1) ? 0 : 1;

      reg              rxm_even_ld_q;
      reg              rxm_hold_ld_q;
      reg              rxm_emit_sel_q;
      reg              rxm_mzero_q;
      reg              rxm_mword0_q;
      reg [ SCR_W-1:0] rxm_scr_q;
      reg [LANE_W-1:0] rxm_even_field;
      reg [LANE_W-1:0] rxm_odd_field;

      // Field copies of the decodes
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rxm_even_ld_q  <= 1'b0;
          rxm_hold_ld_q  <= 1'b0;
          rxm_emit_sel_q <= 1'b0;
          rxm_mzero_q    <= 1'b1;
          rxm_mword0_q   <= 1'b0;
        end else begin
          rxm_even_ld_q  <= rxm_even_ahead;
          rxm_hold_ld_q  <= rxm_odd_ahead;
          rxm_emit_sel_q <= rxm_odd_ahead;
          rxm_mzero_q    <= rxm_mzero_ahead;
          rxm_mword0_q   <= rxm_word0_ahead;
        end
      end

      // Field copy of the scrambler state
      assign rxm_scr_next[field] = rxm_emit_word0 ? SCR_STATE1 : sx_lif_scr_step(rxm_scr_q);

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rxm_scr_q <= {SCR_W{1'b0}};
        end else if (rxm_emit) begin
          rxm_scr_q <= rxm_scr_next[field];
        end
      end

      // Even read of physical lane field
      always @(posedge clk) begin
        if (rxm_even_ld_q) begin
          rxm_even_q[LSB+:LANE_W] <= rxm_in_data_q[LSB+:LANE_W];
        end
      end

      // Pair fields through the one-hot picks
      always @* begin : p_field
        integer phys;
        rxm_even_field = {LANE_W{1'b0}};
        rxm_odd_field  = {LANE_W{1'b0}};
        for (phys = 0; phys < LANES; phys = phys + 1) begin
          if (rxm_pick_q[field*LANES+phys]) begin
            rxm_even_field = rxm_even_field |
                (HALF == 0 ? rxm_even_q[phys*LANE_W+:LANE_W] : rxm_in_data_q[phys*LANE_W+:LANE_W]);
          end
          if (rxm_pick_q[(FIELDS+field)*LANES+phys]) begin
            rxm_odd_field = rxm_odd_field |
                (HALF == 0 ? rxm_even_q[phys*LANE_W+:LANE_W] : rxm_in_data_q[phys*LANE_W+:LANE_W]);
          end
        end
        rxm_pair_even[LSB+:LANE_W] = rxm_even_field;
        rxm_pair_odd[LSB+:LANE_W]  = rxm_odd_field;
      end

      // Each copy of the state drives its own quarter of the mask
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] rxm_scr_mask;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [LANE_W-1:0] rxm_mask_field;

      assign rxm_scr_mask = sx_lif_scr_mask(rxm_scr_q);

      always @* begin
        if (rxm_mzero_q) begin
          rxm_mask_field = {LANE_W{1'b0}};
        end else if (rxm_mword0_q) begin
          rxm_mask_field = SCR_WORD0[LSB+:LANE_W];
        end else begin
          rxm_mask_field = rxm_scr_mask[LSB+:LANE_W];
        end
      end

      // Both emission registers are taken every cycle, because they are used
      // only in the cycle after an emission.
      always @(posedge clk) begin
        if (rxm_hold_ld_q) begin
          rxm_held_word_q[LSB+:LANE_W] <= rxm_pair_odd[LSB+:LANE_W];
        end
        rxm_emit_data_q[LSB+:LANE_W] <= rxm_emit_sel_q ? rxm_pair_even[LSB+:LANE_W] :
            rxm_held_word_q[LSB+:LANE_W];
        rxm_emit_mask_q[LSB+:LANE_W] <= rxm_mask_field;
      end

    end
  endgenerate

  reg rxm_emit_valid_q;
  reg rxm_emit_word0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_emit_valid_q <= 1'b0;
      rxm_emit_word0_q <= 1'b0;
    end else begin
      rxm_emit_valid_q <= rxm_emit && dsk_aligned;
      rxm_emit_word0_q <= rxm_emit_word0;
    end
  end

  // ---------------------------------------------------------------------------
  // Descrambling
  // ---------------------------------------------------------------------------

  reg [WORD_W-1:0] rxm_xor_q;
  reg              rxm_xor_valid_q;
  reg              rxm_xor_word0_q;

  always @(posedge clk) begin
    rxm_xor_q <= rxm_emit_data_q ^ rxm_emit_mask_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_xor_valid_q <= 1'b0;
      rxm_xor_word0_q <= 1'b0;
    end else begin
      rxm_xor_valid_q <= rxm_emit_valid_q && dsk_aligned;
      rxm_xor_word0_q <= rxm_emit_word0_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Rate accumulator and fill
  // ---------------------------------------------------------------------------

  reg  [RATE_W-1:0] rxm_acc_q;
  reg               rxm_tick_q;
  wire [  RATE_W:0] rxm_acc_sum;

  assign rxm_acc_sum = {1'b0, rxm_acc_q} + {1'b0, RATE_INC};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_acc_q  <= {RATE_W{1'b0}};
      rxm_tick_q <= 1'b0;
    end else begin
      rxm_acc_q  <= rxm_acc_sum[RATE_W-1:0];
      rxm_tick_q <= rxm_acc_sum[RATE_W];
    end
  end

  // Data resumes at word 0 of an aligned frame after the fill of a loss. The
  // mode is decided with the word in the emission register and applied one
  // stage later, together with that word.
  reg               rxm_aligned_q;
  reg               rxm_mode_q;
  reg  [FILL_W-1:0] rxm_fill_cnt_q;
  wire              rxm_loss;
  wire              rxm_fill_done;
  wire              rxm_resume;
  wire              rxm_mode;

  assign rxm_loss      = rxm_aligned_q && !dsk_aligned;
  assign rxm_fill_done = (rxm_fill_cnt_q == FILL_WORDS);
  assign rxm_resume    = rxm_emit_valid_q && rxm_emit_word0_q && rxm_fill_done;
  assign rxm_mode      = dsk_aligned && (rxm_mode_q || rxm_resume);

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
      end else if (!rxm_mode_q && rxm_tick_q && !rxm_fill_done) begin
        rxm_fill_cnt_q <= rxm_fill_cnt_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  reg              rx_valid_q;
  reg              rx_sof_q;
  reg              rx_data_mode_q;
  reg [WORD_W-1:0] rx_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q     <= 1'b0;
      rx_sof_q       <= 1'b0;
      rx_data_mode_q <= 1'b0;
    end else begin
      rx_valid_q     <= rxm_mode_q ? rxm_xor_valid_q : rxm_tick_q;
      rx_sof_q       <= rxm_mode_q && rxm_xor_valid_q && rxm_xor_word0_q;
      rx_data_mode_q <= rxm_mode_q;
    end
  end

  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_out

      localparam LSB = field * LANE_W;

      reg rxm_mode_cp_q;

      // Field copy of the mode
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rxm_mode_cp_q <= 1'b0;
        end else begin
          rxm_mode_cp_q <= rxm_mode;
        end
      end

      always @(posedge clk) begin
        rx_data_q[LSB+:LANE_W] <= rxm_mode_cp_q ? rxm_xor_q[LSB+:LANE_W] : FILL_WORD[LSB+:LANE_W];
      end

    end
  endgenerate

  assign rx_data       = rx_data_q;
  assign rx_valid      = rx_valid_q;
  assign rx_sof        = rx_sof_q;
  assign rxm_data_mode = rx_data_mode_q;

endmodule
