// =============================================================================
// sx_itr_fv.sv : tracked correction through sx_itr at reduced rows
// =============================================================================

module sx_itr_fv #(
    parameter ITERATIONS  = 2,
    parameter DEC_ENGINES = 2,
    parameter ROWS        = 32
) (
    input logic             clk,
    input logic             aln_rx_valid,
    input logic             aln_rx_sfs,
    input logic             ilv_sf_start,
    input logic             ilv_sf_set,
    input logic [      5:0] dat_sf_base,
    input logic             aln_rx_sf_end,
    input logic             aln_rx_sf_ok,
    input logic             csr_rx_bypass,
    input logic             syn_done,
    input logic             syn_done_set,
    input logic [32*32-1:0] syn_rd_data,
    input logic [ 32*5-1:0] dat_fq_level,
    input logic [      8:0] track_row,
    input logic [     31:0] track_delta
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam NF          = 3 * DEC_ENGINES;
  localparam XQ_W        = SX_ROW_W + SX_SYN_W;
  localparam PAY_W       = SX_SF_WORD_W + 8 + 1 + XQ_W;
  localparam READ_CYCLES = (ROWS + DEC_ENGINES - 1) / DEC_ENGINES;
  localparam READ_STEPS  = 2 * ((ROWS / 2 + DEC_ENGINES - 1) / DEC_ENGINES);
  localparam ENG_INDEX   = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam HALF_DRAIN  = {24'd0, SX_HALF_DRAIN_TABLE[8*ENG_INDEX+:8]};
  localparam HALF        = READ_CYCLES + HALF_DRAIN;
  localparam HALF_LAST   = HALF - 1;
  localparam ST_HALF     = 2'd2;
  // Cycles from a read step to each valid stage of the correction pipeline
  localparam OFFER       = 19;
  // Queue sizes of the engine count, as sx_itr takes them
  localparam DEPTH       = {24'd0, SX_XQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  localparam PUSH_MAX    = {24'd0, SX_XQ_PUSH_TABLE[8*ENG_INDEX+:8]};
  localparam FQ_DEPTH    = {24'd0, SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]};
  localparam XQ_APPLY    = 6;
  localparam FQ_APPLY    = SX_FLIP_LAT + 2;
  // Least time left at an offer for which no slack check can refuse
  localparam SLACK_FREE  = FQ_APPLY + SX_FLIP_CYCLES * (FQ_DEPTH - 1);
  localparam TR_IDLE     = 2'd0;
  localparam TR_QUEUED   = 2'd1;
  localparam TR_DONE     = 2'd2;
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire              itr_set;
  wire [      31:0] itr_rd_req;
  wire [  32*9-1:0] itr_rd_row;
  wire [      31:0] itr_wb_req;
  wire [  32*9-1:0] itr_wb_row;
  wire [ 32*32-1:0] itr_wb_data;
  wire [      31:0] itr_xu_req;
  wire [  32*9-1:0] itr_xu_row;
  wire [ 32*32-1:0] itr_xu_delta;
  wire [    NF-1:0] itr_flip_valid;
  wire [       5:0] itr_flip_base;
  wire [ NF*11-1:0] itr_flip_word;
  wire [  NF*8-1:0] itr_flip_bit;
  wire [    NF-1:0] itr_flip_code;
  wire [       4:0] itr_drop_cnt;
  wire              itr_skip;
  wire              itr_scan_valid;
  wire [       9:0] itr_uncorr_h;
  wire [       9:0] itr_uncorr_s;
  wire              itr_decoded;
  wire              itr_flushed;

  sx_itr #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES),
      .ROWS       (ROWS)
  ) u_itr (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_sfs    (aln_rx_sfs),
      .ilv_sf_start  (ilv_sf_start),
      .ilv_sf_set    (ilv_sf_set),
      .dat_sf_base   (dat_sf_base),
      .aln_rx_sf_end (aln_rx_sf_end),
      .aln_rx_sf_ok  (aln_rx_sf_ok),
      .csr_rx_bypass (csr_rx_bypass),
      .syn_done      (syn_done),
      .syn_done_set  (syn_done_set),
      .itr_set       (itr_set),
      .itr_rd_req    (itr_rd_req),
      .itr_rd_row    (itr_rd_row),
      .syn_rd_data   (syn_rd_data),
      .itr_wb_req    (itr_wb_req),
      .itr_wb_row    (itr_wb_row),
      .itr_wb_data   (itr_wb_data),
      .itr_xu_req    (itr_xu_req),
      .itr_xu_row    (itr_xu_row),
      .itr_xu_delta  (itr_xu_delta),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_base (itr_flip_base),
      .itr_flip_word (itr_flip_word),
      .itr_flip_bit  (itr_flip_bit),
      .itr_flip_code (itr_flip_code),
      .dat_fq_level  (dat_fq_level),
      .itr_drop_cnt  (itr_drop_cnt),
      .itr_skip      (itr_skip),
      .itr_scan_valid(itr_scan_valid),
      .itr_uncorr_h  (itr_uncorr_h),
      .itr_uncorr_s  (itr_uncorr_s),
      .itr_decoded   (itr_decoded),
      .itr_flushed   (itr_flushed)
  );

  // ===========================================================================
  // Legal inputs
  // ===========================================================================

  // Flip queue levels lie in their range. The schedule inputs are free.
  always @* begin : p_legal
    integer queue;

    for (queue = 0; queue < 32; queue = queue + 1) begin
      assume (dat_fq_level[5*queue+:5] <= FQ_DEPTH);
    end
  end

`ifdef SX_ITR_FV_RUNNING
  // The bmc task keeps the sequencer in half-iterations from the first
  // cycle after reset, so a trace only has to choose the decoder results.
  always @* begin
    if (rst_n) begin
      assume (u_itr.u_sched.state_q == ST_HALF);
    end
  end

`endif
  // ===========================================================================
  // Offers at the admission output
  // ===========================================================================

  wire [      NF-1:0] adm_valid;
  wire [      NF-1:0] adm_refused;
  wire [    NF*4-1:0] adm_bank;
  wire [    NF*5-1:0] adm_rank;
  wire [NF*PAY_W-1:0] adm_pay;
  wire [    16*5-1:0] xq_count;
  wire [       1:0] sched_state;
  wire [       8:0] sched_step;
  wire [       8:0] sched_left;
  wire              sched_code;

  assign adm_valid   = u_itr.adm_valid;
  assign adm_refused = u_itr.u_adm.refuse_ad;
  assign adm_bank    = u_itr.adm_bank;
  assign adm_rank    = u_itr.adm_rank;
  assign adm_pay     = u_itr.adm_pay;
  assign xq_count    = u_itr.xq_count;
  assign sched_state = u_itr.u_sched.state_q;
  assign sched_step  = u_itr.u_sched.step_q;
  assign sched_code  = u_itr.u_sched.sched_code;

  // The sequencer keeps no time left, so it is taken from the step
  assign sched_left  = HALF[8:0] - sched_step;

  // Occupancy and time left that the admission stage saw
  logic [16*5-1:0] count_prev_q;
  logic [     8:0] left_prev_q;

  always @(posedge clk) begin
    count_prev_q <= rst_n ? xq_count : {16 * 5{1'b0}};
    left_prev_q  <= sched_left;
  end

  // ===========================================================================
  // Tracked correction
  // ===========================================================================

  // The tracked correction is the one offer whose cross row and delta are
  // the symbolic track_row and track_delta, held from reset. No other offer
  // carries that pair, so every cross update with it is the tracked one.
  logic [      8:0] track_row_q;
  logic [     31:0] track_delta_q;
  logic [   NF-1:0] offer_hit;
  logic             offer_any;
  logic             offer_admit;
  logic             offer_code;
  logic [      4:0] offer_rank;
  logic [1:0]       track_state_q;
  logic             track_admitted_q;
  logic             track_code_q;
  logic [      4:0] track_ahead_q;
  logic             track_due_q;
  logic [      3:0] track_bank;
  logic             track_pop;

  always @(posedge clk) begin
    track_row_q   <= track_row;
    track_delta_q <= track_delta;
  end

  assign track_bank = track_row[3:0];
  assign track_pop  = xq_count[5*track_bank+:5] != 5'd0;

  always @* begin : p_offer
    integer lane;

    offer_hit   = {NF{1'b0}};
    offer_admit = 1'b0;
    offer_code  = 1'b0;
    offer_rank  = 5'd0;
    for (lane = 0; lane < NF; lane = lane + 1) begin
      if ((adm_valid[lane] || adm_refused[lane]) &&
          adm_pay[PAY_W*lane+:XQ_W] == {track_row, track_delta}) begin
        offer_hit[lane] = 1'b1;
        offer_admit     = adm_valid[lane];
        offer_code      = adm_pay[PAY_W*lane+XQ_W];
        offer_rank      = adm_rank[5*lane+:5];
      end
    end
    offer_any = offer_hit != {NF{1'b0}};
  end

  always @* begin
    if (rst_n) begin
      assume (track_row == track_row_q);
      assume (track_delta == track_delta_q);
    end
    assume ((offer_hit & (offer_hit - 1'b1)) == {NF{1'b0}});
    if (track_state_q != TR_IDLE) begin
      assume (!offer_any);
    end
  end

  // Places ahead of the tracked entry, holes included, count down with pops
  always @(posedge clk) begin
    if (!rst_n) begin
      track_state_q    <= TR_IDLE;
      track_admitted_q <= 1'b0;
      track_code_q     <= 1'b0;
      track_ahead_q    <= 5'd0;
      track_due_q      <= 1'b0;
    end else begin
      track_due_q <= track_pop && track_state_q == TR_QUEUED && track_ahead_q == 5'd0;
      if (offer_any) begin
        track_state_q    <= offer_admit ? TR_QUEUED : TR_DONE;
        track_admitted_q <= offer_admit;
        track_code_q     <= offer_code;
        track_ahead_q    <= xq_count[5*track_bank+:5] - {4'd0, track_pop} + offer_rank;
      end else if (track_state_q == TR_QUEUED && track_pop) begin
        if (track_ahead_q == 5'd0) begin
          track_state_q <= TR_DONE;
        end else begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // FIFO contracts
  // ===========================================================================

  // The pushes of every bank must be legal for its FIFO, and each FIFO
  // keeps its count bounds and pops the tracked pair at its turn only.
  genvar xq_bank;

  generate
    for (xq_bank = 0; xq_bank < 16; xq_bank = xq_bank + 1) begin : g_xq_contract
      sx_itr_xq_contract #(
          .LANES    (NF),
          .WIDTH    (XQ_W),
          .DEPTH    (DEPTH),
          .PUSH_MAX (PUSH_MAX),
          .GUARANTEE(0)
      ) u_contract (
          .clk         (clk),
          .rst_n       (rst_n),
          .xq_push     (u_itr.g_xq[xq_bank].bank_push),
          .xq_push_rank(adm_rank),
          .xq_push_data(u_itr.xq_data),
          .xq_count    (xq_count[5*xq_bank+:5]),
          .xq_pop_valid(u_itr.xq_pop_valid[xq_bank]),
          .xq_pop_data (u_itr.xq_pop_data[XQ_W*xq_bank+:XQ_W]),
          .track       ({track_row, track_delta})
      );
    end
  endgenerate

`ifdef SX_ITR_FV_CROSS

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Lane of the syndrome store that takes the tracked cross update
  logic [4:0] track_lane;
  logic       track_update;
  logic       any_update;

  assign track_lane = {!track_code_q, track_bank};

  always @* begin : p_updates
    integer lane;

    any_update = 1'b0;
    for (lane = 0; lane < 32; lane = lane + 1) begin
      if (itr_xu_req[lane] && itr_xu_row[9*lane+:9] == track_row &&
          itr_xu_delta[32*lane+:32] == track_delta) begin
        any_update = 1'b1;
      end
    end
  end

  assign track_update = itr_xu_req[track_lane] && itr_xu_row[9*track_lane+:9] == track_row &&
      itr_xu_delta[32*track_lane+:32] == track_delta;

  always @* begin : p_properties
    if (rst_n) begin
      // An admitted correction reaches the crossing code exactly once, a
      // refused one never
      a_update_on_turn : assert (track_due_q == track_update);
      a_update_once : assert (!any_update || track_update);
      a_refused_silent : assert (!(track_state_q == TR_DONE && !track_admitted_q) || !any_update);

      // The update is readable before the half-iteration ends: the read-back
      // contract of sx_syn is three edges
      a_update_in_half :
      assert (!track_update ||
              (sched_state == ST_HALF && sched_code == track_code_q && sched_left >= 3));

      // The syndrome store takes no read or write-back on the lane of the
      // update in the same cycle
      a_update_apart : assert (!track_update || !(itr_rd_req[track_lane] || itr_wb_req[track_lane]));
    end
  end

`endif

  // Exactly the admitted lanes leave as flips, and no slack check can refuse
  // an offer. Both tasks hold these.
  always @* begin : p_flips
    if (rst_n) begin
      a_flip_admitted : assert (itr_flip_valid == adm_valid);
      a_slack_free : assert (u_itr.u_adm.valid_rk == {NF{1'b0}} || sched_left >= SLACK_FREE);
    end
  end

  // ===========================================================================
  // Own write-back
  // ===========================================================================

  // The decoder results are delayed here to the admission output, where the
  // write-back of each word must be the syndrome read for it plus the own
  // contribution of every admitted slot, and nothing for a word with no
  // admitted slot.
  localparam OWN_STAGES = 4;


  genvar engine_wb;
  genvar slot_wb;

  logic [DEC_ENGINES-1:0] wb_expect_q;
  logic [            4:0] wb_lane_q   [DEC_ENGINES];
  logic [            8:0] wb_row_q    [DEC_ENGINES];
  logic [           31:0] wb_data_q   [DEC_ENGINES];

  generate
    for (engine_wb = 0; engine_wb < DEC_ENGINES; engine_wb = engine_wb + 1) begin : g_own
      logic        stage_code [OWN_STAGES];
      logic [ 8:0] stage_row  [OWN_STAGES];
      logic [31:0] stage_syn  [OWN_STAGES];
      logic [95:0] stage_own  [OWN_STAGES];
      logic [ 2:0] stage_slots[OWN_STAGES];
      logic [ 2:0] admitted;
      logic [31:0] expect_data;

      // The slot stages start empty, so they are compared from reset on
      initial stage_slots[0] = 3'd0;
      initial stage_slots[1] = 3'd0;
      initial stage_slots[2] = 3'd0;
      initial stage_slots[3] = 3'd0;

      always @(posedge clk) begin : p_stages
        integer stage;
        integer slot;

        stage_code[0] <= u_itr.bdc_out_code[engine_wb];
        stage_row[0]  <= u_itr.bdc_out_tag[(9+32)*engine_wb+32+:9];
        stage_syn[0]  <= u_itr.bdc_out_tag[(9+32)*engine_wb+:32];
        stage_own[0]  <= u_itr.bdc_out_own[96*engine_wb+:96];
        for (slot = 0; slot < 3; slot = slot + 1) begin
          stage_slots[0][slot] <= u_itr.bdc_out_valid[engine_wb] &&
              !u_itr.bdc_out_fail[engine_wb] && u_itr.bdc_out_cnt[2*engine_wb+:2] > slot;
        end
        for (stage = 1; stage < OWN_STAGES; stage = stage + 1) begin
          stage_code[stage]  <= stage_code[stage-1];
          stage_row[stage]   <= stage_row[stage-1];
          stage_syn[stage]   <= stage_syn[stage-1];
          stage_own[stage]   <= stage_own[stage-1];
          stage_slots[stage] <= stage_slots[stage-1];
        end
      end

      assign admitted = adm_valid[3*engine_wb+:3];

      always @* begin : p_expect
        integer slot;

        expect_data = stage_syn[OWN_STAGES-1];
        for (slot = 0; slot < 3; slot = slot + 1) begin
          if (admitted[slot]) begin
            expect_data = expect_data ^ stage_own[OWN_STAGES-1][32*slot+:32];
          end
        end
      end

      always @(posedge clk) begin
        wb_expect_q[engine_wb] <= rst_n && admitted != 3'd0;
        wb_lane_q[engine_wb]   <= {stage_code[OWN_STAGES-1], stage_row[OWN_STAGES-1][3:0]};
        wb_row_q[engine_wb]    <= stage_row[OWN_STAGES-1];
        wb_data_q[engine_wb]   <= expect_data;
      end

      // The slot stages follow the map and admission valid bits, and the
      // delayed word is the one the unit carries beside them
      for (slot_wb = 0; slot_wb < 3; slot_wb = slot_wb + 1) begin : g_slot
        always @* begin
          if (rst_n) begin
            a_slot_m1 :
            assert (u_itr.g_engine[engine_wb].g_slot[slot_wb].u_map.valid_m1 ==
                    stage_slots[0][slot_wb]);
          end
          if (rst_n) begin
            a_slot_m2 :
            assert (u_itr.g_engine[engine_wb].g_slot[slot_wb].u_map.valid_m2 ==
                    stage_slots[1][slot_wb]);
          end
          if (rst_n) begin
            a_slot_rank : assert (u_itr.u_adm.valid_rk[3*engine_wb+slot_wb] == stage_slots[2][slot_wb]);
          end
          if (rst_n) begin
            a_slot_offer :
            assert ((adm_valid[3*engine_wb+slot_wb] || adm_refused[3*engine_wb+slot_wb]) ==
                    stage_slots[3][slot_wb]);
          end
        end
      end

      always @* begin : p_own_rows
        integer stage;

        if (rst_n) begin
          for (stage = 0; stage < OWN_STAGES; stage = stage + 1) begin
            if (stage_slots[stage] != 3'd0) begin
              assert (stage_row[stage] == g_own[0].stage_row[stage] + engine_wb);
              assert (stage_code[stage] == sched_code);
            end
          end
          if (wb_expect_q[engine_wb]) begin
            a_expect_half : assert (wb_lane_q[engine_wb][4] == sched_code && sched_state == ST_HALF &&
                                    sched_step != 0);
          end
        end
      end

      always @* begin
        if (rst_n) begin
          if (stage_slots[3] != 3'd0) begin
            a_own_word :
            assert (u_itr.own_pipe_q[OWN_STAGES-1][139*engine_wb+:139] ==
                    {1'b1, stage_code[3], stage_row[3], stage_syn[3], stage_own[3]});
          end
          if (stage_slots[2] != 3'd0) begin
            a_own_word_2 :
            assert (u_itr.own_pipe_q[2][139*engine_wb+:139] ==
                    {1'b1, stage_code[2], stage_row[2], stage_syn[2], stage_own[2]});
          end
          if (stage_slots[1] != 3'd0) begin
            a_own_word_1 :
            assert (u_itr.own_pipe_q[1][139*engine_wb+:139] ==
                    {1'b1, stage_code[1], stage_row[1], stage_syn[1], stage_own[1]});
          end
          if (stage_slots[0] != 3'd0) begin
            a_own_word_0 :
            assert (u_itr.own_pipe_q[0][139*engine_wb+:139] ==
                    {1'b1, stage_code[0], stage_row[0], stage_syn[0], stage_own[0]});
          end
        end
      end
    end
  endgenerate

  // Reads and write-backs in a half-iteration are of its own code, and
  // write-backs never leave it. Every row lies in the bank of its lane.
  always @* begin : p_syn_ports
    integer lane;

    if (rst_n) begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        if (itr_wb_req[lane]) begin
          assert (sched_state == ST_HALF && sched_step != 0 && lane[4] == sched_code);
          assert (itr_wb_row[9*lane+:4] == lane[3:0]);
        end
        if (itr_rd_req[lane]) begin
          assert (itr_rd_row[9*lane+:4] == lane[3:0]);
          if (sched_state == ST_HALF && sched_step != 0) begin
            assert (lane[4] == sched_code);
          end
        end
      end
    end
  end

`ifdef SX_ITR_FV_OWN
  // Each write-back holds every admitted own contribution of its word once
  always @* begin : p_write_back
    integer lane;
    integer engine_index;
    logic   expected;

    if (rst_n) begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        expected = 1'b0;
        for (engine_index = 0; engine_index < DEC_ENGINES; engine_index = engine_index + 1) begin
          if (wb_expect_q[engine_index] && wb_lane_q[engine_index] == lane) begin
            expected = 1'b1;
            assert (itr_wb_row[9*lane+:9] == wb_row_q[engine_index] &&
                    itr_wb_data[32*lane+:32] == wb_data_q[engine_index]);
          end
        end
        assert (itr_wb_req[lane] == expected);
      end
    end
  end

`endif

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // Step counter stays inside the half-iteration
  always @* begin
    if (rst_n && sched_state == ST_HALF) begin
      a_left_step : assert (sched_step <= HALF_LAST);
    end
    if (rst_n && sched_state == ST_HALF && sched_step != 0) begin
      a_update_code : assert (u_itr.xu_code_q == !sched_code);
      a_left_prev : assert (left_prev_q == sched_left + 1);
    end
  end

  // Every valid stage of the correction pipeline holds a row read in this
  // half-iteration, at its fixed distance from the read step
  function automatic logic in_window(input integer distance);
    in_window = sched_state == ST_HALF && sched_step >= distance &&
        sched_step <= READ_STEPS - 1 + distance;
  endfunction

  genvar stage;
  genvar engine;
  genvar slot;

  generate
    for (stage = 0; stage <= SX_SYN_RD_LAT; stage = stage + 1) begin : g_meta
      always @* begin
        if (rst_n) begin
          a_meta_window : assert (!u_itr.meta_half_r[stage] || in_window(stage + 1));
          a_meta_code : assert (!u_itr.meta_half_r[stage] || u_itr.meta_code_r[stage] == sched_code);
        end
      end
    end
    for (engine = 0; engine < DEC_ENGINES; engine = engine + 1) begin : g_engine
      always @* begin
        if (rst_n) begin
          a_input_window :
          assert (!u_itr.bdc_in_valid_b[engine] || in_window(SX_SYN_RD_LAT + 2));
          a_input_code : assert (!u_itr.bdc_in_valid_b[engine] || u_itr.bdc_in_code_b == sched_code);
          a_input_row :
          assert (!u_itr.bdc_in_valid_b[engine] ||
                  u_itr.bdc_in_row_b[9*engine+:9] == u_itr.bdc_in_row_b[8:0] + engine);
        end
      end
      for (stage = 0; stage < SX_BDC_LAT; stage = stage + 1) begin : g_bdc
        always @* begin
          if (rst_n) begin
            a_engine_window :
            assert (!u_itr.g_engine[engine].u_bdc.valid_q[stage] ||
                    in_window(SX_SYN_RD_LAT + 3 + stage));
            a_engine_code :
            assert (!u_itr.g_engine[engine].u_bdc.valid_q[stage] ||
                    u_itr.g_engine[engine].u_bdc.code_q[stage] == sched_code);
            a_engine_row :
            assert (!u_itr.g_engine[engine].u_bdc.valid_q[stage] ||
                    u_itr.g_engine[engine].u_bdc.tag_q[stage][40:32] ==
                    u_itr.g_engine[0].u_bdc.tag_q[stage][40:32] + engine);
          end
        end
      end
      for (slot = 0; slot < 3; slot = slot + 1) begin : g_slot
        always @* begin
          if (rst_n) begin
            a_map1_window :
            assert (!u_itr.g_engine[engine].g_slot[slot].u_map.valid_m1 || in_window(OFFER - 2));
            a_map2_window :
            assert (!u_itr.g_engine[engine].g_slot[slot].u_map.valid_m2 || in_window(OFFER - 1));
            a_rank_window : assert (!u_itr.u_adm.valid_rk[3*engine+slot] || in_window(OFFER));
            a_offer_window :
            assert (!(adm_valid[3*engine+slot] || adm_refused[3*engine+slot]) ||
                    in_window(OFFER + 1));
            a_map1_code :
            assert (!u_itr.g_engine[engine].g_slot[slot].u_map.valid_m1 ||
                    u_itr.g_engine[engine].g_slot[slot].u_map.code_m1 == sched_code);
            a_map2_code :
            assert (!u_itr.g_engine[engine].g_slot[slot].u_map.valid_m2 ||
                    u_itr.g_engine[engine].g_slot[slot].u_map.code_m2 == sched_code);
            a_rank_code :
            assert (!u_itr.u_adm.valid_rk[3*engine+slot] ||
                    u_itr.u_adm.pay_rk[PAY_W*(3*engine+slot)+XQ_W] == sched_code);
            a_offer_code :
            assert (!(adm_valid[3*engine+slot] || adm_refused[3*engine+slot]) ||
                    adm_pay[PAY_W*(3*engine+slot)+XQ_W] == sched_code);
          end
        end
      end
    end
  endgenerate

  // Reserve of each decision and slots taken by the pushes of each bank in
  // the cycle before
  logic [NF*5-1:0] reserve_ad_q;
  logic [16*5-1:0] slots;
  logic [16*5-1:0] slots_prev_q;

  always @* begin : p_slots
    integer lane;

    slots = {16 * 5{1'b0}};
    for (lane = 0; lane < NF; lane = lane + 1) begin
      if (adm_valid[lane] && adm_rank[5*lane+:5] >= slots[5*adm_bank[4*lane+:4]+:5]) begin
        slots[5*adm_bank[4*lane+:4]+:5] = adm_rank[5*lane+:5] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    reserve_ad_q <= u_itr.u_adm.bank_prev_rk;
    slots_prev_q <= rst_n ? slots : {16 * 5{1'b0}};
  end

  // The rank stage holds the ranks of its requests and, as reserve, the
  // requests at the admission output with the same bank. Every admitted
  // lane passed the rule against the occupancy and time left of the cycle
  // before, and fits behind the slots that the pushes of that cycle took.
  always @* begin : p_admission
    integer lane;
    integer other;
    integer rank;
    integer reserve;

    if (rst_n) begin
      for (lane = 0; lane < NF; lane = lane + 1) begin
        rank    = 0;
        reserve = 0;
        for (other = 0; other < lane; other = other + 1) begin
          if (u_itr.u_adm.valid_rk[other] &&
              u_itr.u_adm.bank_rk[4*other+:4] == u_itr.u_adm.bank_rk[4*lane+:4]) begin
            rank = rank + 1;
          end
        end
        for (other = 0; other < NF; other = other + 1) begin
          if ((adm_valid[other] || adm_refused[other]) &&
              adm_bank[4*other+:4] == u_itr.u_adm.bank_rk[4*lane+:4]) begin
            reserve = reserve + 1;
          end
        end
        if (u_itr.u_adm.valid_rk[lane]) begin
          assert (u_itr.u_adm.bank_rank_rk[5*lane+:5] == rank);
          assert (u_itr.u_adm.bank_prev_rk[5*lane+:5] == reserve);
        end
        assert (u_itr.u_adm.bank_rk[4*lane+:4] == u_itr.u_adm.pay_rk[PAY_W*lane+SX_SYN_W+:4]);

        rank = 0;
        for (other = 0; other < lane; other = other + 1) begin
          if ((adm_valid[other] || adm_refused[other]) &&
              adm_bank[4*other+:4] == adm_bank[4*lane+:4]) begin
            rank = rank + 1;
          end
        end
        if (adm_valid[lane] || adm_refused[lane]) begin
          assert (adm_rank[5*lane+:5] == rank);
        end
        if (adm_valid[lane]) begin
          assert (adm_rank[5*lane+:5] < PUSH_MAX &&
                  count_prev_q[5*adm_bank[4*lane+:4]+:5] + reserve_ad_q[5*lane+:5] +
                  adm_rank[5*lane+:5] < DEPTH &&
                  count_prev_q[5*adm_bank[4*lane+:4]+:5] + reserve_ad_q[5*lane+:5] +
                  adm_rank[5*lane+:5] + XQ_APPLY <= left_prev_q);
          assert (slots_prev_q[5*adm_bank[4*lane+:4]+:5] <= reserve_ad_q[5*lane+:5]);
          assert (adm_bank[4*lane+:4] == adm_pay[PAY_W*lane+SX_SYN_W+:4]);
          for (other = 0; other < lane; other = other + 1) begin
            if (adm_valid[other] && adm_bank[4*other+:4] == adm_bank[4*lane+:4]) begin
              assert (adm_rank[5*other+:5] < adm_rank[5*lane+:5]);
            end
          end
        end
      end
    end
  end

  // Each bank FIFO is cut to its contract, proved on sx_itr_xq. The
  // contract of the tracked bank follows the tracked pair, and every other
  // bank never takes it.
  genvar bank;

  generate
    for (bank = 0; bank < 16; bank = bank + 1) begin : g_bank
      always @* begin
        if (rst_n) begin
          a_slots_link : assert (g_xq_contract[bank].u_contract.slots_prev_q ==
                                 slots_prev_q[5*bank+:5]);
          if (bank == track_bank) begin
            a_track_link :
            assert (g_xq_contract[bank].u_contract.state_q ==
                    (track_state_q == TR_QUEUED ? 2'd1 :
                     track_state_q == TR_DONE && track_admitted_q ? 2'd2 : 2'd0) &&
                    (track_state_q != TR_QUEUED ||
                     track_ahead_q == g_xq_contract[bank].u_contract.ahead_q) &&
                    track_due_q == g_xq_contract[bank].u_contract.due_q);
          end else begin
            a_track_other : assert (g_xq_contract[bank].u_contract.state_q == 2'd0 &&
                                    !g_xq_contract[bank].u_contract.due_q);
          end
        end
      end
    end
  endgenerate

  // The tracked entry stays in its half-iteration with time to spare
  always @* begin
    if (rst_n) begin
      a_track_state : assert (track_state_q != 2'd3);
      if (track_state_q == TR_QUEUED) begin
        a_track_queued : assert (track_admitted_q && track_ahead_q < xq_count[5*track_bank+:5]);
        a_track_half :
        assert (sched_state == ST_HALF && sched_code == track_code_q &&
                sched_left >= track_ahead_q + 5 && sched_step > OFFER);
      end
      if (track_due_q) begin
        a_track_due :
        assert (track_state_q == TR_DONE && track_admitted_q && sched_state == ST_HALF &&
                sched_code == track_code_q && sched_left >= 4 && sched_step > OFFER);
      end
    end
  end

`ifdef SX_ITR_FV_CROSS

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      c_update_behind : cover (track_update && track_ahead_q == 5'd0 && count_prev_q != 0);
      c_refused : cover (offer_any && !offer_admit);
    end
  end

`endif

endmodule
