// =============================================================================
// sx_itr.v : iteration scheduler, decoders and correction paths
// =============================================================================

module sx_itr #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4,
    parameter ROWS        = 512
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        aln_rx_valid,
    input  wire                        aln_rx_sfs,
    input  wire                        ilv_sf_start,
    input  wire                        ilv_sf_set,
    input  wire [                 5:0] dat_sf_base,
    input  wire                        aln_rx_sf_end,
    input  wire                        aln_rx_sf_ok,
    input  wire                        csr_rx_bypass,
    input  wire                        syn_done,
    input  wire                        syn_done_set,
    output wire                        itr_set,
    output wire [                31:0] itr_rd_req,
    output wire [            32*9-1:0] itr_rd_row,
    input  wire [           32*32-1:0] syn_rd_data,
    output wire [                31:0] itr_wb_req,
    output wire [            32*9-1:0] itr_wb_row,
    output wire [           32*32-1:0] itr_wb_data,
    output wire [                31:0] itr_xu_req,
    output wire [            32*9-1:0] itr_xu_row,
    output wire [           32*32-1:0] itr_xu_delta,
    output wire [   3*DEC_ENGINES-1:0] itr_flip_valid,
    output wire [                 5:0] itr_flip_base,
    output wire [3*DEC_ENGINES*11-1:0] itr_flip_word,
    output wire [ 3*DEC_ENGINES*8-1:0] itr_flip_bit,
    output wire [   3*DEC_ENGINES-1:0] itr_flip_code,
    input  wire [            32*5-1:0] dat_fq_level,
    output wire [                 4:0] itr_drop_cnt,
    output wire                        itr_skip,
    output wire                        itr_scan_valid,
    output wire [                 9:0] itr_uncorr_h,
    output wire [                 9:0] itr_uncorr_s,
    output wire                        itr_decoded,
    output wire                        itr_flushed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sx_geom.vh"
  `include "sx_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Derived sizes
  // ===========================================================================

  // verilog_format: off
  localparam NF              = 3 * DEC_ENGINES;
  localparam SLOTS           = 3;
  localparam ENG             = DEC_ENGINES;
  localparam LANES_SYN       = 2 * SX_BANKS;
  localparam TAG_W           = SX_ROW_W + SX_SYN_W;
  localparam XQ_W            = SX_ROW_W + SX_SYN_W;
  localparam PAY_W           = SX_SF_WORD_W + 8 + 1 + XQ_W;
  localparam ITR_READ_CYCLES = (ROWS + DEC_ENGINES - 1) / DEC_ENGINES;
  localparam ITR_BLOCK_ROWS  = ROWS / 2;
  localparam ITR_BLOCK_W     = $clog2(ITR_BLOCK_ROWS);
  localparam ITR_READ_STEPS  = 2 * ((ITR_BLOCK_ROWS + DEC_ENGINES - 1) / DEC_ENGINES);
  localparam ITR_ENG_INDEX   = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam ITR_HALF_DRAIN  = {24'd0, SX_HALF_DRAIN_TABLE[8*ITR_ENG_INDEX+:8]};
  localparam SX_HALF         = ITR_READ_CYCLES + ITR_HALF_DRAIN;
  localparam ITR_SCHED       = 2 * ITERATIONS * SX_HALF + SX_SCAN_CYCLES;
  localparam ITR_D_MIN       = SX_SF_MAX_CYCLES + SX_SYN_TAIL + SX_SCHED_BUDGET +
      SX_READ_MARGIN + SX_ALN_RX_LAT;

  // Buffer less the pair skips of three superframes and one pair. A
  // superframe skips the rest of its last pair and at most a pair less one
  // word when its start realigns the pointer.
  localparam ITR_SF_WORDS    = (ROWS / SX_SBLK_ROWS * SX_OTU_ROW_HALVES + 1) / 2;
  localparam ITR_SF_PAIRS    = (ITR_SF_WORDS + SX_DAT_PAIR_WORDS - 1) / SX_DAT_PAIR_WORDS;
  localparam ITR_PAIR_SKIP   = ITR_SF_PAIRS * SX_DAT_PAIR_WORDS - ITR_SF_WORDS +
      SX_DAT_PAIR_WORDS - 1;
  localparam ITR_D_MAX       = SX_DAT_WORDS - 3 * ITR_PAIR_SKIP - SX_DAT_PAIR_WORDS;
  // verilog_format: on

  // Queue sizes by engine count
  // verilog_format: off
  localparam ITR_XQ_PUSH_MAX = {24'd0, SX_XQ_PUSH_TABLE[8*ITR_ENG_INDEX+:8]};
  localparam ITR_XQ_DEPTH    = {24'd0, SX_XQ_DEPTH_TABLE[8*ITR_ENG_INDEX+:8]};
  localparam ITR_FQ_DEPTH    = {24'd0, SX_FQ_DEPTH_TABLE[8*ITR_ENG_INDEX+:8]};
  localparam ITR_XQ_LAND_MAX = SX_XQ_LAND_LAT + ITR_XQ_DEPTH - 1;
  localparam ITR_FQ_LAND_MAX = SX_FQ_LAND_LAT + SX_FLIP_CYCLES * (ITR_FQ_DEPTH - 1);
  // verilog_format: on

  // Read step to the rank stage: request, read latency, engine input, engine,
  // map and rank. Admission decides there on the occupancies of that cycle.
  // verilog_format: off
  localparam ITR_RANK_LAT   = 1 + SX_SYN_RD_LAT + 1 + SX_BDC_LAT + 2 + 1;
  localparam ITR_PIPE       = ITR_RANK_LAT + 1;
  // verilog_format: on

  // Cycles left in the half-iteration when the last read step is decided.
  // Admission has no time check, so both landing bounds must fit in it.
  // verilog_format: off
  localparam ITR_OFFER_LEFT = SX_HALF - (ITR_READ_STEPS - 1) - ITR_RANK_LAT;
  localparam ITR_ADM_LATE   = (ITR_OFFER_LEFT < ITR_XQ_LAND_MAX) ||
      (ITR_OFFER_LEFT < ITR_FQ_LAND_MAX);
  // verilog_format: on

  // ===========================================================================
  // Elaboration check
  // ===========================================================================

  // verilog_format: off
  localparam ITR_ILLEGAL = (ROWS < SX_SBLK_ROWS) || (ROWS > SX_ROWS) ||
      (ROWS != (1 << $clog2(ROWS))) || (DEC_ENGINES < 2) || (DEC_ENGINES > 8) || (ITERATIONS < 2) ||
      (ITERATIONS > 6) || (ITR_SCHED > SX_SCHED_BUDGET) || (SX_D < ITR_D_MIN) ||
      (SX_D > ITR_D_MAX) || (ITR_PIPE + 8 + ITR_READ_STEPS - ITR_READ_CYCLES > ITR_HALF_DRAIN) ||
      ITR_ADM_LATE || (ITR_XQ_DEPTH >= (1 << SX_XQ_COUNT_W)) ||
      (ITR_FQ_DEPTH >= (1 << SX_FQ_LEVEL_W));
  // verilog_format: on

  generate
    if (ITR_ILLEGAL) begin : g_illegal
`ifdef VERILATOR
      initial $error("sx_itr: illegal ITERATIONS/DEC_ENGINES pair, ROWS, SX_D or landing margin");
