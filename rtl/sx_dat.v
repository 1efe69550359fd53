// =============================================================================
// sx_dat.v : receive data buffer with bit flips
// =============================================================================

module sx_dat #(
    parameter NF       = 12,
    parameter ROWS     = 512,
    parameter FQ_DEPTH = 20
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             aln_rx_valid,
    input  wire [    255:0] aln_rx_data,
    input  wire             aln_rx_sof,
    input  wire             aln_rx_sfs,
    output wire             dat_sf_start,
    output wire [      5:0] dat_sf_base,
    input  wire [   NF-1:0] itr_flip_valid,
    input  wire [      5:0] itr_flip_base,
    input  wire [NF*11-1:0] itr_flip_word,
    input  wire [ NF*8-1:0] itr_flip_bit,
    input  wire [   NF-1:0] itr_flip_code,
    output wire [ 32*5-1:0] dat_fq_level,
    output wire [     31:0] dat_done_valid,
    output wire [     31:0] dat_done_code,
    output wire [     31:0] dat_done_old,
    output wire             sys_rx_valid,
    output wire [    255:0] sys_rx_data,
    output wire             sys_rx_sof
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // Buffer geometry
  localparam WORD_W = SX_WORD_BITS;
  localparam ADDR_W = SX_DAT_ADDR_W;
  localparam PAIR_W = SX_DAT_PAIR_W;
  localparam OFFSET_W = ADDR_W - PAIR_W;
  localparam ROW_W = OFFSET_W - 1;
  localparam MACROS = SX_DAT_MACROS;
  localparam MACRO_W = PAIR_W + 1;
  localparam PAIRS = SX_DAT_PAIRS;
  localparam [PAIR_W:0] PAIRS_WRAP = SX_DAT_PAIRS;

  // Read-out path
  localparam GROUP_BANKS = 12;
  localparam GROUPS = MACROS / GROUP_BANKS;
  localparam READ_STAGES = 4;
  localparam DLY_DELAY = SX_DAT_DELAY - READ_STAGES - 1;
  localparam CTL_W = 3;

  // Superframe of ROWS codeword rows, ROWS / 32 OTU rows of 255 half-words
  localparam SF_WORDS = (ROWS / SX_SBLK_ROWS * SX_OTU_ROW_HALVES + 1) / 2;

  // Flip lanes and queues
  localparam SF_WORD_W = SX_SF_WORD_W;
  localparam BIT_W = 8;
  localparam SF_PAIR_W = SF_WORD_W - OFFSET_W;
  localparam QUEUES = 2 << SF_PAIR_W;
  localparam QUEUE_W = SF_PAIR_W + 1;
  localparam RANK_W = 5;
  localparam LEVEL_W = SX_FQ_LEVEL_W;
  localparam ENTRY_W = PAIR_W + ROW_W + BIT_W + 1;
  localparam GROUP_QUEUES = 4;
  localparam QUEUE_GROUPS = QUEUES / GROUP_QUEUES;

  // ===========================================================================
  // Elaboration check
  // ===========================================================================

  // verilog_format: off
  localparam DAT_ILLEGAL = (ROWS < SX_SBLK_ROWS) || (ROWS > SX_ROWS) ||
      (ROWS != (1 << $clog2(ROWS)));
  // verilog_format: on

  generate
    if (DAT_ILLEGAL) begin : g_illegal
