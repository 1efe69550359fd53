// =============================================================================
// sx_aln_rx.v : receive frame aligner and superframe marker
// =============================================================================

module sx_aln_rx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         line_rx_valid,
    input  wire [255:0] line_rx_data,
    input  wire [ 15:0] csr_lof_frames,
    output wire         aln_rx_valid,
    output wire [255:0] aln_rx_data,
    output wire         aln_rx_sof,
    output wire         aln_rx_sfs,
    output wire         aln_rx_sf_end,
    output wire         aln_rx_sf_ok,
    output wire         aln_rx_oof,
    output wire         aln_rx_lof,
    output wire         aln_rx_mfas_lock,
    output wire         aln_rx_slip,
    output wire         aln_rx_lom
);

  `include "sx_geom.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam BYTE_W = 8;
  localparam WORD_BYTES = SX_WORD_BITS / BYTE_W;
  localparam OFFSET_W = 5;
  localparam PAIR_BYTES = 2 * WORD_BYTES - 1;
  localparam SHIFT_16_BYTES = WORD_BYTES + 15;
  localparam SHIFT_8_BYTES = WORD_BYTES + 7;
  localparam SHIFT_4_BYTES = WORD_BYTES + 3;
  localparam SHIFT_2_BYTES = WORD_BYTES + 1;
  localparam FAS_BYTES = 6;
  localparam [BYTE_W-1:0] FAS_BYTE_A = 8'hF6;
  localparam [BYTE_W-1:0] FAS_BYTE_B = 8'h28;
  localparam FAS_A_BYTES = 3;
  localparam MFAS_W = 8;
  localparam MFAS_BYTE = 6;
  localparam [OFFSET_W-1:0] MFAS_SKIP = MFAS_BYTE;
  localparam MFAS_PARTS = 2;
  localparam MFAS_PART_W = MFAS_W / MFAS_PARTS;
  localparam ERR_W = 6;
  localparam BYTE_ERR_W = 4;
  localparam TAIL_BYTES = FAS_BYTES - 1;
  localparam SUM_W = ERR_W + 1;
  localparam [SUM_W-1:0] BAD_BITS = 7'd6;
  localparam RUN_W = 3;
  localparam [RUN_W-1:0] BAD_RUN_OOF = 3'd5;
  localparam [RUN_W-1:0] MISS_RUN_LOM = 3'd5;
  localparam POS_W = 9;
  localparam [POS_W-1:0] POS_LAST = SX_FRAME_WORDS - 1;
  localparam LOF_W = 16;
  localparam [SX_SF_WORD_W-1:0] SF_WORD_LAST = SX_SF_WORDS - 1;
  localparam [SX_SF_WORD_W-1:0] SF_FRAME_1 = SX_FRAME_WORDS;
  localparam [SX_SF_WORD_W-1:0] SF_FRAME_2 = 2 * SX_FRAME_WORDS;
  localparam [SX_SF_WORD_W-1:0] SF_FRAME_3 = 3 * SX_FRAME_WORDS;

  function [BYTE_W-1:0] word_byte;
    input [SX_WORD_BITS-1:0] word;
    input [OFFSET_W-1:0] index;
    begin
      word_byte = word[SX_WORD_BITS-1-BYTE_W*index-:BYTE_W];
    end
  endfunction

  function [MFAS_PART_W-1:0] word_byte_part;
    input [SX_WORD_BITS-1:0] word;
    input [OFFSET_W-1:0] index;
    input integer part;
    reg [BYTE_W-1:0] whole;
    begin
      whole = word_byte(word, index);
      word_byte_part = whole[MFAS_PART_W*part+:MFAS_PART_W];
    end
  endfunction

  function [BYTE_ERR_W-1:0] popcount_byte;
    input [BYTE_W-1:0] bits;
    integer i;
    begin
      popcount_byte = {BYTE_ERR_W{1'b0}};
      for (i = 0; i < BYTE_W; i = i + 1) begin
        popcount_byte = popcount_byte + {{(BYTE_ERR_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1 word pair
  // ---------------------------------------------------------------------------

  // The current word is reset to zero so that the pair of the first word
  // after reset is defined. Word -1 is then all zero.
  reg                     aln_valid_q1;
  reg  [SX_WORD_BITS-1:0] aln_word_q1;
  reg  [SX_WORD_BITS-1:0] aln_prev_q1;
  reg  [  WORD_BYTES-1:0] aln_head_hit_q1;
  reg  [       ERR_W-1:0] aln_head_err_q1;

  wire [  WORD_BYTES-1:0] aln_head_hit_s1;
  wire [       ERR_W-1:0] aln_head_err_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_valid_q1    <= 1'b0;
      aln_word_q1     <= {SX_WORD_BITS{1'b0}};
      aln_head_hit_q1 <= {WORD_BYTES{1'b0}};
      aln_head_err_q1 <= {ERR_W{1'b0}};
    end else begin
      aln_valid_q1 <= line_rx_valid;
      if (line_rx_valid) begin
        aln_word_q1     <= line_rx_data;
        aln_head_hit_q1 <= aln_head_hit_s1;
        aln_head_err_q1 <= aln_head_err_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (line_rx_valid) begin
      aln_prev_q1 <= aln_word_q1;
    end
  end

  // ---------------------------------------------------------------------------
  // FAS byte compare
  // ---------------------------------------------------------------------------

  // The FAS at offset o covers pair bytes o to o+5. Bytes below 32 come from
  // the earlier word and are compared one word ahead (head), so only the at
  // most five bytes that spill into the later word are compared with it (tail).
  wire [WORD_BYTES-1:0] aln_is_a_s1;
  wire [WORD_BYTES-1:0] aln_is_b_s1;
  wire [WORD_BYTES-1:0] aln_tail_hit_s1;

  genvar b;
  genvar o;
  genvar j;

  generate
    for (b = 0; b < WORD_BYTES; b = b + 1) begin : g_byte
      assign aln_is_a_s1[b] = (aln_word_q1[SX_WORD_BITS-1-BYTE_W*b-:BYTE_W] == FAS_BYTE_A);
      assign aln_is_b_s1[b] = (aln_word_q1[SX_WORD_BITS-1-BYTE_W*b-:BYTE_W] == FAS_BYTE_B);
    end

    for (o = 0; o < WORD_BYTES; o = o + 1) begin : g_offset
      wire [FAS_BYTES-1:0] head_match;
      wire [FAS_BYTES-1:0] tail_match;

      for (j = 0; j < FAS_BYTES; j = j + 1) begin : g_fas
        if (o + j < WORD_BYTES) begin : g_head
          assign head_match[j] = (j < FAS_A_BYTES) ? aln_is_a_s1[o+j] : aln_is_b_s1[o+j];
          assign tail_match[j] = 1'b1;
        end else begin : g_tail
          assign head_match[j] = 1'b1;
          assign tail_match[j] = (j < FAS_A_BYTES) ? aln_is_a_s1[o+j-WORD_BYTES] :
              aln_is_b_s1[o+j-WORD_BYTES];
        end
      end

      assign aln_head_hit_s1[o] = &head_match;
      assign aln_tail_hit_s1[o] = &tail_match;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // FAS error count at the offset in force
  // ---------------------------------------------------------------------------

  reg  [             OFFSET_W-1:0] aln_offset_q;
  reg  [   FAS_BYTES*OFFSET_W-1:0] aln_offset_head_q;
  reg  [  MFAS_PARTS*OFFSET_W-1:0] aln_offset_word_q;
  reg  [  MFAS_PARTS*OFFSET_W-1:0] aln_offset_prev_q;

  wire [WORD_BYTES*BYTE_ERR_W-1:0] aln_count_a_s1;
  wire [WORD_BYTES*BYTE_ERR_W-1:0] aln_count_b_s1;
  wire [ FAS_BYTES*BYTE_ERR_W-1:0] aln_head_byte_err_s1;
  wire [TAIL_BYTES*BYTE_ERR_W-1:0] aln_tail_byte_err_s1;
  wire [                ERR_W-1:0] aln_tail_err_s1;
  wire [                SUM_W-1:0] aln_fas_err_s1;
  wire                             aln_fas_bad_s1;

  // Every byte of the word is counted against both FAS bytes beside the
  // offset decode, so the offset only picks finished counts.
  generate
    for (b = 0; b < WORD_BYTES; b = b + 1) begin : g_byte_err
      wire [BYTE_W-1:0] word_byte_b = word_byte(aln_word_q1, b[OFFSET_W-1:0]);

      assign aln_count_a_s1[BYTE_ERR_W*b+:BYTE_ERR_W] = popcount_byte(word_byte_b ^ FAS_BYTE_A);
      assign aln_count_b_s1[BYTE_ERR_W*b+:BYTE_ERR_W] = popcount_byte(word_byte_b ^ FAS_BYTE_B);
    end
  endgenerate

  // head, FAS bytes below the end of this word
  generate
    for (j = 0; j < FAS_BYTES; j = j + 1) begin : g_head_err
      wire [OFFSET_W:0] index = {1'b0, aln_offset_head_q[OFFSET_W*j+:OFFSET_W]} + j[OFFSET_W:0];
      wire [BYTE_ERR_W-1:0] count = (j < FAS_A_BYTES) ?
          aln_count_a_s1[BYTE_ERR_W*index[OFFSET_W-1:0]+:BYTE_ERR_W] :
          aln_count_b_s1[BYTE_ERR_W*index[OFFSET_W-1:0]+:BYTE_ERR_W];

      assign aln_head_byte_err_s1[BYTE_ERR_W*j+:BYTE_ERR_W] = index[OFFSET_W] ? {BYTE_ERR_W{1'b0}} :
          count;
    end
  endgenerate

  assign aln_head_err_s1 = {2'b00, aln_head_byte_err_s1[0+:BYTE_ERR_W]} +
      {2'b00, aln_head_byte_err_s1[BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_head_byte_err_s1[2*BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_head_byte_err_s1[3*BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_head_byte_err_s1[4*BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_head_byte_err_s1[5*BYTE_ERR_W+:BYTE_ERR_W]};

  // tail, FAS bytes that spill into the first five bytes of this word
  generate
    for (b = 0; b < TAIL_BYTES; b = b + 1) begin : g_tail_err
      localparam integer TAIL_MIN = WORD_BYTES - FAS_BYTES + 1 + b;
      localparam integer BYTE_A_MIN = WORD_BYTES - FAS_A_BYTES + 1 + b;

      wire in_tail = ({1'b0, aln_offset_q} >= TAIL_MIN[OFFSET_W:0]);
      wire is_a = ({1'b0, aln_offset_q} >= BYTE_A_MIN[OFFSET_W:0]);

      assign aln_tail_byte_err_s1[BYTE_ERR_W*b+:BYTE_ERR_W] = !in_tail ? {BYTE_ERR_W{1'b0}} :
          is_a ? aln_count_a_s1[BYTE_ERR_W*b+:BYTE_ERR_W] : aln_count_b_s1[BYTE_ERR_W*b+:BYTE_ERR_W];
    end
  endgenerate

  assign aln_tail_err_s1 = {2'b00, aln_tail_byte_err_s1[0+:BYTE_ERR_W]} +
      {2'b00, aln_tail_byte_err_s1[BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_tail_byte_err_s1[2*BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_tail_byte_err_s1[3*BYTE_ERR_W+:BYTE_ERR_W]} +
      {2'b00, aln_tail_byte_err_s1[4*BYTE_ERR_W+:BYTE_ERR_W]};
  assign aln_fas_err_s1 = {1'b0, aln_head_err_q1} + {1'b0, aln_tail_err_s1};
  assign aln_fas_bad_s1 = (aln_fas_err_s1 >= BAD_BITS);

  // ---------------------------------------------------------------------------
  // Search history
  // ---------------------------------------------------------------------------

  // Every word slot of the frame period keeps the offsets found there one
  // period earlier. The slot of the next word is read every cycle and taken
  // into stage 1 with the word, so the macro output never reaches the search
  // logic directly. A slot is written when its word leaves stage 1, which is
  // never the slot being read.
  reg  [     POS_W-1:0] aln_slot_q;
  reg                   aln_history_full_q;
  reg  [     POS_W-1:0] aln_slot_q1;
  reg                   aln_history_ok_q1;
  reg  [WORD_BYTES-1:0] aln_history_q1;

  wire [     POS_W-1:0] aln_slot_next;
  wire [     POS_W-1:0] aln_slot_read;
  wire [WORD_BYTES-1:0] aln_history_read;
  wire [WORD_BYTES-1:0] aln_found_s1;

  assign aln_slot_next = (aln_slot_q == POS_LAST) ? {POS_W{1'b0}} : aln_slot_q + 1'b1;
  assign aln_slot_read = line_rx_valid ? aln_slot_next : aln_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_slot_q         <= {POS_W{1'b0}};
      aln_history_full_q <= 1'b0;
      aln_slot_q1        <= {POS_W{1'b0}};
      aln_history_ok_q1  <= 1'b0;
    end else if (line_rx_valid) begin
      aln_slot_q         <= aln_slot_next;
      aln_history_full_q <= aln_history_full_q || (aln_slot_q == POS_LAST);
      aln_slot_q1        <= aln_slot_q;
      aln_history_ok_q1  <= aln_history_full_q;
    end
  end

  always @(posedge clk) begin
    if (line_rx_valid) begin
      aln_history_q1 <= aln_history_read;
    end
  end

  sx_ram_2p #(
      .DEPTH (SX_FRAME_WORDS),
      .WIDTH (WORD_BYTES),
      .ADDR_W(POS_W)
  ) u_history (
      .clk        (clk),
      .ram_wr_en  (aln_valid_q1),
      .ram_wr_addr(aln_slot_q1),
      .ram_wr_data(aln_found_s1),
      .ram_rd_en  (1'b1),
      .ram_rd_addr(aln_slot_read),
      .ram_rd_data(aln_history_read)
  );

  // ---------------------------------------------------------------------------
  // Frame search
  // ---------------------------------------------------------------------------

  reg                     aln_oof_q;
  reg  [       POS_W-1:0] aln_pos_q;
  reg  [       RUN_W-1:0] aln_bad_run_q;

  wire [  WORD_BYTES-1:0] aln_confirmed_s1;
  wire [    OFFSET_W-1:0] aln_acquire_offset_s1;
  wire                    aln_frame_due_s1;
  wire                    aln_check_s1;
  wire                    aln_slip_s1;
  wire                    aln_oof_set_s1;
  wire                    aln_acquire_s1;
  wire                    aln_frame_start_s1;
  wire                    aln_oof_s1;
  wire [    OFFSET_W-1:0] aln_offset_s1;
  wire [SX_WORD_BITS-1:0] aln_data_s1;

  // Slots not written since reset read as empty.
  assign aln_found_s1 = aln_oof_q ? (aln_head_hit_q1 & aln_tail_hit_s1) : {WORD_BYTES{1'b0}};
  assign aln_confirmed_s1 = aln_history_ok_q1 ? (aln_found_s1 & aln_history_q1) : {WORD_BYTES{1'b0}};

  // Lowest offset. The hit flags of every aligned group are formed in
  // parallel, so each offset bit costs one mux after the bit above it and
  // the realign shifter can start on bit 4.
  wire [ WORD_BYTES/2-1:0] aln_any_2_s1;
  wire [ WORD_BYTES/4-1:0] aln_any_4_s1;
  wire [ WORD_BYTES/8-1:0] aln_any_8_s1;
  wire [WORD_BYTES/16-1:0] aln_any_16_s1;

  generate
    for (o = 0; o < WORD_BYTES / 2; o = o + 1) begin : g_any_2
      assign aln_any_2_s1[o] = |aln_confirmed_s1[2*o+:2];
    end
    for (o = 0; o < WORD_BYTES / 4; o = o + 1) begin : g_any_4
      assign aln_any_4_s1[o] = |aln_any_2_s1[2*o+:2];
    end
    for (o = 0; o < WORD_BYTES / 8; o = o + 1) begin : g_any_8
      assign aln_any_8_s1[o] = |aln_any_4_s1[2*o+:2];
    end
    for (o = 0; o < WORD_BYTES / 16; o = o + 1) begin : g_any_16
      assign aln_any_16_s1[o] = |aln_any_8_s1[2*o+:2];
    end
  endgenerate

  wire aln_lowest_4_s1;
  wire aln_lowest_3_s1;
  wire aln_lowest_2_s1;
  wire aln_lowest_1_s1;
  wire aln_lowest_0_s1;

  assign aln_lowest_4_s1 = !aln_any_16_s1[0];
  assign aln_lowest_3_s1 = !aln_any_8_s1[{aln_lowest_4_s1, 1'b0}];
  assign aln_lowest_2_s1 = !aln_any_4_s1[{aln_lowest_4_s1, aln_lowest_3_s1, 1'b0}];
  assign aln_lowest_1_s1 = !aln_any_2_s1[{aln_lowest_4_s1, aln_lowest_3_s1, aln_lowest_2_s1, 1'b0}];
  assign aln_lowest_0_s1 = !aln_confirmed_s1[{
    aln_lowest_4_s1, aln_lowest_3_s1, aln_lowest_2_s1, aln_lowest_1_s1, 1'b0
  }];
  assign aln_acquire_offset_s1 = {
    aln_lowest_4_s1, aln_lowest_3_s1, aln_lowest_2_s1, aln_lowest_1_s1, aln_lowest_0_s1
  };

  assign aln_frame_due_s1 = (aln_pos_q == POS_LAST);
  assign aln_check_s1 = aln_valid_q1 && !aln_oof_q && aln_frame_due_s1;
  assign aln_slip_s1 = aln_check_s1 && aln_fas_bad_s1;
  assign aln_oof_set_s1 = aln_slip_s1 && (aln_bad_run_q == BAD_RUN_OOF - 1'b1);
  assign aln_acquire_s1 = aln_valid_q1 && (aln_any_16_s1 != {(WORD_BYTES / 16) {1'b0}});
  assign aln_frame_start_s1 = aln_check_s1 || aln_acquire_s1;
  assign aln_oof_s1 = aln_acquire_s1 ? 1'b0 : (aln_oof_q || aln_oof_set_s1);
  assign aln_offset_s1 = aln_acquire_s1 ? aln_acquire_offset_s1 : aln_offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_oof_q     <= 1'b1;
      aln_offset_q  <= {OFFSET_W{1'b0}};
      aln_pos_q     <= {POS_W{1'b0}};
      aln_bad_run_q <= {RUN_W{1'b0}};
    end else if (aln_valid_q1) begin
      aln_oof_q    <= aln_oof_s1;
      aln_offset_q <= aln_offset_s1;

      if (aln_frame_start_s1) begin
        aln_pos_q <= {POS_W{1'b0}};
      end else if (!aln_oof_q) begin
        aln_pos_q <= aln_pos_q + 1'b1;
      end

      if (aln_acquire_s1 || aln_oof_set_s1) begin
        aln_bad_run_q <= {RUN_W{1'b0}};
      end else if (aln_check_s1) begin
        aln_bad_run_q <= aln_fas_bad_s1 ? aln_bad_run_q + 1'b1 : {RUN_W{1'b0}};
      end
    end
  end

  // The byte selects of the head count and of the MFAS byte take their own
  // copies of the offset. A single register drove close to 200 select inputs
  // and spent most of the cycle on its own output.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_offset_head_q <= {(FAS_BYTES * OFFSET_W) {1'b0}};
      aln_offset_word_q <= {(MFAS_PARTS * OFFSET_W) {1'b0}};
      aln_offset_prev_q <= {(MFAS_PARTS * OFFSET_W) {1'b0}};
    end else if (aln_valid_q1) begin
      aln_offset_head_q <= {FAS_BYTES{aln_offset_s1}};
      aln_offset_word_q <= {MFAS_PARTS{aln_offset_s1}};
      aln_offset_prev_q <= {MFAS_PARTS{aln_offset_s1}};
    end
  end

  // ---------------------------------------------------------------------------
  // Loss of frame
  // ---------------------------------------------------------------------------

  reg              aln_lof_q;
  reg  [POS_W-1:0] aln_persist_word_q;
  reg  [LOF_W-1:0] aln_persist_frames_q;

  wire             aln_persist_change_s1;
  wire             aln_persist_wrap_s1;
  wire [LOF_W-1:0] aln_persist_next_s1;
  reg  [LOF_W-1:0] aln_persist_frames_s1;
  reg              aln_persist_done_s1;

  // The threshold compares run beside the OOF decision, which only selects
  // among them. The count includes the word that changed the state.
  assign aln_persist_change_s1 = (aln_oof_s1 != aln_oof_q);
  assign aln_persist_wrap_s1   = (aln_persist_word_q == POS_LAST) && !(&aln_persist_frames_q);
  assign aln_persist_next_s1   = aln_persist_frames_q + 1'b1;

  always @* begin
    if (aln_persist_change_s1) begin
      aln_persist_frames_s1 = {LOF_W{1'b0}};
      aln_persist_done_s1   = (csr_lof_frames == {LOF_W{1'b0}});
    end else if (aln_persist_wrap_s1) begin
      aln_persist_frames_s1 = aln_persist_next_s1;
      aln_persist_done_s1   = (aln_persist_next_s1 >= csr_lof_frames);
    end else begin
      aln_persist_frames_s1 = aln_persist_frames_q;
      aln_persist_done_s1   = (aln_persist_frames_q >= csr_lof_frames);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_lof_q            <= 1'b0;
      aln_persist_word_q   <= {POS_W{1'b0}};
      aln_persist_frames_q <= {LOF_W{1'b0}};
    end else if (aln_valid_q1) begin
      aln_persist_frames_q <= aln_persist_frames_s1;
      if (aln_persist_change_s1) begin
        aln_persist_word_q <= {{(POS_W - 1) {1'b0}}, 1'b1};
      end else if (aln_persist_word_q == POS_LAST) begin
        aln_persist_word_q <= {POS_W{1'b0}};
      end else begin
        aln_persist_word_q <= aln_persist_word_q + 1'b1;
      end

      if (aln_persist_done_s1) begin
        aln_lof_q <= aln_oof_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiframe
  // ---------------------------------------------------------------------------

  reg               aln_lock_q;
  reg               aln_mfas_seen_q;
  reg  [MFAS_W-1:0] aln_mfas_q;
  reg  [ RUN_W-1:0] aln_miss_run_q;

  wire [OFFSET_W:0] aln_mfas_index_s1;
  wire [MFAS_W-1:0] aln_mfas_in_force_s1;
  wire [MFAS_W-1:0] aln_mfas_acquire_s1;
  wire [MFAS_W-1:0] aln_mfas_next_s1;
  wire              aln_mfas_match_s1;
  wire              aln_lom_s1;
  reg               aln_lock_s1;
  wire [MFAS_W-1:0] aln_mfas_check_s1;
  reg  [MFAS_W-1:0] aln_mfas_s1;

  // Lock and seen are always clear while out of frame, so the acquire word
  // only stores its MFAS byte, taken from the realigned word. Lock decisions
  // stay off the acquire path.
  assign aln_mfas_index_s1 = {1'b0, aln_offset_q} + MFAS_BYTE;

  // MFAS byte in force, each half selected by its own offset copies
  genvar p;
  generate
    for (p = 0; p < MFAS_PARTS; p = p + 1) begin : g_mfas_part
      wire [OFFSET_W-1:0] word_index = aln_offset_word_q[OFFSET_W*p+:OFFSET_W] + MFAS_SKIP;
      wire [OFFSET_W-1:0] prev_index = aln_offset_prev_q[OFFSET_W*p+:OFFSET_W] + MFAS_SKIP;

      assign aln_mfas_in_force_s1[MFAS_PART_W*p+:MFAS_PART_W] = aln_mfas_index_s1[OFFSET_W] ?
          word_byte_part(
          aln_word_q1, word_index, p
      ) : word_byte_part(
          aln_prev_q1, prev_index, p
      );
    end
  endgenerate

  assign aln_mfas_acquire_s1 = aln_data_s1[SX_WORD_BITS-1-BYTE_W*MFAS_BYTE-:BYTE_W];

  // flywheel
  assign aln_mfas_next_s1 = aln_mfas_q + 1'b1;
  assign aln_mfas_match_s1 = (aln_mfas_in_force_s1 == aln_mfas_next_s1);

  // Declaring OOF also drops the lock, because the flywheel only turns on
  // frames seen in frame and would be stale after the search.
  assign aln_lom_s1 = aln_lock_q && (aln_oof_set_s1 || (aln_check_s1 && !aln_mfas_match_s1 &&
      (aln_miss_run_q == MISS_RUN_LOM - 1'b1)));
  assign aln_mfas_check_s1 = (aln_lock_q && !aln_lom_s1) ? aln_mfas_next_s1 : aln_mfas_in_force_s1;

  always @* begin
    aln_lock_s1 = aln_lock_q;
    aln_mfas_s1 = aln_mfas_q;
    if (aln_check_s1) begin
      aln_lock_s1 = aln_lock_q ? !aln_lom_s1 :
          (aln_mfas_seen_q && aln_mfas_match_s1 && !aln_oof_set_s1);
      aln_mfas_s1 = aln_mfas_check_s1;
    end else if (aln_acquire_s1) begin
      aln_mfas_s1 = aln_mfas_acquire_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_lock_q      <= 1'b0;
      aln_mfas_seen_q <= 1'b0;
      aln_mfas_q      <= {MFAS_W{1'b0}};
      aln_miss_run_q  <= {RUN_W{1'b0}};
    end else if (aln_frame_start_s1) begin
      aln_lock_q      <= aln_lock_s1;
      aln_mfas_seen_q <= !aln_oof_set_s1;
      aln_mfas_q      <= aln_mfas_s1;
      if (!aln_lock_q || aln_lom_s1 || aln_mfas_match_s1) begin
        aln_miss_run_q <= {RUN_W{1'b0}};
      end else begin
        aln_miss_run_q <= aln_miss_run_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Superframe
  // ---------------------------------------------------------------------------

  reg                     aln_sf_active_q;
  reg  [SX_SF_WORD_W-1:0] aln_sf_word_q;
  reg                     aln_sf_good_q;

  wire                    aln_sf_end_s1;
  wire                    aln_sf_busy_s1;
  wire [SX_SF_WORD_W-1:0] aln_sf_word_s1;
  wire                    aln_word_good_s1;
  wire                    aln_sfs_s1;
  wire                    aln_sof_s1;

  // word count and decision
  assign aln_sf_end_s1 = aln_valid_q1 && aln_sf_active_q && (aln_sf_word_q == SF_WORD_LAST);
  assign aln_sf_busy_s1 = aln_valid_q1 && aln_sf_active_q && !aln_sf_end_s1;
  assign aln_sf_word_s1 = aln_sf_word_q + 1'b1;
  assign aln_word_good_s1 = !aln_oof_s1 && aln_lock_s1 && !aln_slip_s1;
  assign aln_sfs_s1 = aln_check_s1 && !aln_oof_set_s1 && aln_lock_s1 &&
      (aln_mfas_check_s1[1:0] == 2'd0) && !aln_sf_busy_s1;
  assign aln_sof_s1 = aln_sfs_s1 || (aln_sf_busy_s1 && ((aln_sf_word_s1 == SF_FRAME_1) ||
      (aln_sf_word_s1 == SF_FRAME_2) || (aln_sf_word_s1 == SF_FRAME_3)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_sf_active_q <= 1'b0;
      aln_sf_word_q   <= {SX_SF_WORD_W{1'b0}};
      aln_sf_good_q   <= 1'b0;
    end else if (aln_valid_q1) begin
      if (aln_sfs_s1) begin
        aln_sf_active_q <= 1'b1;
        aln_sf_word_q   <= {SX_SF_WORD_W{1'b0}};
        aln_sf_good_q   <= 1'b1;
      end else if (aln_sf_end_s1) begin
        aln_sf_active_q <= 1'b0;
        aln_sf_good_q   <= 1'b0;
      end else if (aln_sf_active_q) begin
        aln_sf_word_q <= aln_sf_word_s1;
        aln_sf_good_q <= aln_sf_good_q && aln_word_good_s1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2 outputs
  // ---------------------------------------------------------------------------

  reg                    aln_valid_q2;
  reg [SX_WORD_BITS-1:0] aln_data_q2;
  reg                    aln_sof_q2;
  reg                    aln_sfs_q2;
  reg                    aln_sf_end_q2;
  reg                    aln_sf_ok_q2;
  reg                    aln_slip_q2;
  reg                    aln_lom_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_valid_q2  <= 1'b0;
      aln_sof_q2    <= 1'b0;
      aln_sfs_q2    <= 1'b0;
      aln_sf_end_q2 <= 1'b0;
      aln_sf_ok_q2  <= 1'b0;
      aln_slip_q2   <= 1'b0;
      aln_lom_q2    <= 1'b0;
    end else begin
      aln_valid_q2  <= aln_valid_q1;
      aln_sof_q2    <= aln_valid_q1 && aln_sof_s1;
      aln_sfs_q2    <= aln_valid_q1 && aln_sfs_s1;
      aln_sf_end_q2 <= aln_sf_end_s1;
      aln_sf_ok_q2  <= aln_sf_end_s1 && aln_sf_good_q && aln_word_good_s1;
      aln_slip_q2   <= aln_slip_s1;
      aln_lom_q2    <= aln_lom_s1;
    end
  end

  // Realign, offset bit 4 first because it settles first
  wire [    PAIR_BYTES*BYTE_W-1:0] aln_pair_s1;
  wire [SHIFT_16_BYTES*BYTE_W-1:0] aln_shift_16_s1;
  wire [ SHIFT_8_BYTES*BYTE_W-1:0] aln_shift_8_s1;
  wire [ SHIFT_4_BYTES*BYTE_W-1:0] aln_shift_4_s1;
  wire [ SHIFT_2_BYTES*BYTE_W-1:0] aln_shift_2_s1;

  assign aln_pair_s1 = {aln_prev_q1, aln_word_q1[SX_WORD_BITS-1:BYTE_W]};

  assign aln_shift_16_s1 = aln_offset_s1[4] ?
      aln_pair_s1[PAIR_BYTES*BYTE_W-1-16*BYTE_W-:SHIFT_16_BYTES*BYTE_W] :
      aln_pair_s1[PAIR_BYTES*BYTE_W-1-:SHIFT_16_BYTES*BYTE_W];
  assign aln_shift_8_s1 = aln_offset_s1[3] ?
      aln_shift_16_s1[SHIFT_16_BYTES*BYTE_W-1-8*BYTE_W-:SHIFT_8_BYTES*BYTE_W] :
      aln_shift_16_s1[SHIFT_16_BYTES*BYTE_W-1-:SHIFT_8_BYTES*BYTE_W];
  assign aln_shift_4_s1 = aln_offset_s1[2] ?
      aln_shift_8_s1[SHIFT_8_BYTES*BYTE_W-1-4*BYTE_W-:SHIFT_4_BYTES*BYTE_W] :
      aln_shift_8_s1[SHIFT_8_BYTES*BYTE_W-1-:SHIFT_4_BYTES*BYTE_W];
  assign aln_shift_2_s1 = aln_offset_s1[1] ?
      aln_shift_4_s1[SHIFT_4_BYTES*BYTE_W-1-2*BYTE_W-:SHIFT_2_BYTES*BYTE_W] :
      aln_shift_4_s1[SHIFT_4_BYTES*BYTE_W-1-:SHIFT_2_BYTES*BYTE_W];
  assign aln_data_s1 = aln_offset_s1[0] ?
      aln_shift_2_s1[SHIFT_2_BYTES*BYTE_W-1-BYTE_W-:SX_WORD_BITS] :
      aln_shift_2_s1[SHIFT_2_BYTES*BYTE_W-1-:SX_WORD_BITS];

  always @(posedge clk) begin
    aln_data_q2 <= aln_data_s1;
  end

  assign aln_rx_valid = aln_valid_q2;
  assign aln_rx_data = aln_data_q2;
  assign aln_rx_sof = aln_sof_q2;
  assign aln_rx_sfs = aln_sfs_q2;
  assign aln_rx_sf_end = aln_sf_end_q2;
  assign aln_rx_sf_ok = aln_sf_ok_q2;
  assign aln_rx_oof = aln_oof_q;
  assign aln_rx_lof = aln_lof_q;
  assign aln_rx_mfas_lock = aln_lock_q;
  assign aln_rx_slip = aln_slip_q2;
  assign aln_rx_lom = aln_lom_q2;

endmodule