`endif
      sx_itr_illegal_parameter_pair u_illegal ();
    end
  endgenerate

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  wire       sched_set;
  wire [5:0] sched_base;
  wire       sched_code;
  wire       sched_rd_valid;
  wire [8:0] sched_rd_row;
  wire       sched_scan_valid;
  wire [4:0] sched_scan_step;
  wire       sched_scan_end;
  wire       sched_skip;
  wire       sched_flushed;
  wire       sched_decoded;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire       sched_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  sx_itr_sched #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES),
      .ROWS       (ROWS)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .aln_rx_valid    (aln_rx_valid),
      .aln_rx_sfs      (aln_rx_sfs),
      .ilv_sf_start    (ilv_sf_start),
      .ilv_sf_set      (ilv_sf_set),
      .dat_sf_base     (dat_sf_base),
      .aln_rx_sf_end   (aln_rx_sf_end),
      .aln_rx_sf_ok    (aln_rx_sf_ok),
      .csr_rx_bypass   (csr_rx_bypass),
      .syn_done        (syn_done),
      .syn_done_set    (syn_done_set),
      .sched_set       (sched_set),
      .sched_base      (sched_base),
      .sched_code      (sched_code),
      .sched_rd_valid  (sched_rd_valid),
      .sched_rd_row    (sched_rd_row),
      .sched_scan_valid(sched_scan_valid),
      .sched_scan_step (sched_scan_step),
      .sched_scan_end  (sched_scan_end),
      .sched_skip      (sched_skip),
      .sched_flushed   (sched_flushed),
      .sched_decoded   (sched_decoded),
      .sched_busy      (sched_busy)
  );

  // ===========================================================================
  // Read requests
  // ===========================================================================

  reg [         LANES_SYN-1:0] rd_req_s0;
  reg [LANES_SYN*SX_ROW_W-1:0] rd_row_s0;
  reg [                   8:0] eng_row_s0[0:ENG-1];

  always @* begin : p_rd_request
    integer l;
    integer e;

    rd_req_s0 = {LANES_SYN{1'b0}};
    rd_row_s0 = {LANES_SYN * SX_ROW_W{1'b0}};
    for (e = 0; e < ENG; e = e + 1) begin
      eng_row_s0[e] = sched_rd_row + e[8:0];
    end
    for (l = 0; l < LANES_SYN; l = l + 1) begin
      if (sched_scan_valid) begin
        rd_req_s0[l]                    = 1'b1;
        rd_row_s0[SX_ROW_W*l+:SX_ROW_W] = {sched_scan_step, l[3:0]};
      end else if (sched_rd_valid && (l[4] == sched_code)) begin
        for (e = 0; e < ENG; e = e + 1) begin
          if (({1'b0, sched_rd_row[ITR_BLOCK_W-1:0]} + e[8:0] < ITR_BLOCK_ROWS[8:0]) &&
              (eng_row_s0[e][3:0] == l[3:0])) begin
            rd_req_s0[l]                    = 1'b1;
            rd_row_s0[SX_ROW_W*l+:SX_ROW_W] = eng_row_s0[e];
          end
        end
      end
    end
  end

  reg [         LANES_SYN-1:0] rd_req_r0;
  reg [LANES_SYN*SX_ROW_W-1:0] rd_row_r0;

  // Read bookkeeping through the RAM latency
  reg [       SX_SYN_RD_LAT:0] meta_half_r;
  reg [       SX_SYN_RD_LAT:0] meta_scan_r;
  reg [       SX_SYN_RD_LAT:0] meta_code_r;
  reg [                   8:0] meta_row_r  [0:SX_SYN_RD_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_r0   <= {LANES_SYN{1'b0}};
      meta_half_r <= {(SX_SYN_RD_LAT + 1) {1'b0}};
      meta_scan_r <= {(SX_SYN_RD_LAT + 1) {1'b0}};
    end else begin
      rd_req_r0   <= rd_req_s0;
      meta_half_r <= {meta_half_r[SX_SYN_RD_LAT-1:0], sched_rd_valid && !sched_scan_valid};
      meta_scan_r <= {meta_scan_r[SX_SYN_RD_LAT-1:0], sched_scan_valid};
    end
  end

  always @(posedge clk) begin : p_rd_meta
    integer d;

    rd_row_r0     <= rd_row_s0;
    meta_code_r   <= {meta_code_r[SX_SYN_RD_LAT-1:0], sched_code};
    meta_row_r[0] <= sched_rd_row;
    for (d = 1; d <= SX_SYN_RD_LAT; d = d + 1) begin
      meta_row_r[d] <= meta_row_r[d-1];
    end
  end

  assign itr_rd_req = rd_req_r0;
  assign itr_rd_row = rd_row_r0;
  assign itr_set    = sched_set;

  // ===========================================================================
  // Engine inputs
  // ===========================================================================

  wire                    data_half_r;
  wire                    data_code_r;
  wire [             8:0] data_row_r;
  reg  [         ENG-1:0] bi_valid_r;
  reg  [ENG*SX_SYN_W-1:0] bi_syn_r;
  reg  [ENG*SX_ROW_W-1:0] bi_row_r;
  reg  [             8:0] bi_row_sum;

  assign data_half_r = meta_half_r[SX_SYN_RD_LAT];
  assign data_code_r = meta_code_r[SX_SYN_RD_LAT];
  assign data_row_r  = meta_row_r[SX_SYN_RD_LAT];

  always @* begin : p_engine_in
    integer e;

    for (e = 0; e < ENG; e = e + 1) begin
      bi_row_sum = data_row_r + e[8:0];
      bi_valid_r[e] = data_half_r &&
          ({1'b0, data_row_r[ITR_BLOCK_W-1:0]} + e[8:0] < ITR_BLOCK_ROWS[8:0]);
      bi_row_r[SX_ROW_W*e+:SX_ROW_W] = bi_row_sum;
      bi_syn_r[SX_SYN_W*e+:SX_SYN_W]    =
          syn_rd_data[SX_SYN_W*{data_code_r, bi_row_sum[3:0]}+:SX_SYN_W];
    end
  end

  reg [         ENG-1:0] bdc_in_valid_b;
  reg                    bdc_in_code_b;
  reg [ENG*SX_SYN_W-1:0] bdc_in_syn_b;
  reg [ENG*SX_ROW_W-1:0] bdc_in_row_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdc_in_valid_b <= {ENG{1'b0}};
    end else begin
      bdc_in_valid_b <= bi_valid_r;
    end
  end

  always @(posedge clk) begin
    bdc_in_code_b <= data_code_r;
    bdc_in_syn_b  <= bi_syn_r;
    bdc_in_row_b  <= bi_row_r;
  end

  // ===========================================================================
  // Decoders and correction lanes
  // ===========================================================================

  wire [            ENG-1:0] bdc_out_valid;
  wire [      ENG*TAG_W-1:0] bdc_out_tag;
  wire [            ENG-1:0] bdc_out_code;
  wire [            ENG-1:0] bdc_out_fail;
  wire [          ENG*2-1:0] bdc_out_cnt;
  wire [   ENG*SLOTS*10-1:0] bdc_out_pos;
  wire [   ENG*SLOTS*32-1:0] bdc_out_own;
  wire [   ENG*SLOTS*32-1:0] bdc_out_cross;

  wire [             NF-1:0] map_valid;
  wire [             NF-1:0] map_code;
  wire [    NF*SX_ROW_W-1:0] map_cross_row;
  wire [    NF*SX_SYN_W-1:0] map_delta;
  wire [NF*SX_SF_WORD_W-1:0] map_word;
  wire [           NF*8-1:0] map_bit;
  wire [           NF*5-1:0] map_queue;

  genvar ge;
  genvar gk;

  generate
    for (ge = 0; ge < ENG; ge = ge + 1) begin : g_engine
      sx_bdc #(
          .TAG_W(TAG_W)
      ) u_bdc (
          .clk(clk),
          .rst_n(rst_n),
          .bdc_in_valid(bdc_in_valid_b[ge]),
          .bdc_in_code(bdc_in_code_b),
          .bdc_in_syn(bdc_in_syn_b[SX_SYN_W*ge+:SX_SYN_W]),
          .bdc_in_tag({bdc_in_row_b[SX_ROW_W*ge+:SX_ROW_W], bdc_in_syn_b[SX_SYN_W*ge+:SX_SYN_W]}),
          .bdc_out_valid(bdc_out_valid[ge]),
          .bdc_out_tag(bdc_out_tag[TAG_W*ge+:TAG_W]),
          .bdc_out_code(bdc_out_code[ge]),
          .bdc_out_fail(bdc_out_fail[ge]),
          .bdc_out_cnt(bdc_out_cnt[2*ge+:2]),
          .bdc_out_pos(bdc_out_pos[SLOTS*10*ge+:SLOTS*10]),
          .bdc_out_own(bdc_out_own[SLOTS*32*ge+:SLOTS*32]),
          .bdc_out_cross(bdc_out_cross[SLOTS*32*ge+:SLOTS*32])
      );

      for (gk = 0; gk < SLOTS; gk = gk + 1) begin : g_slot
        localparam LANE = SLOTS * ge + gk;

        wire slot_valid;

        assign slot_valid = bdc_out_valid[ge] && !bdc_out_fail[ge] && (bdc_out_cnt[2*ge+:2] > gk);

        sx_itr_map #(
            .ROWS(ROWS)
        ) u_map (
            .clk              (clk),
            .rst_n            (rst_n),
            .map_in_valid     (slot_valid),
            .map_in_code      (bdc_out_code[ge]),
            .map_in_row       (bdc_out_tag[TAG_W*ge+SX_SYN_W+:SX_ROW_W]),
            .map_in_col       (bdc_out_pos[SLOTS*10*ge+10*gk+:10]),
            .map_in_delta     (bdc_out_cross[SLOTS*32*ge+32*gk+:32]),
            .map_out_valid    (map_valid[LANE]),
            .map_out_code     (map_code[LANE]),
            .map_out_cross_row(map_cross_row[SX_ROW_W*LANE+:SX_ROW_W]),
            .map_out_delta    (map_delta[SX_SYN_W*LANE+:SX_SYN_W]),
            .map_out_word     (map_word[SX_SF_WORD_W*LANE+:SX_SF_WORD_W]),
            .map_out_bit      (map_bit[8*LANE+:8]),
            .map_out_queue    (map_queue[5*LANE+:5])
        );
      end
    end
  endgenerate

  // ===========================================================================
  // Own write-back path
  // ===========================================================================

  // The word and its own contributions wait for the admission result: two map
  // stages, the rank stage and the admission stage.
  // verilog_format: off
  localparam OWN_STAGES = 4;
  localparam OWN_W      = 1 + 1 + SX_ROW_W + SX_SYN_W + SLOTS * SX_SYN_W;
  // verilog_format: on

  reg [ENG*OWN_W-1:0] own_pipe_q[0:OWN_STAGES-1];
  reg [ENG*OWN_W-1:0] own_in;

  always @* begin : p_own_in
    integer e;

    for (e = 0; e < ENG; e = e + 1) begin
      own_in[OWN_W*e+:OWN_W] = {
        bdc_out_valid[e],
        bdc_out_code[e],
        bdc_out_tag[TAG_W*e+:TAG_W],
        bdc_out_own[SLOTS*32*e+:SLOTS*32]
      };
    end
  end

  always @(posedge clk) begin : p_own_pipe
    integer d;

    own_pipe_q[0] <= own_in;
    for (d = 1; d < OWN_STAGES; d = d + 1) begin
      own_pipe_q[d] <= own_pipe_q[d-1];
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  wire [    16*5-1:0] xq_count;
  wire [NF*PAY_W-1:0] adm_in_pay;
  wire [      NF-1:0] adm_valid;
  wire [    NF*4-1:0] adm_bank;
  wire [    NF*5-1:0] adm_rank;
  wire [NF*PAY_W-1:0] adm_pay;
  wire [         4:0] adm_drop_cnt;

  genvar gl;

  generate
    for (gl = 0; gl < NF; gl = gl + 1) begin : g_pay
      assign adm_in_pay[PAY_W*gl+:PAY_W] = {
        map_word[SX_SF_WORD_W*gl+:SX_SF_WORD_W],
        map_bit[8*gl+:8],
        map_code[gl],
        map_cross_row[SX_ROW_W*gl+:SX_ROW_W],
        map_delta[SX_SYN_W*gl+:SX_SYN_W]
      };
    end
  endgenerate

  wire [NF*4-1:0] map_bank;

  generate
    for (gl = 0; gl < NF; gl = gl + 1) begin : g_bank
      assign map_bank[4*gl+:4] = map_cross_row[SX_ROW_W*gl+:4];
    end
  endgenerate

  sx_itr_adm #(
      .LANES      (NF),
      .PAY_W      (PAY_W),
      .XQ_PUSH_MAX(ITR_XQ_PUSH_MAX),
      .XQ_DEPTH   (ITR_XQ_DEPTH),
      .FQ_DEPTH   (ITR_FQ_DEPTH)
  ) u_adm (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_in_valid (map_valid),
      .adm_in_bank  (map_bank),
      .adm_in_queue (map_queue),
      .adm_in_pay   (adm_in_pay),
      .xq_count     (xq_count),
      .dat_fq_level (dat_fq_level),
      .adm_out_valid(adm_valid),
      .adm_out_bank (adm_bank),
      .adm_out_rank (adm_rank),
      .adm_out_pay  (adm_pay),
      .adm_drop_cnt (adm_drop_cnt)
  );

  // ===========================================================================
  // Flips
  // ===========================================================================

  generate
    for (gl = 0; gl < NF; gl = gl + 1) begin : g_flip
      assign itr_flip_word[SX_SF_WORD_W*gl+:SX_SF_WORD_W] =
          adm_pay[PAY_W*gl+8+1+XQ_W+:SX_SF_WORD_W];
      assign itr_flip_bit[8*gl+:8] = adm_pay[PAY_W*gl+1+XQ_W+:8];
      assign itr_flip_code[gl] = adm_pay[PAY_W*gl+XQ_W];
    end
  endgenerate

  assign itr_flip_valid = adm_valid;
  assign itr_flip_base  = sched_base;
  assign itr_drop_cnt   = adm_drop_cnt;

  // ===========================================================================
  // Write-back
  // ===========================================================================

  reg [         LANES_SYN-1:0] wb_req_s;
  reg [LANES_SYN*SX_ROW_W-1:0] wb_row_s;
  reg [LANES_SYN*SX_SYN_W-1:0] wb_data_s;
  reg [             OWN_W-1:0] own_word;
  reg [          SX_SYN_W-1:0] wb_word;
  reg                          wb_any;

  always @* begin : p_write_back
    integer l;
    integer e;
    integer k;

    wb_req_s  = {LANES_SYN{1'b0}};
    wb_row_s  = {LANES_SYN * SX_ROW_W{1'b0}};
    wb_data_s = {LANES_SYN * SX_SYN_W{1'b0}};
    for (e = 0; e < ENG; e = e + 1) begin
      own_word = own_pipe_q[OWN_STAGES-1][OWN_W*e+:OWN_W];
      wb_word  = own_word[SLOTS*SX_SYN_W+:SX_SYN_W];
      wb_any   = 1'b0;
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (adm_valid[SLOTS*e+k]) begin
          wb_word = wb_word ^ own_word[SX_SYN_W*k+:SX_SYN_W];
          wb_any  = 1'b1;
        end
      end
      for (l = 0; l < LANES_SYN; l = l + 1) begin
        if (wb_any && (l[4] == own_word[OWN_W-2]) &&
            (own_word[SLOTS*SX_SYN_W+SX_SYN_W+:4] == l[3:0])) begin
          wb_req_s[l]                     = 1'b1;
          wb_row_s[SX_ROW_W*l+:SX_ROW_W]  = own_word[SLOTS*SX_SYN_W+SX_SYN_W+:SX_ROW_W];
          wb_data_s[SX_SYN_W*l+:SX_SYN_W] = wb_word;
        end
      end
    end
  end

  reg [         LANES_SYN-1:0] wb_req_w;
  reg [LANES_SYN*SX_ROW_W-1:0] wb_row_w;
  reg [LANES_SYN*SX_SYN_W-1:0] wb_data_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_req_w <= {LANES_SYN{1'b0}};
    end else begin
      wb_req_w <= wb_req_s;
    end
  end

  always @(posedge clk) begin
    wb_row_w  <= wb_row_s;
    wb_data_w <= wb_data_s;
  end

  assign itr_wb_req  = wb_req_w;
  assign itr_wb_row  = wb_row_w;
  assign itr_wb_data = wb_data_w;

  // ===========================================================================
  // Cross-update FIFOs
  // ===========================================================================

  wire [      NF*XQ_W-1:0] xq_data;
  wire [     SX_BANKS-1:0] xq_pop_valid;
  wire [SX_BANKS*XQ_W-1:0] xq_pop_data;
  reg                      xu_code_q;

  generate
    for (gl = 0; gl < NF; gl = gl + 1) begin : g_xq_data
      assign xq_data[XQ_W*gl+:XQ_W] = adm_pay[PAY_W*gl+:XQ_W];
    end
  endgenerate

  genvar gb;

  generate
    for (gb = 0; gb < SX_BANKS; gb = gb + 1) begin : g_xq
      wire [NF-1:0] bank_push;

      for (gl = 0; gl < NF; gl = gl + 1) begin : g_match
        assign bank_push[gl] = adm_valid[gl] && (adm_bank[4*gl+:4] == gb);
      end

      sx_itr_xq #(
          .LANES   (NF),
          .WIDTH   (XQ_W),
          .DEPTH   (ITR_XQ_DEPTH),
          .PUSH_MAX(ITR_XQ_PUSH_MAX)
      ) u_xq (
          .clk         (clk),
          .rst_n       (rst_n),
          .xq_push     (bank_push),
          .xq_push_rank(adm_rank),
          .xq_push_data(xq_data),
          .xq_count    (xq_count[5*gb+:5]),
          .xq_pop_valid(xq_pop_valid[gb]),
          .xq_pop_data (xq_pop_data[XQ_W*gb+:XQ_W])
      );

      assign itr_xu_req[gb] = xq_pop_valid[gb] && !xu_code_q;
      assign itr_xu_req[SX_BANKS+gb] = xq_pop_valid[gb] && xu_code_q;
      assign itr_xu_row[SX_ROW_W*gb+:SX_ROW_W] = xq_pop_data[XQ_W*gb+SX_SYN_W+:SX_ROW_W];
      assign itr_xu_row[SX_ROW_W*(SX_BANKS+gb)+:SX_ROW_W] = xq_pop_data[XQ_W*gb+SX_SYN_W+:SX_ROW_W];
      assign itr_xu_delta[SX_SYN_W*gb+:SX_SYN_W] = xq_pop_data[XQ_W*gb+:SX_SYN_W];
      assign itr_xu_delta[SX_SYN_W*(SX_BANKS+gb)+:SX_SYN_W] = xq_pop_data[XQ_W*gb+:SX_SYN_W];
    end
  endgenerate

  // Updates go to the code that is not being decoded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xu_code_q <= 1'b1;
    end else begin
      xu_code_q <= !sched_code;
    end
  end

  // ===========================================================================
  // Final scan
  // ===========================================================================

  wire [9:0] scan_h;
  wire [9:0] scan_s;

  sx_itr_scan u_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .scan_data    (syn_rd_data),
      .scan_valid   (meta_scan_r[SX_SYN_RD_LAT]),
      .scan_end     (sched_scan_end),
      .scan_uncorr_h(scan_h),
      .scan_uncorr_s(scan_s)
  );

  assign itr_scan_valid = sched_scan_end;
  assign itr_uncorr_h   = scan_h;
  assign itr_uncorr_s   = scan_s;
  assign itr_decoded    = sched_decoded;
  assign itr_skip       = sched_skip;
  assign itr_flushed    = sched_flushed;

endmodule
