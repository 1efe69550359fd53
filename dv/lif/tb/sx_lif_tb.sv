// =============================================================================
// sx_lif_tb.sv : sx_lif_top lane, deskew and transmit tests
// =============================================================================
`timescale 1ps / 1fs

module sx_lif_tb;

  import sx_tb_pkg::*;
  import sx_lif_model_pkg::*;
  import sx_lif_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  logic [  3:0] rx_lane_clk;
  logic [  3:0] rx_lane_rst_n;
  logic [255:0] rx_lane_data;
  logic [255:0] rx_data;
  logic         rx_valid;
  logic         rx_sof;
  logic [255:0] tx_data;
  logic         tx_valid;
  logic         tx_req;
  logic         tx_lane_clk;
  logic         tx_lane_rst_n;
  logic [255:0] tx_lane_data;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  sx_lif_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_lane_clk  (rx_lane_clk),
      .rx_lane_rst_n(rx_lane_rst_n),
      .rx_lane_data (rx_lane_data),
      .rx_data      (rx_data),
      .rx_valid     (rx_valid),
      .rx_sof       (rx_sof),
      .tx_data      (tx_data),
      .tx_valid     (tx_valid),
      .tx_req       (tx_req),
      .tx_lane_clk  (tx_lane_clk),
      .tx_lane_rst_n(tx_lane_rst_n),
      .tx_lane_data (tx_lane_data),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  // ---------------------------------------------------------------------------
  // Bench
  // ---------------------------------------------------------------------------
  sx_tally      tally;
  sx_rng        rng;
  lif_apb       apb;
  lif_rx_check  rxc;
  lif_tx_check  txc;

  string           test_name;
  longint unsigned seed;
  int              test_lane;
  int              perm_index;
  longint          cycle;
  longint          watchdog;

  `include "sx_lif_tb_clocks.svh"

  // ---------------------------------------------------------------------------
  // Core side state
  // ---------------------------------------------------------------------------
  bit        [1:0] sync;
  bit              active;
  real             core_end;
  bit        [1:0] ctrl_q;
  bit              apb_allowed;
  bit              first_access;
  bit              src_on;
  int              src_pause;
  int              src_extra;
  int              src_skip_req;
  longint          src_extra_words;
  longint          words_taken;
  longint          tx_reqs;
  longint          req_skew_min;
  longint          req_skew_max;
  bit              req_skew_on;
  longint          req_skew_from;
  bit              tx_rst_arm;
  longint          tx_total_at_reset;
  bit        [31:0] status_log [$];
  longint          status_cycle [$];
  int              poll_period;
  longint          next_poll;
  longint          pready_in_reset;
  longint          req_in_reset;
  longint          req_in_txreset;
  longint          first_active_cycle;
  bit              core_reset_now;
  bit              first_reset_done;
  int              errors_in_first_reset;
  real             clk_first;

  // Lane and transmit lane resets at a chosen phase
  int              rise_watch;
  bit              rise_seen_low;
  longint          rise_edge;
  bit              tx_quiet_arm;
  bit              tx_quiet;
  bit              tx_wait_request;
  longint          tx_first_request;

  // Expectations at the end
  bit        [31:0] exp_status;
  bit        [31:0] status_care;
  bit        [31:0] exp_alarm;
  bit        [31:0] alarm_care;
  longint          exp_count      [LIF_CNT_COUNT];
  int              exp_mode       [LIF_CNT_COUNT];
  bit              check_map;
  bit              check_skew;
  int              map            [4];
  int              skew           [4];
  int              offset         [4];

  // Measurements
  real             align_frames   [string];
  real             align_bound    [string];
  string           align_order    [$];

  // ---------------------------------------------------------------------------
  // One core clock edge
  // ---------------------------------------------------------------------------
  function automatic void tick();
    bit [1:0]   sync_next;
    bit         next_valid;
    bit [255:0] next_data;
    bit [1:0]   ctrl_edge;
    lif_apb_op  op;
    bit         sel;
    bit         enable;
    bit         wr;
    bit  [11:0] addr;
    bit  [31:0] wdata;

    cycle     = cycle + 1;
    if (cycle == 1) clk_first = $realtime;
    active    = rst_n && sync[1];
    sync_next = rst_n ? {sync[0], 1'b1} : 2'b00;
    if (active && core_end == 0.0) core_end = $realtime;
    if (active && !first_reset_done) begin
      first_reset_done    = 1'b1;
      errors_in_first_reset = sx_tb_assert_errors();
    end
    ctrl_edge = ctrl_q;

    // Quiet while in reset. On the netlist, where no power-up module is
    // bound, the first clk edge still samples tx_req before its reset.
    if (!active) begin
      if (psel && penable && pready) pready_in_reset++;
      if (tx_req && (powerup_bound || cycle > 1)) req_in_reset++;
    end

    // Transmit words taken at this edge
    if (active && tx_valid && tx_lane_rst_n) begin
      lif_m_tx_push(tx_data, int'(ctrl_edge[0]));
      words_taken++;
    end
    reset_watch();
    if (active && tx_req) tx_reqs++;
    if (active && req_skew_on && cycle > req_skew_from) begin
      if (tx_lane_cycles - tx_reqs < req_skew_min) req_skew_min = tx_lane_cycles - tx_reqs;
      if (tx_lane_cycles - tx_reqs > req_skew_max) req_skew_max = tx_lane_cycles - tx_reqs;
    end

    // Receive output
    if (active) rxc.sample(cycle, $realtime, rx_valid, rx_data, rx_sof, ctrl_edge[1]);

    // APB
    op = apb.sample(cycle, active && pready, prdata, pslverr);
    if (op != null) begin
      if (op.write && op.addr == A_CTRL) begin
        if (op.wdata[1] != ctrl_q[1]) begin
          rxc.descr_change(cycle + 64, ctrl_q[1]);
          lif_l_mask(int'(op.wdata[1]));
          for (int lane = 0; lane < 4; lane++) lif_l_restart(lane);
        end
        ctrl_q = op.wdata[1:0];
      end
      if (!op.write && op.addr == A_STATUS && op.tag == "") begin
        status_log.push_back(op.rdata);
        status_cycle.push_back(cycle);
      end
    end
    if (rise_watch >= 0 && rise_seen_low && (rise_watch < 4 ? rx_lane_rst_n[rise_watch] : tx_lane_rst_n)) begin
      void'(apb.read(A_STATUS, "after_rise"));
      rise_edge  = cycle;
      rise_watch = -1;
    end
    if (rise_watch >= 0 && !(rise_watch < 4 ? rx_lane_rst_n[rise_watch] : tx_lane_rst_n)) rise_seen_low = 1'b1;
    if (poll_period > 0 && active && cycle >= next_poll && apb.idle()) begin
      void'(apb.read(A_STATUS));
      next_poll = cycle + poll_period;
    end
    apb.drive(apb_allowed && rst_n && sync_next[1], sel, enable, wr, addr, wdata);

    // Transmit lane reset placed after an edge without a request, so that no
    // word is in flight when it starts
    if (tx_rst_arm && active && !tx_req) begin
      tx_rst_req        = 1'b1;
      tx_rst_drive      = 1'b0;
      tx_rst_arm        = 1'b0;
      tx_total_at_reset = lif_m_tx_total();
    end

    // Core reset in traffic, taken after the words of this edge
    if (core_reset_now) begin
      core_reset_now = 1'b0;
      rst_n          = 1'b0;
      rxc.restart();
      rxc.allowed_losses = 0;
      lif_m_tx_reset();
      txc.synced  = 1'b0;
      txc.in_gap  = 1'b0;
      ctrl_q      = LIF_CTRL_RESET[1:0];
      core_end    = 0.0;
      req_skew_on = 1'b0;
      sync_next   = 2'b00;
    end

    // Source: one word per request, with pauses and extra words on demand
    next_valid = src_on && active && tx_req;
    if (next_valid && src_skip_req > 0) begin
      next_valid = 1'b0;
      src_skip_req--;
    end
    if (src_pause > 0) begin
      next_valid = 1'b0;
      src_pause--;
    end
    if (src_extra > 0) begin
      if (!next_valid) src_extra_words++;
      next_valid = 1'b1;
      src_extra--;
    end
    if (tx_rst_req || !tx_lane_rst_n) next_valid = 1'b0;

    // Quiet source for a transmit lane reset, from the end of a word pair
    // until it answers the first request after the reset
    if (tx_quiet_arm && lif_m_tx_word() % 2 == 1) begin
      tx_quiet      = 1'b1;
      tx_quiet_arm  = 1'b0;
    end
    if (tx_quiet) next_valid = 1'b0;
    next_data = '0;
    if (next_valid) lif_m_src_word(0, next_data);

    tx_valid <= next_valid;
    tx_data  <= next_data;
    psel     <= sel;
    penable  <= enable;
    pwrite   <= wr;
    paddr    <= addr;
    pwdata   <= wdata;
    sync      = sync_next;
  endfunction

  always @(posedge clk) begin
    tick();
    if (cycle > watchdog) begin
      tally.check("cycle watchdog", 1'b0, $sformatf("%0d cycles", watchdog));
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_frames(real frames);
    wait_cycles(longint'(frames * FRAME_TIME / CORE_PERIOD));
  endtask

  task automatic wait_apb();
    while (!apb.idle()) @(posedge clk);
    wait_cycles(2);
  endtask

  function automatic real last_reset_end();
    real latest;
    latest = core_end;
    for (int lane = 0; lane < 4; lane++) if (rx_side_end[lane] > latest) latest = rx_side_end[lane];
    return latest;
  endfunction

  // Wait for the next start of aligned data and record its time from t0
  task automatic wait_data(string label, real t0, real bound_frames, real limit_frames);
    longint count_before;
    longint deadline;
    real    frames;
    count_before   = rxc.starts;
    if (t0 < 0.0) wait_cycles(8);
    deadline = cycle + longint'(limit_frames * FRAME_TIME / CORE_PERIOD);
    while (rxc.starts == count_before && cycle < deadline) @(posedge clk);
    if (rxc.starts == count_before) begin
      tally.check({label, " within the bound"}, 1'b0,
                  $sformatf("no aligned data %0.1f frames after the start", limit_frames));
      align_frames[label] = -1.0;
    end else begin
      if (t0 < 0.0) t0 = last_reset_end();
      frames = (rxc.start_time[rxc.start_time.size() - 1] - t0) / FRAME_TIME;
      align_frames[label] = frames;
      if (bound_frames > 0.0)
        tally.check({label, " within the bound"}, frames <= bound_frames,
                    $sformatf("%0.2f frames, bound %0.0f", frames, bound_frames));
    end
    align_bound[label] = bound_frames;
    align_order.push_back(label);
  endtask

  // Core reset and release, lane clocks already running
  task automatic start_run();
    lif_c_config(tx_feeds_rx ? 0 : 1, 4);
    for (int lane = 0; lane < 4; lane++) lif_c_lane(lane, map[lane], skew[lane], offset[lane]);
    $display("lanes: logical %0d %0d %0d %0d, skew %0d %0d %0d %0d words, offset %0d %0d %0d %0d bits",
             map[0], map[1], map[2], map[3], skew[0], skew[1], skew[2], skew[3], offset[0],
             offset[1], offset[2], offset[3]);
    rst_n     = 1'b1;
    #100;
    rst_n     = 1'b0;
    clocks_go = 1'b1;
    wait_cycles(10);
    rst_n <= 1'b1;
    while (!active) @(posedge clk);
    req_skew_on = 1'b1;
    req_skew_from = cycle + 2000;
  endtask

  function automatic void expect_clean();
    exp_status  = 32'hFFF;
    status_care = 32'hFFF;
    exp_alarm   = '0;
    alarm_care  = 32'h7F_FFFF;
    foreach (exp_count[index]) begin
      exp_count[index] = 0;
      exp_mode[index]  = EXP_EXACT;
    end
    check_map  = 1'b1;
    check_skew = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Final register checks and report
  // ---------------------------------------------------------------------------
  task automatic final_checks();
    bit [31:0] value;
    longint    dut_count;
    bit        ok;
    longint    latest;
    int        expected_skew;

    src_on      = 1'b1;
    poll_period = 0;
    wait_apb();
    void'(apb.read(A_ID, "id"));
    void'(apb.read(A_CTRL, "ctrl"));
    void'(apb.read(A_STATUS, "status"));
    void'(apb.read(A_LANE_MAP, "map"));
    void'(apb.read(A_SKEW, "skew"));
    void'(apb.read(A_ALARM, "alarm"));
    for (int index = 0; index < LIF_CNT_COUNT; index++) void'(apb.read(counter_addr(index), counter_label(index)));
    void'(apb.read(A_UNMAPPED, "unmapped"));
    wait_apb();

    tally.check("ID register", apb.by_tag["id"].rdata == LIF_ID_VALUE, $sformatf("0x%h", apb.by_tag["id"].rdata));
    tally.check("CTRL register", apb.by_tag["ctrl"].rdata == {30'd0, ctrl_q},
                $sformatf("0x%h expected 0x%h", apb.by_tag["ctrl"].rdata, ctrl_q));
    tally.check("unmapped address error", apb.by_tag["unmapped"].slverr && apb.by_tag["unmapped"].rdata == 0,
                $sformatf("pslverr %0d prdata 0x%h", apb.by_tag["unmapped"].slverr, apb.by_tag["unmapped"].rdata));
    value = apb.by_tag["status"].rdata;
    tally.check("STATUS", (value & status_care) == (exp_status & status_care) && value[31:12] == 0,
                $sformatf("0x%h expected 0x%h under mask 0x%h", value, exp_status, status_care));
    value = apb.by_tag["alarm"].rdata;
    tally.check("ALARM", (value & alarm_care) == (exp_alarm & alarm_care) && value[31:23] == 0,
                $sformatf("0x%h expected 0x%h under mask 0x%h", value, exp_alarm, alarm_care));
    if (check_map) begin
      value = 0;
      for (int lane = 0; lane < 4; lane++) value[2*lane+:2] = 2'(map[lane]);
      tally.check("LANE_MAP", apb.by_tag["map"].rdata == value,
                  $sformatf("0x%h expected 0x%h", apb.by_tag["map"].rdata, value));
    end
    if (check_skew) begin
      // The latest lane holds the fewest words, the FIFO crossings add up
      // to two words either way
      latest = 0;
      for (int lane = 0; lane < 4; lane++) if (lif_c_delay(lane) > latest) latest = lif_c_delay(lane);
      for (int lane = 0; lane < 4; lane++) begin
        expected_skew = int'((latest - lif_c_delay(lane)) / 64);
        value = 32'(apb.by_tag["skew"].rdata[8*lane+:7]);
        tally.check("SKEW within two words of the channel", int'(value) >= expected_skew - 2 &&
                    int'(value) <= expected_skew + 2 && apb.by_tag["skew"].rdata[8*lane+7] == 1'b0,
                    $sformatf("lane %0d: %0d, channel %0d", lane, value, expected_skew));
        $display("SKEW lane %0d: %0d words, channel skew %0d words", lane, value, expected_skew);
      end
    end
    for (int index = 0; index < LIF_CNT_COUNT; index++) begin
      dut_count = longint'(apb.by_tag[counter_label(index)].rdata);
      case (exp_mode[index])
        EXP_EXACT:    ok = dut_count == exp_count[index];
        EXP_AT_LEAST: ok = dut_count >= exp_count[index];
        default:      ok = 1'b1;
      endcase
      tally.check({"counter ", counter_label(index)}, ok,
                  $sformatf("%0d expected %s%0d", dut_count,
                            exp_mode[index] == EXP_AT_LEAST ? "at least " : "", exp_count[index]));
      $display("%-18s %10d expected %s", counter_label(index), dut_count,
               exp_mode[index] == EXP_ANY ? "any" : $sformatf("%s%0d",
               exp_mode[index] == EXP_AT_LEAST ? "at least " : "", exp_count[index]));
    end
    $display("STATUS 0x%h ALARM 0x%h LANE_MAP 0x%h SKEW 0x%h", apb.by_tag["status"].rdata,
             apb.by_tag["alarm"].rdata, apb.by_tag["map"].rdata, apb.by_tag["skew"].rdata);

    tally.check("pready low in core reset", pready_in_reset == 0, $sformatf("%0d edges", pready_in_reset));
    tally.check("tx_req low in core reset", req_in_reset == 0, $sformatf("%0d edges", req_in_reset));
    tally.check("channel never ran dry", lif_c_underrun() == 0, "");
    tally.check("tx_req count follows the transmit lane cycles", req_skew_max >= req_skew_min &&
                req_skew_max - req_skew_min <= SX_LIF_TX_JITTER,
                $sformatf("lane cycles less requests %0d to %0d", req_skew_min, req_skew_max));
    tally.check("rx words compared", rxc.compared > 0, $sformatf("%0d", rxc.compared));
    tally.check("tx lane words compared", txc.data_matched > 0, $sformatf("%0d", txc.data_matched));
  endtask

  task automatic report();
    foreach (align_order[index])
      $display("measure %-28s %8.2f frames (%0.2f us), bound %s", align_order[index],
               align_frames[align_order[index]], align_frames[align_order[index]] * FRAME_TIME / 1.0e6,
               align_bound[align_order[index]] > 0.0 ? $sformatf("%0.0f frames", align_bound[align_order[index]]) : "none");
    if (rxc.latency_words > 0) begin
      $display("measure receive latency            %0.1f to %0.1f clk cycles from the latest lane over %0d words, bound %0d",
               rxc.latency_min, rxc.latency_max, rxc.latency_words, SX_LIF_RX_LAT_MAX);
      $display("measure latency from own lanes     at most %0.1f clk cycles", rxc.literal_max);
      tally.check("receive latency within the bound", rxc.latency_max <= real'(SX_LIF_RX_LAT_MAX),
                  $sformatf("%0.1f cycles", rxc.latency_max));
    end
    $display("rx: %0d data words, %0d compared, %0d not compared after a disturbance, %0d fill words, %0d losses",
             rxc.data_words, rxc.compared, rxc.skipped, rxc.fill_words, rxc.losses);
    $display("tx: %0d lane cycles, %0d entries matched, %0d data, %0d gap cycles in %0d runs, %0d entries skipped, level %0d to %0d",
             txc.cycles, txc.matched, txc.data_matched, txc.gaps, txc.gap_runs, txc.skipped_entries,
             txc.level_min, txc.level_max);
    $display("tx_req: %0d requests, lane cycles less requests %0d to %0d, %0d words taken, %0d extra words sent",
             tx_reqs, req_skew_min, req_skew_max, words_taken, src_extra_words);
    $display("channel bit errors %0d", lif_c_bit_errors());
  endtask

  task automatic finish_test();
    report();
    $display("bound assertion failures: %0d before the end of the first reset, %0d after it",
             errors_in_first_reset, sx_tb_assert_errors() - errors_in_first_reset);
    tally.check("bound assertions after the first reset", sx_tb_assert_errors() == errors_in_first_reset,
                $sformatf("%0d failures", sx_tb_assert_errors() - errors_in_first_reset));
    tally.finish();
  endtask

  `include "sx_lif_tb_tests.svh"

endmodule
