// =============================================================================
// sx_lif_tx_frm.v : transmit frame lock, scrambler and dealing
// =============================================================================

module sx_lif_tx_frm (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [255:0] tx_data,
    input  wire         tx_valid,
    input  wire         ctrl_scr_en,
    output wire         txf_wr_en,
    output wire [255:0] txf_wr_data,
    output wire         tx_locked,
    output wire         tx_lock_loss
);

  `include "sx_lif_params.vh"
  `include "sx_lif_scr.vh"

  localparam WORD_W = SX_LIF_WORD_BITS;
  localparam LANE_W = SX_LIF_LANE_BITS;
  localparam LANES = SX_LIF_LANES;
  localparam IDX_W = SX_LIF_LANE_IDX_W;
  localparam BYTE_W = 8;
  localparam FAS_BYTES = SX_LIF_FAS_BITS / BYTE_W;
  localparam BYTE_ERR_W = 4;
  localparam ERR_W = 7;
  localparam [ERR_W-1:0] FAS_TOL = SX_LIF_FAS_TOL;
  localparam WORD_IDX_W = SX_LIF_WORD_IDX_W;
  localparam [WORD_IDX_W-1:0] WORD_LAST = SX_LIF_FRAME_WORDS - 1;
  localparam [WORD_IDX_W-1:0] WORD_FIRST = 0;
  localparam [WORD_IDX_W-1:0] WORD_SECOND = 1;
  localparam MISS_W = 3;
  localparam [MISS_W-1:0] MISS_LAST = SX_LIF_LOSS_MISSES - 1;
  localparam MFAS_LSB = WORD_W - SX_LIF_FAS_BITS - BYTE_W;
  localparam SCR_W = 16;

  // Frame lock states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_HUNT = 2'd0;
  localparam [STATE_W-1:0] ST_CONFIRM = 2'd1;
  localparam [STATE_W-1:0] ST_LOCK = 2'd2;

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
  // Stage 1 input
  // ---------------------------------------------------------------------------

  reg              txf_valid_q1;
  reg              txf_scr_en_q1;
  reg [WORD_W-1:0] txf_data_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txf_valid_q1  <= 1'b0;
      txf_scr_en_q1 <= 1'b0;
    end else begin
      txf_valid_q1  <= tx_valid;
      txf_scr_en_q1 <= ctrl_scr_en;
    end
  end

  // Data stages load every cycle and are qualified by their valid
  always @(posedge clk) begin
    txf_data_q1 <= tx_data;
  end

  // ---------------------------------------------------------------------------
  // Stage 2 FAS compare
  // ---------------------------------------------------------------------------

  wire [     SX_LIF_FAS_BITS-1:0] txf_fas_diff_s2;
  wire [FAS_BYTES*BYTE_ERR_W-1:0] txf_byte_err_s2;
  reg                             txf_valid_q2;
  reg                             txf_scr_en_q2;
  reg                             txf_fas_exact_q2;
  reg  [FAS_BYTES*BYTE_ERR_W-1:0] txf_byte_err_q2;
  reg  [              WORD_W-1:0] txf_data_q2;

  assign txf_fas_diff_s2 = txf_data_q1[WORD_W-1-:SX_LIF_FAS_BITS] ^ SX_LIF_FAS;

  genvar fas_byte;
  generate
    for (fas_byte = 0; fas_byte < FAS_BYTES; fas_byte = fas_byte + 1) begin : g_fas_byte
      assign txf_byte_err_s2[fas_byte*BYTE_ERR_W+:BYTE_ERR_W] = popcount_byte(
          txf_fas_diff_s2[fas_byte*BYTE_W+:BYTE_W]
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txf_valid_q2     <= 1'b0;
      txf_scr_en_q2    <= 1'b0;
      txf_fas_exact_q2 <= 1'b0;
      txf_byte_err_q2  <= {(FAS_BYTES * BYTE_ERR_W) {1'b0}};
    end else begin
      txf_valid_q2 <= txf_valid_q1;
      if (txf_valid_q1) begin
        txf_scr_en_q2    <= txf_scr_en_q1;
        txf_fas_exact_q2 <= (txf_fas_diff_s2 == {SX_LIF_FAS_BITS{1'b0}});
        txf_byte_err_q2  <= txf_byte_err_s2;
      end
    end
  end

  always @(posedge clk) begin
    txf_data_q2 <= txf_data_q1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3 frame lock
  // ---------------------------------------------------------------------------

  reg     [     ERR_W-1:0] txf_fas_err_s3;
  wire                     txf_fas_good_s3;
  wire    [WORD_IDX_W-1:0] txf_word_next_s3;
  wire                     txf_frame_start_s3;
  reg     [   STATE_W-1:0] txf_state_s3;
  reg     [    MISS_W-1:0] txf_miss_s3;
  reg                      txf_send_s3;
  reg                      txf_lock_loss_s3;
  wire    [WORD_IDX_W-1:0] txf_word_s3;
  wire    [     SCR_W-1:0] txf_scr_state_s3;

  reg     [   STATE_W-1:0] txf_state_q;
  reg     [    MISS_W-1:0] txf_miss_q;
  reg                      txf_lock_loss_q;
  reg                      txf_valid_q3;
  reg                      txf_send_q3;
  reg     [WORD_IDX_W-1:0] txf_word_q3;
  reg                      txf_frame_scr_en_q3;
  reg     [     IDX_W-1:0] txf_frame_rot_q3;
  reg     [     SCR_W-1:0] txf_scr_state_q3;
  reg     [    WORD_W-1:0] txf_data_q3;

  integer                  err_byte;
  always @(*) begin
    txf_fas_err_s3 = {ERR_W{1'b0}};
    for (err_byte = 0; err_byte < FAS_BYTES; err_byte = err_byte + 1) begin
      txf_fas_err_s3 = txf_fas_err_s3 +
          {{(ERR_W - BYTE_ERR_W) {1'b0}}, txf_byte_err_q2[err_byte*BYTE_ERR_W+:BYTE_ERR_W]};
    end
  end

  assign txf_fas_good_s3    = (txf_fas_err_s3 <= FAS_TOL);
  assign txf_word_next_s3   = (txf_word_q3 == WORD_LAST) ? WORD_FIRST : txf_word_q3 + WORD_SECOND;
  assign txf_frame_start_s3 = (txf_word_next_s3 == WORD_FIRST);

  // Next lock state for a valid word
  always @(*) begin
    txf_state_s3     = txf_state_q;
    txf_miss_s3      = txf_miss_q;
    txf_send_s3      = 1'b0;
    txf_lock_loss_s3 = 1'b0;
    case (txf_state_q)
      ST_CONFIRM: begin
        if (txf_frame_start_s3) begin
          if (txf_fas_good_s3) begin
            txf_state_s3 = ST_LOCK;
            txf_miss_s3  = {MISS_W{1'b0}};
            txf_send_s3  = 1'b1;
          end else begin
            txf_state_s3 = ST_HUNT;
          end
        end
      end
      ST_LOCK: begin
        txf_send_s3 = 1'b1;
        if (txf_frame_start_s3) begin
          if (txf_fas_good_s3) begin
            txf_miss_s3 = {MISS_W{1'b0}};
          end else if (txf_miss_q == MISS_LAST) begin
            txf_state_s3     = ST_HUNT;
            txf_send_s3      = 1'b0;
            txf_lock_loss_s3 = 1'b1;
          end else begin
            txf_miss_s3 = txf_miss_q + 1'b1;
          end
        end
      end
      default: begin
        if (txf_fas_exact_q2) begin
          txf_state_s3 = ST_CONFIRM;
        end
      end
    endcase
  end

  // A hunt hit is word 0. Other hunt words are never sent, so their index is
  // left free.
  assign txf_word_s3 = (txf_state_q == ST_HUNT) ? WORD_FIRST : txf_word_next_s3;

  // Register state at the start of the word. Word 0 uses the constant mask.
  assign txf_scr_state_s3 = (txf_word_s3 == WORD_SECOND) ? SX_LIF_SCR_STATE1 : sx_lif_scr_step(
      txf_scr_state_q3
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txf_state_q         <= ST_HUNT;
      txf_miss_q          <= {MISS_W{1'b0}};
      txf_lock_loss_q     <= 1'b0;
      txf_valid_q3        <= 1'b0;
      txf_send_q3         <= 1'b0;
      txf_word_q3         <= WORD_FIRST;
      txf_frame_scr_en_q3 <= 1'b0;
      txf_frame_rot_q3    <= {IDX_W{1'b0}};
      txf_scr_state_q3    <= {SCR_W{1'b0}};
    end else begin
      txf_valid_q3    <= txf_valid_q2;
      txf_lock_loss_q <= txf_valid_q2 && txf_lock_loss_s3;
      if (txf_valid_q2) begin
        txf_state_q      <= txf_state_s3;
        txf_miss_q       <= txf_miss_s3;
        txf_send_q3      <= txf_send_s3;
        txf_word_q3      <= txf_word_s3;
        txf_scr_state_q3 <= txf_scr_state_s3;
        if (txf_word_s3 == WORD_FIRST) begin
          txf_frame_scr_en_q3 <= txf_scr_en_q2;
          txf_frame_rot_q3    <= txf_data_q2[MFAS_LSB+:IDX_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    txf_data_q3 <= txf_data_q2;
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5, one slice per lane
  // ---------------------------------------------------------------------------

  // The entry of word 2q needs the first lane word of every block of quad q,
  // two of which come with word 2q + 1. A sent even word is therefore held
  // and writes nothing. Its odd partner writes the entry of word 2q at once
  // and parks that of word 2q + 1, which is written one cycle later. A fill
  // entry takes the later slot too, so that it never meets a pair.
  reg               txf_pair_q4;
  reg               txf_late_q4;
  reg               txf_late_q5;
  reg               txf_wr_en_q5;
  wire [WORD_W-1:0] txf_data_q4;
  wire [WORD_W-1:0] txf_even_q;
  wire [WORD_W-1:0] txf_wr_data_q5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txf_pair_q4  <= 1'b0;
      txf_late_q4  <= 1'b0;
      txf_late_q5  <= 1'b0;
      txf_wr_en_q5 <= 1'b0;
    end else begin
      txf_pair_q4  <= txf_valid_q3 && txf_send_q3 && txf_word_q3[0];
      txf_late_q4  <= txf_valid_q3 && (!txf_send_q3 || txf_word_q3[0]);
      txf_late_q5  <= txf_late_q4;
      txf_wr_en_q5 <= txf_pair_q4 || txf_late_q5;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      localparam LSB = lane * LANE_W;
      localparam [IDX_W-1:0] LANE_INDEX = lane;

      // Every lane keeps its own copy of the scrambler state and of the word
      // controls. Merged, one flop would drive all 256 bits of a stage.
      reg  [ SCR_W-1:0] scr_state_q3;
      reg               scr_on_q3;
      reg               scr_word0_q3;
      // Only this lane's slice of the mask is used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] scr_mask_s4;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [LANE_W-1:0] mask_s4;
      reg  [LANE_W-1:0] data_q4;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scr_state_q3 <= {SCR_W{1'b0}};
          scr_on_q3    <= 1'b0;
          scr_word0_q3 <= 1'b0;
        end else if (txf_valid_q2) begin
          scr_state_q3 <= txf_scr_state_s3;
          scr_on_q3    <= (txf_word_s3 == WORD_FIRST) ? txf_scr_en_q2 : txf_frame_scr_en_q3;
          scr_word0_q3 <= (txf_word_s3 == WORD_FIRST);
        end
      end

      // Stage 4 scrambler
      assign scr_mask_s4 = sx_lif_scr_mask(scr_state_q3);
      assign mask_s4 = !scr_on_q3 ? {LANE_W{1'b0}} :
          scr_word0_q3 ? SX_LIF_SCR_WORD0[LSB+:LANE_W] : scr_mask_s4[LSB+:LANE_W];

      always @(posedge clk) begin
        data_q4 <= txf_data_q3[LSB+:LANE_W] ^ mask_s4;
      end

      assign txf_data_q4[LSB+:LANE_W] = data_q4;

      // Stage 4 dealing controls, one copy per lane
      reg             valid_q4;
      reg             pair_q4;
      reg [IDX_W-1:0] block_q4;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q4 <= 1'b0;
          pair_q4  <= 1'b0;
          block_q4 <= {IDX_W{1'b0}};
        end else begin
          valid_q4 <= txf_valid_q3;
          pair_q4  <= txf_valid_q3 && txf_send_q3 && txf_word_q3[0];
          if (txf_valid_q3) begin
            block_q4 <= LANE_INDEX - txf_frame_rot_q3;
          end
        end
      end

      // Stage 5 dealing. Block j of the quad goes to logical lane
      // (j + rotation) mod 4, and the even word of the pair is held.
      reg [LANE_W-1:0] first_s5;
      reg [LANE_W-1:0] second_s5;
      reg [LANE_W-1:0] even_q;
      reg [LANE_W-1:0] park_q;
      reg [LANE_W-1:0] wr_data_q5;

      always @(*) begin
        case (block_q4)
          2'd0: begin
            first_s5  = txf_even_q[WORD_W-1-:LANE_W];
            second_s5 = txf_even_q[WORD_W-1-LANE_W-:LANE_W];
          end
          2'd1: begin
            first_s5  = txf_even_q[2*LANE_W-1-:LANE_W];
            second_s5 = txf_even_q[LANE_W-1-:LANE_W];
          end
          2'd2: begin
            first_s5  = txf_data_q4[WORD_W-1-:LANE_W];
            second_s5 = txf_data_q4[WORD_W-1-LANE_W-:LANE_W];
          end
          default: begin
            first_s5  = txf_data_q4[2*LANE_W-1-:LANE_W];
            second_s5 = txf_data_q4[LANE_W-1-:LANE_W];
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          park_q <= SX_LIF_FILL_LANE;
        end else if (valid_q4) begin
          park_q <= pair_q4 ? second_s5 : SX_LIF_FILL_LANE;
        end
      end

      always @(posedge clk) begin
        if (valid_q4) begin
          even_q <= txf_data_q4[LSB+:LANE_W];
        end
        wr_data_q5 <= pair_q4 ? first_s5 : park_q;
      end

      assign txf_even_q[LSB+:LANE_W]     = even_q;
      assign txf_wr_data_q5[LSB+:LANE_W] = wr_data_q5;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign txf_wr_en    = txf_wr_en_q5;
  assign txf_wr_data  = txf_wr_data_q5;
  assign tx_locked    = (txf_state_q == ST_LOCK);
  assign tx_lock_loss = txf_lock_loss_q;

endmodule