`ifdef VERILATOR
      initial $error("sx_dat: ROWS must be a power of two from 32 to 512");
`endif
      sx_dat_illegal_rows u_illegal ();
    end
  endgenerate

  // ===========================================================================
  // Input stage and write address
  // ===========================================================================

  reg                dat_in_valid_q0;
  reg                dat_in_sof_q0;
  reg                dat_in_sfs_q0;
  reg  [ WORD_W-1:0] dat_in_data_q0;

  wire [ ADDR_W-1:0] dat_wr_addr;
  wire [MACRO_W-1:0] dat_wr_macro;
  wire [  ROW_W-1:0] dat_wr_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_in_valid_q0 <= 1'b0;
      dat_in_sof_q0   <= 1'b0;
      dat_in_sfs_q0   <= 1'b0;
    end else begin
      dat_in_valid_q0 <= aln_rx_valid;
      dat_in_sof_q0   <= aln_rx_sof;
      dat_in_sfs_q0   <= aln_rx_valid && aln_rx_sfs;
    end
  end

  always @(posedge clk) begin
    if (aln_rx_valid) begin
      dat_in_data_q0 <= aln_rx_data;
    end
  end

  sx_dat_ptr #(
      .SF_WORDS(SF_WORDS)
  ) u_wr_ptr (
      .clk      (clk),
      .rst_n    (rst_n),
      .ptr_valid(dat_in_valid_q0),
      .ptr_sfs  (dat_in_sfs_q0),
      .ptr_addr (dat_wr_addr)
  );

  assign dat_wr_macro = {dat_wr_addr[ADDR_W-1:OFFSET_W], dat_wr_addr[0]};
  assign dat_wr_row   = dat_wr_addr[OFFSET_W-1:1];

  // Superframe report
  reg              dat_sf_start_q1;
  reg [PAIR_W-1:0] dat_sf_base_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_sf_start_q1 <= 1'b0;
      dat_sf_base_q1  <= {PAIR_W{1'b0}};
    end else begin
      dat_sf_start_q1 <= dat_in_sfs_q0;
      if (dat_in_sfs_q0) begin
        dat_sf_base_q1 <= dat_wr_addr[ADDR_W-1:OFFSET_W];
      end
    end
  end

  assign dat_sf_start = dat_sf_start_q1;
  assign dat_sf_base  = dat_sf_base_q1;

  // ===========================================================================
  // Read address
  // ===========================================================================

  wire               dat_rd_valid_q0;
  wire               dat_rd_sof_q0;
  wire               dat_rd_sfs_q0;
  wire [ ADDR_W-1:0] dat_rd_addr;
  wire [MACRO_W-1:0] dat_rd_macro;
  wire [  ROW_W-1:0] dat_rd_row;

  // Valid, sof and the superframe mark follow the data, and the read
  // pointer replays the write pointer from them.
  sx_dat_dly #(
      .WIDTH(CTL_W),
      .DELAY(DLY_DELAY)
  ) u_dly (
      .clk    (clk),
      .rst_n  (rst_n),
      .dly_in ({dat_in_sfs_q0, dat_in_sof_q0, dat_in_valid_q0}),
      .dly_out({dat_rd_sfs_q0, dat_rd_sof_q0, dat_rd_valid_q0})
  );

  sx_dat_ptr #(
      .SF_WORDS(SF_WORDS)
  ) u_rd_ptr (
      .clk      (clk),
      .rst_n    (rst_n),
      .ptr_valid(dat_rd_valid_q0),
      .ptr_sfs  (dat_rd_sfs_q0),
      .ptr_addr (dat_rd_addr)
  );

  assign dat_rd_macro = {dat_rd_addr[ADDR_W-1:OFFSET_W], dat_rd_addr[0]};
  assign dat_rd_row   = dat_rd_addr[OFFSET_W-1:1];

  // ===========================================================================
  // Write buffer
  // ===========================================================================

  localparam GROUP_BITS = WORD_W / GROUPS;

  wire [GROUPS-1:0] dat_in_valid_group_q0;
  wire [MACROS-1:0] dat_bk_rdout_req;
  wire [MACROS-1:0] dat_bk_wr_hit;
  wire              dat_wr_conflict;

  reg  [MACROS-1:0] dat_bk_buffer_req_q1;
  reg  [ ROW_W-1:0] dat_wr_row_q1;
  reg  [WORD_W-1:0] dat_wr_data_q1;
  reg  [WORD_W-1:0] dat_wb_data_q2;

  // Input valid and data register load, one copy of the valid per bank
  // group. A single flag drove the write hits of all 96 banks and the 256
  // enables of the data register.
  genvar gen_valid;
  generate
    for (gen_valid = 0; gen_valid < GROUPS; gen_valid = gen_valid + 1) begin : g_valid
      reg dat_in_valid_copy_q0;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dat_in_valid_copy_q0 <= 1'b0;
        end else begin
          dat_in_valid_copy_q0 <= aln_rx_valid;
        end
      end

      assign dat_in_valid_group_q0[gen_valid] = dat_in_valid_copy_q0;

      always @(posedge clk) begin
        if (dat_in_valid_copy_q0) begin
          dat_wr_data_q1[gen_valid*GROUP_BITS+:GROUP_BITS] <=
              dat_in_data_q0[gen_valid*GROUP_BITS+:GROUP_BITS];
        end
      end
    end
  endgenerate

  // A word whose macro is being read out is written one cycle later from the
  // buffer. Consecutive words alternate macros, so the buffered word never
  // meets the next read-out and one entry is enough.
  genvar gen_hit;
  generate
    for (gen_hit = 0; gen_hit < MACROS; gen_hit = gen_hit + 1) begin : g_hit
      assign dat_bk_rdout_req[gen_hit] = dat_rd_valid_q0 && (dat_rd_macro == gen_hit);
      assign dat_bk_wr_hit[gen_hit]    = dat_in_valid_group_q0[gen_hit/GROUP_BANKS] &&
          (dat_wr_macro == gen_hit);
    end
  endgenerate

  assign dat_wr_conflict = dat_in_valid_q0 && dat_rd_valid_q0 && (dat_wr_macro == dat_rd_macro);

  // Every bank registers its own buffer request from its two hits, so no
  // single flag reaches all 96 banks.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_bk_buffer_req_q1 <= {MACROS{1'b0}};
      dat_wr_row_q1        <= {ROW_W{1'b0}};
    end else begin
      dat_bk_buffer_req_q1 <= dat_bk_wr_hit & dat_bk_rdout_req;
      dat_wr_row_q1        <= dat_wr_row;
    end
  end

  // Buffer word load, one defer flag per bank group
  genvar gen_group;
  generate
    for (gen_group = 0; gen_group < GROUPS; gen_group = gen_group + 1) begin : g_defer
      reg dat_wr_defer_q1;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dat_wr_defer_q1 <= 1'b0;
        end else begin
          dat_wr_defer_q1 <= dat_wr_conflict;
        end
      end

      always @(posedge clk) begin
        if (dat_wr_defer_q1) begin
          dat_wb_data_q2[gen_group*GROUP_BITS+:GROUP_BITS] <=
              dat_wr_data_q1[gen_group*GROUP_BITS+:GROUP_BITS];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Flip lanes
  // ===========================================================================

  reg [NF*QUEUE_W-1:0] dat_fl_queue;
  reg [ NF*RANK_W-1:0] dat_fl_rank;
  reg [NF*ENTRY_W-1:0] dat_fl_entry;
  reg [    PAIR_W-1:0] dat_fl_pair;
  reg [      PAIR_W:0] dat_fl_pair_sum;
  reg [ SF_WORD_W-1:0] dat_fl_word;

  reg [ QUEUES*NF-1:0] dat_fl_push_match;
  reg [ QUEUES*NF-1:0] dat_fl_lane_match;

  reg [        NF-1:0] dat_fl_valid_q1;
  reg [NF*QUEUE_W-1:0] dat_fl_queue_q1;

  // Queue, rank and physical pair of every lane
  always @(*) begin : p_lane_decode
    integer lane;
    integer other;

    for (lane = 0; lane < NF; lane = lane + 1) begin
      dat_fl_word = itr_flip_word[lane*SF_WORD_W+:SF_WORD_W];
      dat_fl_queue[lane*QUEUE_W+:QUEUE_W] = {dat_fl_word[SF_WORD_W-1:OFFSET_W], dat_fl_word[0]};

      dat_fl_pair_sum = {1'b0, itr_flip_base} + {{(PAIR_W + 1 - SF_PAIR_W) {1'b0}}, dat_fl_word[SF_WORD_W-1:OFFSET_W]};
      if (dat_fl_pair_sum >= PAIRS_WRAP) begin
        dat_fl_pair_sum = dat_fl_pair_sum - PAIRS_WRAP;
      end
      dat_fl_pair = dat_fl_pair_sum[PAIR_W-1:0];
      dat_fl_entry[lane*ENTRY_W+:ENTRY_W] = {
        dat_fl_pair, dat_fl_word[OFFSET_W-1:1], itr_flip_bit[lane*BIT_W+:BIT_W], itr_flip_code[lane]
      };
    end

    for (lane = 0; lane < NF; lane = lane + 1) begin
      dat_fl_rank[lane*RANK_W+:RANK_W] = {RANK_W{1'b0}};
      for (other = 0; other < lane; other = other + 1) begin
        dat_fl_rank[lane*RANK_W+:RANK_W] = dat_fl_rank[lane*RANK_W+:RANK_W] + {
          {(RANK_W - 1) {1'b0}},
          itr_flip_valid[other] &&
              (dat_fl_queue[other*QUEUE_W+:QUEUE_W] == dat_fl_queue[lane*QUEUE_W+:QUEUE_W])
        };
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_fl_valid_q1 <= {NF{1'b0}};
      dat_fl_queue_q1 <= {(NF * QUEUE_W) {1'b0}};
    end else begin
      dat_fl_valid_q1 <= itr_flip_valid;
      dat_fl_queue_q1 <= dat_fl_queue;
    end
  end

  // Every group of four queues stores from its own copy of the lane ranks
  // and entries. A single copy drove more than 400 storage inputs and
  // missed the clock by about 1 ns as mapped.
  reg [ QUEUE_GROUPS*NF*RANK_W-1:0] dat_fl_rank_q1;
  reg [QUEUE_GROUPS*NF*ENTRY_W-1:0] dat_fl_entry_q1;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_fl_rank_q1  <= {(QUEUE_GROUPS * NF * RANK_W) {1'b0}};
      dat_fl_entry_q1 <= {(QUEUE_GROUPS * NF * ENTRY_W) {1'b0}};
    end else begin
      dat_fl_rank_q1  <= {QUEUE_GROUPS{dat_fl_rank}};
      dat_fl_entry_q1 <= {QUEUE_GROUPS{dat_fl_entry}};
    end
  end

  // Lane to queue decode, before and after the lane registers
  always @(*) begin : p_queue_match
    integer queue;
    integer lane;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      for (lane = 0; lane < NF; lane = lane + 1) begin
        dat_fl_push_match[queue*NF+lane] = itr_flip_valid[lane] &&
            (dat_fl_queue[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0]);
        dat_fl_lane_match[queue*NF+lane] = dat_fl_valid_q1[lane] &&
            (dat_fl_queue_q1[lane*QUEUE_W+:QUEUE_W] == queue[QUEUE_W-1:0]);
      end
    end
  end

  // ===========================================================================
  // Flip queues
  // ===========================================================================

  wire [       QUEUES-1:0] dat_fq_rd_req;
  wire [QUEUES*PAIR_W-1:0] dat_fq_rd_pair;
  wire [ QUEUES*ROW_W-1:0] dat_fq_rd_row;
  wire [ QUEUES*BIT_W-1:0] dat_fq_rd_bit;
  wire [       QUEUES-1:0] dat_fq_pend_valid;
  wire [QUEUES*PAIR_W-1:0] dat_fq_pend_pair;
  reg  [       QUEUES-1:0] dat_fq_land;
  reg  [       QUEUES-1:0] dat_fq_old;

  genvar gen_queue;
  generate
    for (gen_queue = 0; gen_queue < QUEUES; gen_queue = gen_queue + 1) begin : g_queue
      sx_dat_fq #(
          .NF     (NF),
          .DEPTH  (FQ_DEPTH),
          .RANK_W (RANK_W),
          .PAIR_W (PAIR_W),
          .ROW_W  (ROW_W),
          .BIT_W  (BIT_W),
          .LEVEL_W(LEVEL_W)
      ) u_fq (
          .clk          (clk),
          .rst_n        (rst_n),
          .fq_push_match(dat_fl_push_match[gen_queue*NF+:NF]),
          .fq_lane_match(dat_fl_lane_match[gen_queue*NF+:NF]),
          .fq_lane_rank (dat_fl_rank_q1[(gen_queue/GROUP_QUEUES)*NF*RANK_W+:NF*RANK_W]),
          .fq_lane_entry(dat_fl_entry_q1[(gen_queue/GROUP_QUEUES)*NF*ENTRY_W+:NF*ENTRY_W]),
          .fq_land      (dat_fq_land[gen_queue]),
          .fq_old       (dat_fq_old[gen_queue]),
          .fq_level     (dat_fq_level[gen_queue*LEVEL_W+:LEVEL_W]),
          .fq_rd_req    (dat_fq_rd_req[gen_queue]),
          .fq_rd_pair   (dat_fq_rd_pair[gen_queue*PAIR_W+:PAIR_W]),
          .fq_rd_row    (dat_fq_rd_row[gen_queue*ROW_W+:ROW_W]),
          .fq_rd_bit    (dat_fq_rd_bit[gen_queue*BIT_W+:BIT_W]),
          .fq_pend_valid(dat_fq_pend_valid[gen_queue]),
          .fq_pend_pair (dat_fq_pend_pair[gen_queue*PAIR_W+:PAIR_W]),
          .fq_done_valid(dat_done_valid[gen_queue]),
          .fq_done_code (dat_done_code[gen_queue]),
          .fq_done_old  (dat_done_old[gen_queue])
      );
    end
  endgenerate

  // ===========================================================================
  // Flip routing
  // ===========================================================================

  reg  [      MACROS-1:0] dat_bk_flip_req;
  reg  [MACROS*ROW_W-1:0] dat_bk_flip_row;
  reg  [MACROS*BIT_W-1:0] dat_bk_flip_bit;
  wire [      MACROS-1:0] dat_bk_flip_land;
  wire [      MACROS-1:0] dat_bk_flip_old;

  // Queue to macro, as a flat AND-OR so that the merge maps to a tree
  always @(*) begin : p_queue_to_macro
    integer bank;
    integer queue;
    reg     hit;

    dat_bk_flip_req = {MACROS{1'b0}};
    dat_bk_flip_row = {(MACROS * ROW_W) {1'b0}};
    dat_bk_flip_bit = {(MACROS * BIT_W) {1'b0}};
    for (bank = 0; bank < MACROS; bank = bank + 1) begin
      for (queue = bank & 1; queue < QUEUES; queue = queue + 2) begin
        hit = dat_fq_rd_req[queue] && (dat_fq_rd_pair[queue*PAIR_W+:PAIR_W] == bank[PAIR_W:1]);
        dat_bk_flip_req[bank] = dat_bk_flip_req[bank] | hit;
        dat_bk_flip_row[bank*ROW_W+:ROW_W] = dat_bk_flip_row[bank*ROW_W+:ROW_W] |
            (dat_fq_rd_row[queue*ROW_W+:ROW_W] & {ROW_W{hit}});
        dat_bk_flip_bit[bank*BIT_W+:BIT_W] = dat_bk_flip_bit[bank*BIT_W+:BIT_W] |
            (dat_fq_rd_bit[queue*BIT_W+:BIT_W] & {BIT_W{hit}});
      end
    end
  end

  // Macro to queue, likewise
  always @(*) begin : p_macro_to_queue
    integer queue;
    integer pair;
    reg     hit;

    dat_fq_land = {QUEUES{1'b0}};
    dat_fq_old  = {QUEUES{1'b0}};
    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        hit = dat_fq_pend_valid[queue] && (dat_fq_pend_pair[queue*PAIR_W+:PAIR_W] == pair[PAIR_W-1:0]);
        dat_fq_land[queue] = dat_fq_land[queue] | (hit && dat_bk_flip_land[2*pair+(queue&1)]);
        dat_fq_old[queue] = dat_fq_old[queue] | (hit && dat_bk_flip_old[2*pair+(queue&1)]);
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  wire [MACROS*WORD_W-1:0] dat_bk_rdout_data;

  genvar gen_bank;
  generate
    for (gen_bank = 0; gen_bank < MACROS; gen_bank = gen_bank + 1) begin : g_bank
      sx_dat_bank #(
          .WORD_W(WORD_W),
          .ROW_W (ROW_W),
          .BIT_W (BIT_W)
      ) u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .bank_rdout_req  (dat_bk_rdout_req[gen_bank]),
          .bank_rdout_row  (dat_rd_row),
          .bank_direct_req (dat_bk_wr_hit[gen_bank] && !dat_bk_rdout_req[gen_bank]),
          .bank_direct_row (dat_wr_row),
          .bank_direct_data(dat_wr_data_q1),
          .bank_buffer_req (dat_bk_buffer_req_q1[gen_bank]),
          .bank_buffer_row (dat_wr_row_q1),
          .bank_buffer_data(dat_wb_data_q2),
          .bank_flip_req   (dat_bk_flip_req[gen_bank]),
          .bank_flip_row   (dat_bk_flip_row[gen_bank*ROW_W+:ROW_W]),
          .bank_flip_bit   (dat_bk_flip_bit[gen_bank*BIT_W+:BIT_W]),
          .bank_rdout_data (dat_bk_rdout_data[gen_bank*WORD_W+:WORD_W]),
          .bank_flip_land  (dat_bk_flip_land[gen_bank]),
          .bank_flip_old   (dat_bk_flip_old[gen_bank])
      );
    end
  endgenerate

  // ===========================================================================
  // Read-out
  // ===========================================================================

  reg                     dat_rd_valid_q1;
  reg                     dat_rd_valid_q2;
  reg                     dat_rd_valid_q3;
  reg                     dat_rd_valid_q4;
  reg                     dat_rd_sof_q1;
  reg                     dat_rd_sof_q2;
  reg                     dat_rd_sof_q3;
  reg                     dat_rd_sof_q4;
  reg [GROUPS*WORD_W-1:0] dat_rd_group;
  reg [GROUPS*WORD_W-1:0] dat_rd_group_q3;
  reg [       WORD_W-1:0] dat_rd_word;
  reg [       WORD_W-1:0] dat_rd_data_q4;

  // Only the macro that was read out drives its group, so both levels are
  // plain OR trees and the data is zero in cycles without a word.
  always @(*) begin : p_read_merge
    integer group;
    integer bank;

    dat_rd_group = {(GROUPS * WORD_W) {1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      for (bank = group * GROUP_BANKS; bank < (group + 1) * GROUP_BANKS; bank = bank + 1) begin
        dat_rd_group[group*WORD_W+:WORD_W] = dat_rd_group[group*WORD_W+:WORD_W] |
            dat_bk_rdout_data[bank*WORD_W+:WORD_W];
      end
    end
    dat_rd_word = {WORD_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      dat_rd_word = dat_rd_word | dat_rd_group_q3[group*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_rd_valid_q1 <= 1'b0;
      dat_rd_valid_q2 <= 1'b0;
      dat_rd_valid_q3 <= 1'b0;
      dat_rd_valid_q4 <= 1'b0;
      dat_rd_sof_q1   <= 1'b0;
      dat_rd_sof_q2   <= 1'b0;
      dat_rd_sof_q3   <= 1'b0;
      dat_rd_sof_q4   <= 1'b0;
      dat_rd_group_q3 <= {(GROUPS * WORD_W) {1'b0}};
      dat_rd_data_q4  <= {WORD_W{1'b0}};
    end else begin
      dat_rd_valid_q1 <= dat_rd_valid_q0;
      dat_rd_valid_q2 <= dat_rd_valid_q1;
      dat_rd_valid_q3 <= dat_rd_valid_q2;
      dat_rd_valid_q4 <= dat_rd_valid_q3;
      dat_rd_sof_q1   <= dat_rd_sof_q0;
      dat_rd_sof_q2   <= dat_rd_sof_q1;
      dat_rd_sof_q3   <= dat_rd_sof_q2;
      dat_rd_sof_q4   <= dat_rd_sof_q3;
      dat_rd_group_q3 <= dat_rd_group;
      dat_rd_data_q4  <= dat_rd_word;
    end
  end

  assign sys_rx_valid = dat_rd_valid_q4;
  assign sys_rx_sof   = dat_rd_sof_q4;
  assign sys_rx_data  = dat_rd_data_q4;

endmodule
