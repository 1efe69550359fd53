// =============================================================================
// sx_dat_fq_fv.sv : flip queue and macro read-XOR-write proof
// =============================================================================

module sx_dat_fq_fv #(
    parameter DEC_ENGINES = 4,
    parameter NF          = 12,
    parameter WORD_W      = 2,
    parameter PAIR_W      = 1,
    parameter BIT_W       = 1,
    parameter LAND_SLACK  = 4
) (
    input logic                             clk,
    input logic [                   NF-1:0] flip_valid,
    input logic [NF*(PAIR_W+6+BIT_W+1)-1:0] flip_entry,
    input logic                             rdout_req,
    input logic [                      5:0] rdout_row,
    input logic                             direct_req,
    input logic [                      5:0] direct_row,
    input logic [               WORD_W-1:0] direct_data,
    input logic                             buffer_req,
    input logic [                      5:0] buffer_row,
    input logic [               WORD_W-1:0] buffer_data,
    input logic [         PAIR_W+6+BIT_W:0] track_a,
    input logic [         PAIR_W+6+BIT_W:0] track_b,
    input logic [                      5:0] track_row
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // Queue depth of the engine count, as sx_rxc gives it to sx_dat
  // verilog_format: off
  localparam ENG_INDEX = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam DEPTH     = {24'd0, SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  localparam FILL      = (NF < DEPTH) ? NF : DEPTH;
  localparam ROW_W     = 6;
  localparam RANK_W    = 5;
  localparam LEVEL_W   = SX_FQ_LEVEL_W;
  localparam COUNT_W   = 5;
  localparam ENTRY_W   = PAIR_W + ROW_W + BIT_W + 1;
  localparam AGE_W     = 7;
  localparam [1:0] TR_IDLE   = 2'd0;
  localparam [1:0] TR_QUEUED = 2'd1;
  localparam [1:0] TR_LAND   = 2'd2;
  localparam [1:0] TR_DONE   = 2'd3;
  // verilog_format: on

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // ===========================================================================
  // Lane stage of sx_dat for one queue
  // ===========================================================================

  // Every lane targets this queue. Ranks count the earlier valid lanes and
  // the lane registers follow, as in sx_dat.
  logic [ NF*RANK_W-1:0] lane_rank;
  logic [        NF-1:0] lane_valid_q;
  logic [ NF*RANK_W-1:0] lane_rank_q;
  logic [NF*ENTRY_W-1:0] lane_entry_q;
  logic [   COUNT_W-1:0] push_count;

  always @* begin : p_rank
    integer lane;
    integer other;

    push_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < NF; lane = lane + 1) begin
      lane_rank[lane*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      for (other = 0; other < lane; other = other + 1) begin
        lane_rank[lane*RANK_W+:RANK_W] = lane_rank[lane*RANK_W+:RANK_W] + flip_valid[other];
      end
      push_count = push_count + flip_valid[lane];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= {NF{1'b0}};
      lane_rank_q  <= {(NF * RANK_W) {1'b0}};
      lane_entry_q <= {(NF * ENTRY_W) {1'b0}};
    end else begin
      lane_valid_q <= flip_valid;
      lane_rank_q  <= lane_rank;
      lane_entry_q <= flip_entry;
    end
  end

  // ===========================================================================
  // Queue and macro
  // ===========================================================================

  logic [LEVEL_W-1:0] fq_level;
  logic               fq_rd_req;
  logic [ PAIR_W-1:0] fq_rd_pair;
  logic [  ROW_W-1:0] fq_rd_row;
  logic [  BIT_W-1:0] fq_rd_bit;
  logic               fq_pend_valid;
  logic [ PAIR_W-1:0] fq_pend_pair;
  logic               fq_done_valid;
  logic               fq_done_code;
  logic               fq_done_old;
  logic [ WORD_W-1:0] bank_rdout_data;
  logic               bank_flip_land;
  logic               bank_flip_old;

  sx_dat_fq #(
      .NF     (NF),
      .DEPTH  (DEPTH),
      .RANK_W (RANK_W),
      .PAIR_W (PAIR_W),
      .ROW_W  (ROW_W),
      .BIT_W  (BIT_W),
      .LEVEL_W(LEVEL_W)
  ) u_fq (
      .clk          (clk),
      .rst_n        (rst_n),
      .fq_push_match(flip_valid),
      .fq_lane_match(lane_valid_q),
      .fq_lane_rank (lane_rank_q),
      .fq_lane_entry(lane_entry_q),
      .fq_land      (fq_pend_valid && bank_flip_land),
      .fq_old       (fq_pend_valid && bank_flip_old),
      .fq_level     (fq_level),
      .fq_rd_req    (fq_rd_req),
      .fq_rd_pair   (fq_rd_pair),
      .fq_rd_row    (fq_rd_row),
      .fq_rd_bit    (fq_rd_bit),
      .fq_pend_valid(fq_pend_valid),
      .fq_pend_pair (fq_pend_pair),
      .fq_done_valid(fq_done_valid),
      .fq_done_code (fq_done_code),
      .fq_done_old  (fq_done_old)
  );

  // The pair field selects the macro in sx_dat. This macro stands for the
  // one the flips of the queue go to.
  sx_dat_bank #(
      .WORD_W(WORD_W),
      .ROW_W (ROW_W),
      .BIT_W (BIT_W)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_rdout_req  (rdout_req),
      .bank_rdout_row  (rdout_row),
      .bank_direct_req (direct_req),
      .bank_direct_row (direct_row),
      .bank_direct_data(direct_data),
      .bank_buffer_req (buffer_req),
      .bank_buffer_row (buffer_row),
      .bank_buffer_data(buffer_data),
      .bank_flip_req   (fq_rd_req),
      .bank_flip_row   (fq_rd_row),
      .bank_flip_bit   (fq_rd_bit),
      .bank_rdout_data (bank_rdout_data),
      .bank_flip_land  (bank_flip_land),
      .bank_flip_old   (bank_flip_old)
  );

  // ===========================================================================
  // Legal inputs
  // ===========================================================================

  // Admission checks room against the level of the previous cycle with the
  // pushes of that cycle as reserve. The address plan keeps the stream off a
  // macro while it takes a flip.
  logic [LEVEL_W-1:0] level_prev_q;
  logic [COUNT_W-1:0] push_prev_q;
  logic               flip_req_prev_q;

  always @(posedge clk) begin
    level_prev_q    <= rst_n ? fq_level : {LEVEL_W{1'b0}};
    push_prev_q     <= rst_n ? push_count : {COUNT_W{1'b0}};
    flip_req_prev_q <= rst_n && fq_rd_req;
  end

  always @* begin
    if (!rst_n) begin
      assume (flip_valid == {NF{1'b0}});
    end
    if (push_count != {COUNT_W{1'b0}}) begin
      assume (level_prev_q + push_prev_q + push_count <= DEPTH);
    end
    assume (rdout_req + direct_req + buffer_req <= 1);
    if (fq_rd_req || flip_req_prev_q) begin
      assume (!rdout_req && !direct_req && !buffer_req);
    end
  end

  // ===========================================================================
  // Tracked flips
  // ===========================================================================

  // Two symbolic entries, each pushed at most once, held constant out of
  // reset like the tracked row
  logic [ENTRY_W-1:0] track_a_q;
  logic [ENTRY_W-1:0] track_b_q;
  logic [  ROW_W-1:0] track_row_q;

  always @(posedge clk) begin
    track_a_q   <= track_a;
    track_b_q   <= track_b;
    track_row_q <= track_row;
  end

  logic              push_a;
  logic              push_b;
  logic [RANK_W-1:0] rank_a;
  logic [RANK_W-1:0] rank_b;
  logic [       1:0] state_a_q;
  logic [       1:0] state_b_q;

  always @* begin : p_track_push
    integer lane;
    integer other;

    push_a = 1'b0;
    push_b = 1'b0;
    rank_a = {RANK_W{1'b0}};
    rank_b = {RANK_W{1'b0}};
    for (lane = 0; lane < NF; lane = lane + 1) begin
      if (flip_valid[lane] && flip_entry[ENTRY_W*lane+:ENTRY_W] == track_a) begin
        push_a = 1'b1;
        rank_a = lane_rank[RANK_W*lane+:RANK_W];
      end
      if (flip_valid[lane] && flip_entry[ENTRY_W*lane+:ENTRY_W] == track_b) begin
        push_b = 1'b1;
        rank_b = lane_rank[RANK_W*lane+:RANK_W];
      end
    end

    assume (track_a != track_b);
    if (rst_n) begin
      assume (track_a == track_a_q);
      assume (track_b == track_b_q);
      assume (track_row == track_row_q);
    end
    for (lane = 0; lane < NF; lane = lane + 1) begin
      for (other = 0; other < lane; other = other + 1) begin
        if (flip_valid[lane] && flip_valid[other]) begin
          assume (flip_entry[ENTRY_W*lane+:ENTRY_W] != flip_entry[ENTRY_W*other+:ENTRY_W] ||
                  (flip_entry[ENTRY_W*lane+:ENTRY_W] != track_a &&
                   flip_entry[ENTRY_W*lane+:ENTRY_W] != track_b));
        end
      end
    end
    if (state_a_q != TR_IDLE) begin
      assume (!push_a);
    end
    if (state_b_q != TR_IDLE) begin
      assume (!push_b);
    end
  end

  // Queue position, age and landing bound of each tracked flip
  logic [LEVEL_W:0] ahead_a_q;
  logic [LEVEL_W:0] ahead_b_q;
  logic [AGE_W-1:0] age_a_q;
  logic [AGE_W-1:0] age_b_q;
  logic [AGE_W-1:0] bound_a_q;
  logic [AGE_W-1:0] bound_b_q;
  logic             b_after_a_q;
  logic             pop;
  logic [AGE_W-1:0] bound_a;
  logic [AGE_W-1:0] bound_b;

  assign pop = u_fq.fq_pop;

  // Landing edge n + 4 for an empty queue and n + LAND_SLACK + 2(L + k)
  // otherwise
  assign bound_a = (fq_level + rank_a == 0) ? 7'd4 : LAND_SLACK + 7'd2 * (fq_level + rank_a);
  assign bound_b = (fq_level + rank_b == 0) ? 7'd4 : LAND_SLACK + 7'd2 * (fq_level + rank_b);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_a_q   <= TR_IDLE;
      state_b_q   <= TR_IDLE;
      ahead_a_q   <= {(LEVEL_W + 1) {1'b0}};
      ahead_b_q   <= {(LEVEL_W + 1) {1'b0}};
      age_a_q     <= {AGE_W{1'b0}};
      age_b_q     <= {AGE_W{1'b0}};
      bound_a_q   <= {AGE_W{1'b0}};
      bound_b_q   <= {AGE_W{1'b0}};
      b_after_a_q <= 1'b0;
    end else begin
      if (push_a) begin
        state_a_q <= TR_QUEUED;
        ahead_a_q <= fq_level - pop + rank_a;
        age_a_q   <= 7'd1;
        bound_a_q <= bound_a;
      end else begin
        if (state_a_q == TR_QUEUED && pop) begin
          if (ahead_a_q == 0) begin
            state_a_q <= TR_LAND;
          end else begin
            ahead_a_q <= ahead_a_q - 1'b1;
          end
        end
        if (state_a_q == TR_LAND) begin
          state_a_q <= TR_DONE;
        end
        if (state_a_q == TR_QUEUED || state_a_q == TR_LAND) begin
          age_a_q <= age_a_q + 1'b1;
        end
      end

      if (push_b) begin
        state_b_q   <= TR_QUEUED;
        ahead_b_q   <= fq_level - pop + rank_b;
        age_b_q     <= 7'd1;
        bound_b_q   <= bound_b;
        b_after_a_q <= (state_a_q != TR_IDLE) || (push_a && rank_a < rank_b);
      end else begin
        if (state_b_q == TR_QUEUED && pop) begin
          if (ahead_b_q == 0) begin
            state_b_q <= TR_LAND;
          end else begin
            ahead_b_q <= ahead_b_q - 1'b1;
          end
        end
        if (state_b_q == TR_LAND) begin
          state_b_q <= TR_DONE;
        end
        if (state_b_q == TR_QUEUED || state_b_q == TR_LAND) begin
          age_b_q <= age_b_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Reference word of the tracked row
  // ===========================================================================

  // A stream write replaces the word one cycle after its request, a flip
  // inverts its bit two cycles after its read request, and a read-out
  // returns the word two cycles after its request.
  logic              ref_valid_q;
  logic [WORD_W-1:0] ref_word_q;
  logic              ref_direct_q;
  logic              ref_buffer_q;
  logic              ref_flip_a_q;
  logic              ref_flip_b_q;
  logic [ BIT_W-1:0] ref_bit_a_q;
  logic [ BIT_W-1:0] ref_bit_b_q;
  logic              ref_rdout_q;
  logic [WORD_W-1:0] ref_expect_q;
  logic              ref_expect_valid_q;
  logic              ref_flipped_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_valid_q        <= 1'b0;
      ref_direct_q       <= 1'b0;
      ref_buffer_q       <= 1'b0;
      ref_flip_a_q       <= 1'b0;
      ref_flip_b_q       <= 1'b0;
      ref_rdout_q        <= 1'b0;
      ref_expect_valid_q <= 1'b0;
      ref_flipped_q      <= 1'b0;
    end else begin
      ref_direct_q <= direct_req && direct_row == track_row;
      ref_buffer_q <= buffer_req && buffer_row == track_row;
      ref_flip_a_q <= fq_rd_req && fq_rd_row == track_row;
      ref_bit_a_q  <= fq_rd_bit;
      ref_flip_b_q <= ref_flip_a_q;
      ref_bit_b_q  <= ref_bit_a_q;
      ref_rdout_q  <= rdout_req && rdout_row == track_row;

      if (ref_direct_q) begin
        ref_valid_q   <= 1'b1;
        ref_flipped_q <= 1'b0;
        ref_word_q    <= direct_data;
      end else if (ref_buffer_q) begin
        ref_valid_q   <= 1'b1;
        ref_flipped_q <= 1'b0;
        ref_word_q    <= buffer_data;
      end else if (ref_flip_b_q) begin
        ref_flipped_q <= ref_valid_q;
        ref_word_q    <= ref_word_q ^ ({{(WORD_W - 1) {1'b0}}, 1'b1} << ref_bit_b_q);
      end

      ref_expect_valid_q <= ref_rdout_q && ref_valid_q;
      ref_expect_q       <= ref_word_q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [ENTRY_W-1:0] head_entry;
  logic               land_prev_q;

  assign head_entry = u_fq.fq_head_entry;

  always @(posedge clk) begin
    land_prev_q <= rst_n && bank_flip_land;
  end

  always @* begin
    if (rst_n) begin
      // No overflow, and the stored count never runs ahead of the level
      a_no_overflow : assert (fq_level <= DEPTH);
      a_stored : assert (u_fq.fq_stored_q <= fq_level);

      // A tracked flip leaves the queue at its turn and at no other pop
      a_pop_a :
      assert (!(pop && head_entry == track_a) || (state_a_q == TR_QUEUED && ahead_a_q == 0));
      a_pop_b :
      assert (!(pop && head_entry == track_b) || (state_b_q == TR_QUEUED && ahead_b_q == 0));
      a_turn_a :
      assert (!(pop && state_a_q == TR_QUEUED && ahead_a_q == 0) || head_entry == track_a);
      a_turn_b :
      assert (!(pop && state_b_q == TR_QUEUED && ahead_b_q == 0) || head_entry == track_b);

      // Order kept
      a_order : assert (!(b_after_a_q && state_b_q == TR_LAND) || state_a_q == TR_DONE);

      // It lands in the cycle after its pop and within the bound
      a_land_a : assert (state_a_q != TR_LAND || bank_flip_land);
      a_land_b : assert (state_b_q != TR_LAND || bank_flip_land);
      a_bound_a :
      assert (!(state_a_q == TR_QUEUED || state_a_q == TR_LAND) || age_a_q <= bound_a_q);
      a_bound_b :
      assert (!(state_b_q == TR_QUEUED || state_b_q == TR_LAND) || age_b_q <= bound_b_q);

      // Every landing is reported
      a_report : assert (fq_done_valid == land_prev_q);

      // The macro holds the written word with every landed flip applied
      a_rdout : assert (!ref_expect_valid_q || bank_rdout_data == ref_expect_q);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // verilog_format: off
  localparam [2:0] OP_RDOUT    = 3'd1;
  localparam [2:0] OP_RDFLIP   = 3'd2;
  localparam [2:0] OP_WRDIRECT = 3'd3;
  localparam [2:0] OP_WRBUFFER = 3'd4;
  localparam [2:0] OP_WRFLIP   = 3'd5;
  // verilog_format: on

  logic [COUNT_W-1:0] lane_count;
  logic [  LEVEL_W:0] tail_expect;
  logic [  AGE_W-1:0] rem_a;
  logic [  AGE_W-1:0] rem_b;
  logic [ WORD_W-1:0] ram_word;
  logic [        2:0] bank_op;
  logic [  ROW_W-1:0] bank_row;
  logic [  BIT_W-1:0] bank_bit;

  localparam logic [WORD_W-1:0] MASK_ONE = 1;

  assign bank_op     = u_bank.bank_op_q;
  assign bank_row    = u_bank.bank_row_q;
  assign bank_bit    = u_bank.bank_bit_q;
  assign ram_word    = u_bank.u_ram.g_flops.ram_array[track_row];
  assign tail_expect = u_fq.fq_head_q + u_fq.fq_stored_q;

  logic lane_holds_a;
  logic lane_holds_b;

  always @* begin : p_lane_count
    integer lane;

    lane_count   = {COUNT_W{1'b0}};
    lane_holds_a = 1'b0;
    lane_holds_b = 1'b0;
    for (lane = 0; lane < NF; lane = lane + 1) begin
      lane_count = lane_count + lane_valid_q[lane];
      lane_holds_a = lane_holds_a || (lane_valid_q[lane] && lane_entry_q[ENTRY_W*lane+:ENTRY_W] == track_a);
      lane_holds_b = lane_holds_b || (lane_valid_q[lane] && lane_entry_q[ENTRY_W*lane+:ENTRY_W] == track_b);
    end
  end

  // Cycles left to the landing edge of a queued flip
  assign rem_a = u_fq.fq_phase_q ? 7'd2 * ahead_a_q + 7'd1 :
      (u_fq.fq_stored_q == 0) ? 7'd2 * ahead_a_q + 7'd3 : 7'd2 * ahead_a_q + 7'd2;
  assign rem_b = u_fq.fq_phase_q ? 7'd2 * ahead_b_q + 7'd1 :
      (u_fq.fq_stored_q == 0) ? 7'd2 * ahead_b_q + 7'd3 : 7'd2 * ahead_b_q + 7'd2;

  always @* begin : p_invariants
    integer j;
    integer slot;
    integer lane;

    if (rst_n) begin
      // Queue bookkeeping
      a_level_split : assert (fq_level == u_fq.fq_stored_q + lane_count);
      a_level_step : assert (fq_level <= level_prev_q + push_prev_q);
      a_head_range : assert (u_fq.fq_head_q < DEPTH && u_fq.fq_tail_q < DEPTH);
      a_tail :
      assert (u_fq.fq_tail_q == (tail_expect >= DEPTH ? tail_expect - DEPTH : tail_expect));
      a_phase_stored : assert (!u_fq.fq_phase_q || u_fq.fq_stored_q != 0);

      // Macro port follows the queue
      a_op_rdflip : assert (u_fq.fq_phase_q == (bank_op == OP_RDFLIP));
      a_op_wrflip : assert (fq_pend_valid == (bank_op == OP_WRFLIP));
      a_op_row : assert (!u_fq.fq_phase_q || (bank_row == fq_rd_row && bank_bit == fq_rd_bit));
      a_flip_prev : assert (flip_req_prev_q == u_fq.fq_phase_q);
      a_ref_flip_a : assert (ref_flip_a_q == (bank_op == OP_RDFLIP && bank_row == track_row));
      a_ref_flip_b : assert (ref_flip_b_q == (bank_op == OP_WRFLIP && bank_row == track_row));
      a_ref_bit_a : assert (!ref_flip_a_q || ref_bit_a_q == bank_bit);
      a_ref_bit_b : assert (!ref_flip_b_q || ref_bit_b_q == bank_bit);
      a_flip_mask : assert (bank_op != OP_WRFLIP || u_bank.bank_flip_mask == (MASK_ONE << bank_bit));
      a_ref_direct : assert (ref_direct_q == (bank_op == OP_WRDIRECT && bank_row == track_row));
      a_ref_buffer : assert (ref_buffer_q == (bank_op == OP_WRBUFFER && bank_row == track_row));
      a_ref_rdout : assert (ref_rdout_q == (bank_op == OP_RDOUT && bank_row == track_row));
      a_ref_word : assert (!ref_valid_q || ram_word == ref_word_q);
      a_ref_flip_read :
      assert (!(ref_flip_b_q && ref_valid_q) || u_bank.u_ram.g_flops.ram_rdata_q == ref_word_q);
      a_ref_expect :
      assert (!ref_expect_valid_q ||
                             (u_bank.bank_rdout_q && u_bank.u_ram.g_flops.ram_rdata_q == ref_expect_q));

      // Tracked flips
      a_ab_pushed : assert (!b_after_a_q || state_a_q != TR_IDLE);
      a_ab_rank :
      assert (!(b_after_a_q && state_b_q == TR_QUEUED) || state_a_q != TR_QUEUED ||
                          ahead_a_q < ahead_b_q);
      a_ab_land : assert (!(b_after_a_q && state_b_q == TR_LAND) || state_a_q == TR_DONE);
      a_queued_a : assert (state_a_q != TR_QUEUED || ahead_a_q < fq_level);
      a_queued_b : assert (state_b_q != TR_QUEUED || ahead_b_q < fq_level);
      a_rem_a :
      assert (state_a_q != TR_QUEUED || {1'b0, age_a_q} + {1'b0, rem_a} <= {1'b0, bound_a_q});
      a_rem_b :
      assert (state_b_q != TR_QUEUED || {1'b0, age_b_q} + {1'b0, rem_b} <= {1'b0, bound_b_q});
      a_land_pend_a : assert (state_a_q != TR_LAND || fq_pend_valid);
      a_land_pend_b : assert (state_b_q != TR_LAND || fq_pend_valid);

      for (j = 0; j < DEPTH; j = j + 1) begin
        slot = u_fq.fq_head_q + j;
        if (slot >= DEPTH) begin
          slot = slot - DEPTH;
        end
        if (j < u_fq.fq_stored_q) begin
          assert (u_fq.fq_entry_q[slot] != track_a || (state_a_q == TR_QUEUED && ahead_a_q == j));
          assert (u_fq.fq_entry_q[slot] != track_b || (state_b_q == TR_QUEUED && ahead_b_q == j));
        end
        if (state_a_q == TR_QUEUED && ahead_a_q == j && j < u_fq.fq_stored_q) begin
          assert (u_fq.fq_entry_q[slot] == track_a);
        end
        if (state_b_q == TR_QUEUED && ahead_b_q == j && j < u_fq.fq_stored_q) begin
          assert (u_fq.fq_entry_q[slot] == track_b);
        end
      end
      if (state_a_q == TR_QUEUED && ahead_a_q >= u_fq.fq_stored_q) begin
        a_lane_a : assert (lane_holds_a);
      end
      if (state_b_q == TR_QUEUED && ahead_b_q >= u_fq.fq_stored_q) begin
        a_lane_b : assert (lane_holds_b);
      end
      for (lane = 0; lane < NF; lane = lane + 1) begin
        if (lane_valid_q[lane]) begin
          assert (lane_entry_q[ENTRY_W*lane+:ENTRY_W] != track_a ||
                  (state_a_q == TR_QUEUED &&
                   ahead_a_q == u_fq.fq_stored_q + lane_rank_q[RANK_W*lane+:RANK_W]));
          assert (lane_entry_q[ENTRY_W*lane+:ENTRY_W] != track_b ||
                  (state_b_q == TR_QUEUED &&
                   ahead_b_q == u_fq.fq_stored_q + lane_rank_q[RANK_W*lane+:RANK_W]));
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      c_order : cover (b_after_a_q && state_b_q == TR_LAND && age_b_q > 8);
      c_rdout : cover (ref_expect_valid_q && ref_flipped_q);
      c_many_pushes : cover (push_count > 5);
      // The lanes of an engine count never fill its queue in one cycle, so
      // the fill cover asks for every lane when the queue is deeper
      c_fill : cover (push_count == FILL);
      c_reserve_full :
      cover (push_count != 0 && push_prev_q != 0 &&
             level_prev_q + push_prev_q + push_count == DEPTH);
    end
  end

endmodule
