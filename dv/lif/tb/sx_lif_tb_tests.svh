// =============================================================================
// sx_lif_tb_tests.svh : sx_lif_top test sequences
// =============================================================================

// ---------------------------------------------------------------------------
// Settings
// ---------------------------------------------------------------------------
function automatic longint unsigned named_seed(string name);
  case (name)
    "perm":      return 64'h4C49_0001_0000 + 64'(perm_index);
    "skew":      return 64'h4C49_0002_0000 + 64'(test_lane);
    "skewearly": return 64'h4C49_0003_0000 + 64'(test_lane);
    "skewzero":  return 64'h4C49_0004_0000;
    "slip":      return 64'h4C49_0005_0000 + 64'(test_lane);
    "ber":       return 64'h4C49_0006_0000;
    "stop":      return 64'h4C49_0007_0000 + 64'(test_lane);
    "dup":       return 64'h4C49_0008_0000;
    "skewover":  return 64'h4C49_0009_0000;
    "scroff":    return 64'h4C49_000A_0000;
    "scrchange": return 64'h4C49_000B_0000;
    "txunder":   return 64'h4C49_000C_0000;
    "txover":    return 64'h4C49_000D_0000;
    "rstcore":   return 64'h4C49_000E_0000;
    "rstlane":   return 64'h4C49_000F_0000 + 64'(test_lane);
    "rsttx":     return 64'h4C49_0010_0000;
    "fasemul":   return 64'h4C49_0011_0000;
    "txlock":    return 64'h4C49_0013_0000;
    "loop":      return 64'h4C49_0012_0000;
    default:     return 64'h4C49_00FF_0000;
  endcase
endfunction

function automatic void configure();
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "perm";
  if (!$value$plusargs("LANE=%d", test_lane)) test_lane = 0;
  if (!$value$plusargs("PERM=%d", perm_index)) perm_index = 0;
  if (!$value$plusargs("SEED=%d", seed)) seed = named_seed(test_name);
  if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 200000;
  $display("test %s lane %0d permutation %0d seed 0x%0h", test_name, test_lane, perm_index, seed);
endfunction

// Scrambler of the model against the decoder bench's own
function automatic void check_scrambler();
  sx_scrambler reference;
  bit [255:0]  mask;
  int          differ;
  reference = new();
  differ    = 0;
  for (int word = 0; word < SX_LIF_FRAME_WORDS; word++) begin
    lif_m_scr_word(word, mask);
    if (mask != reference.sequence_word[word]) differ++;
  end
  tally.check("model scrambler equals the decoder bench scrambler", differ == 0,
              $sformatf("%0d words differ", differ));
endfunction

function automatic int physical_of(int logical);
  for (int lane = 0; lane < 4; lane++) if (map[lane] == logical) return lane;
  return -1;
endfunction

// Bad markers per physical lane inside the error window
function automatic void expect_bad_markers(int stream);
  longint first;
  longint last;
  longint start;
  int     lane;
  int     total;
  first = lif_c_ber_from();
  last  = lif_c_ber_until();
  total = 0;
  for (longint frame = lif_m_frames(stream) - 1; frame >= 0 && lif_m_frame_known(stream, frame); frame--) begin
    start = lif_c_frame_base(frame);
    if (start < first || start >= last) continue;
    lane = physical_of(lif_m_frame_mfas(stream, frame) % 4);
    if (lif_m_marker_bad(stream, frame) == 1) begin
      exp_count[CNT_BAD0+lane]++;
      total++;
    end
  end
  $display("markers in the error window: channel words %0d to %0d, %0d bad", first, last, total);
endfunction

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
task automatic test_align();
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(4.0);
endtask

task automatic test_slip();
  int     slips[4];
  longint position;
  longint marker;
  longint count_before;
  real    t_marker;
  real    t_loss;
  slips = '{1, -1, 64, -64};
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  foreach (slips[index]) begin
    position = lif_c_position(test_lane);
    rxc.disturb(position - 1);
    lif_c_slip(test_lane, slips[index]);
    marker = lif_c_marker_after(test_lane, position + 2);
    count_before = rxc.losses;
    while (rxc.losses == count_before && cycle < watchdog) @(posedge clk);
    t_loss   = rxc.loss_time[rxc.loss_time.size() - 1];
    t_marker = lif_c_word_time(map[test_lane], marker);
    tally.check("slip found at the next marker", t_marker > 0.0 &&
                t_loss >= t_marker - 2.0 * rx_period && t_loss <= t_marker + 200.0 * CORE_PERIOD,
                $sformatf("slip %0d bits: loss %0.0f ps, marker sampled %0.0f ps", slips[index],
                          t_loss, t_marker));
    $display("measure slip %3d bits found %0.1f clk cycles after the marker", slips[index],
             (t_loss - t_marker) / CORE_PERIOD);
    wait_data($sformatf("realignment after slip %0d", slips[index]), t_marker,
              real'(SX_LIF_ALIGN_FRAMES), 24.0);
    wait_frames(2.0);
  end
  exp_count[CNT_SLIP0+test_lane] = 4;
  exp_count[CNT_ALIGN_LOSS]      = 4;
  exp_alarm[AL_LANE_SLIP+test_lane] = 1'b1;
  exp_alarm[AL_LANE_LOSS+test_lane] = 1'b1;
  exp_alarm[AL_ALIGN_LOSS]          = 1'b1;
endtask

task automatic test_ber(int marker_periods);
  real ber;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, tx_feeds_rx ? 0.0 : real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(1.0);
  if (!$value$plusargs("BER=%f", ber)) ber = 1.0e-3;
  $display("bit error rate %g on every lane for %0d marker periods", ber, marker_periods);
  lif_c_ber(ber, 1);
  wait_frames(4.0 * marker_periods);
  lif_c_ber(0.0, 0);
  wait_frames(6.0);
  expect_bad_markers(tx_feeds_rx ? 0 : 1);
endtask

task automatic test_stop();
  real    t_restart;
  bit     seen_inactive;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  rxc.stop_pending = 1'b1;
  rxc.disturb(-1);
  poll_period = 40;
  status_log.delete();
  lane_stopped[test_lane] = 1'b1;
  wait_cycles(3000);
  seen_inactive = 1'b0;
  foreach (status_log[index])
    if (!status_log[index][ST_ACTIVE+test_lane] && !status_log[index][ST_ALIGNED]) seen_inactive = 1'b1;
  tally.check("stopped lane shown inactive and alignment lost", seen_inactive, "");
  tally.check("fill at the nominal rate while stopped", !rxc.data_mode && rxc.fill_words > 2000,
              $sformatf("%0d fill words", rxc.fill_words));
  lane_stopped[test_lane] = 1'b0;
  t_restart = $realtime;
  poll_period = 0;
  wait_data("realignment after the lane clock restarts", t_restart, 0.0, 24.0);
  wait_frames(2.0);
  tally.check("output gap on a stopped lane", rxc.longest_gap <= SX_LIF_ACT_LIMIT + SX_LIF_RX_LAT_MAX,
              $sformatf("%0d cycles", rxc.longest_gap));
  $display("measure longest rx_valid gap in aligned data %0d clk cycles", rxc.longest_gap);
  exp_count[CNT_ALIGN_LOSS]             = 1;
  exp_alarm[AL_LANE_INACTIVE+test_lane] = 1'b1;
  exp_alarm[AL_LANE_LOSS+test_lane]     = 1'b1;
  exp_alarm[AL_ALIGN_LOSS]              = 1'b1;
endtask

task automatic test_dup();
  real t_fix;
  bit  seen_dup;
  map = '{0, 0, 2, 3};
  start_run();
  poll_period = 200;
  wait_frames(16.0);
  tally.check("no aligned data with a duplicate lane", rxc.starts == 0, $sformatf("%0d starts", rxc.starts));
  seen_dup = 1'b0;
  foreach (status_log[index])
    if (status_log[index][ST_LOCKED+:4] == 4'hF && !status_log[index][ST_ALIGNED]) seen_dup = 1'b1;
  tally.check("lanes locked but not aligned with a duplicate lane", seen_dup, "");
  void'(apb.read(A_LANE_MAP, "dup_map"));
  wait_apb();
  tally.check("LANE_MAP shows the duplicate", apb.by_tag["dup_map"].rdata == 32'hE0,
              $sformatf("0x%h", apb.by_tag["dup_map"].rdata));
  // A clearing write meets an alarm that is set again at once
  void'(apb.write(A_ALARM, 32'h1 << AL_DUP_LANE));
  void'(apb.read(A_ALARM, "dup_alarm"));
  wait_apb();
  tally.check("DUP_LANE stays set while the duplicate lasts", apb.by_tag["dup_alarm"].rdata[AL_DUP_LANE],
              $sformatf("ALARM 0x%h", apb.by_tag["dup_alarm"].rdata));
  map[1] = 1;
  lif_c_map(1, 1);
  t_fix       = $realtime;
  poll_period = 0;
  wait_data("alignment after the duplicate is removed", t_fix, 0.0, 40.0);
  wait_frames(2.0);
  void'(apb.read(A_ALARM, "after_fix"));
  wait_apb();
  tally.check("alarms after the duplicate is removed",
              (apb.by_tag["after_fix"].rdata & ~(32'h1 << (AL_LANE_SLIP + 1))) ==
              ((32'h1 << AL_DUP_LANE) | (32'h1 << (AL_LANE_LOSS + 1))),
              $sformatf("ALARM 0x%h, expected DUP_LANE and LANE_LOSS of lane 1, LANE_SLIP of lane 1 free",
                        apb.by_tag["after_fix"].rdata));

  // Sticky alarms clear once their cause has gone
  void'(apb.write(A_ALARM, 32'hFFFF_FFFF));
  void'(apb.read(A_ALARM, "cleared"));
  wait_apb();
  tally.check("ALARM cleared by writing ones", apb.by_tag["cleared"].rdata == 0,
              $sformatf("0x%h", apb.by_tag["cleared"].rdata));

  exp_mode[CNT_BAD0+1]    = EXP_ANY;
  exp_mode[CNT_SLIP0+1]   = EXP_ANY;
endtask

task automatic test_skewover();
  bit seen;
  skew[test_lane] = 140;
  start_run();
  poll_period = 200;
  wait_frames(20.0);
  tally.check("no aligned data with skew beyond the buffer", rxc.starts == 0,
              $sformatf("%0d starts", rxc.starts));
  seen = 1'b0;
  foreach (status_log[index]) if (status_log[index][ST_ALIGNED]) seen = 1'b1;
  tally.check("never aligned with skew beyond the buffer", !seen, "");
  poll_period = 0;

  // Bring the lane back within range through its own reset
  skew[test_lane] = 20;
  lif_c_lane(test_lane, map[test_lane], skew[test_lane], offset[test_lane]);
  rx_rst_req[test_lane]   = 1'b1;
  wait_cycles(20);
  rx_release_k[test_lane] = rx_k[test_lane] + 2;
  rx_rst_req[test_lane]   = 1'b0;
  wait_cycles(10);
  wait_data("alignment after the skew is reduced", rx_side_end[test_lane], real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  exp_alarm[AL_DSK_OVF] = 1'b1;
endtask

task automatic test_scroff();
  tx_feeds_rx = 1'b1;
  void'(apb.write(A_CTRL, 32'h0, "first_write"));
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset, scrambling off", -1.0, 0.0, 24.0);
  wait_frames(4.0);
  tally.check("CTRL write in the first cycle after reset", apb.by_tag["first_write"].done &&
              apb.by_tag["first_write"].done_cycle == first_active_cycle + 2,
              $sformatf("done at cycle %0d, first active %0d", apb.by_tag["first_write"].done_cycle,
                        first_active_cycle));
endtask

task automatic test_scrchange();
  real t_write;
  tx_feeds_rx = 1'b1;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, 0.0, 24.0);
  wait_frames(2.0);
  void'(apb.write(A_CTRL, 32'h0, "off"));
  wait_apb();
  t_write = $realtime;
  wait_data("realignment after scrambling off", t_write, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  void'(apb.write(A_CTRL, 32'h3, "on"));
  wait_apb();
  t_write = $realtime;
  wait_data("realignment after scrambling on", t_write, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  exp_count[CNT_ALIGN_LOSS] = 2;
  exp_alarm[AL_ALIGN_LOSS]  = 1'b1;
  exp_alarm[AL_LANE_LOSS+:4] = 4'hF;
endtask

task automatic test_txunder();
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  txc.allowed_gap_runs = 1;
  src_pause            = 40;
  wait_frames(3.0);
  tally.check("underflow leaves one gap in the transmit lanes", txc.gap_runs == 1,
              $sformatf("%0d gaps", txc.gap_runs));
  exp_count[CNT_UNDERFLOW]  = 1;
  exp_alarm[AL_TX_UNDERFLOW] = 1'b1;
endtask

task automatic test_txover();
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  txc.allowed_skips = 1000;
  src_extra         = 150;
  wait_cycles(150);
  src_skip_req = SX_LIF_TXQ_START;
  wait_frames(3.0);
  $display("extra words sent %0d, entries skipped on the lanes %0d", src_extra_words, txc.skipped_entries);
  exp_count[CNT_OVERFLOW]   = 1;
  exp_mode[CNT_OVERFLOW]    = EXP_AT_LEAST;
  exp_alarm[AL_TX_OVERFLOW] = 1'b1;
endtask

task automatic test_rstcore();
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);

  // An underflow before the reset leaves an alarm and a count to clear
  txc.allowed_gap_runs = 1;
  src_pause            = 40;
  wait_frames(1.0);

  // An access caught by the reset is dropped by the master too
  wait_apb();
  void'(apb.read(A_ID, "caught"));
  wait_cycles(2);
  core_reset_now = 1'b1;
  wait_cycles(5);
  apb.phase = 0;
  void'(apb.read(A_ID, "first_read"));
  void'(apb.write(A_CTRL, 32'h3, "second_write"));
  wait_cycles(12);
  tx_reqs        = 0;
  tx_lane_cycles = 0;
  first_active_cycle = 0;
  rst_n <= 1'b1;
  while (!active) @(posedge clk);
  req_skew_min = 1 << 30;
  req_skew_max = -(1 << 30);
  req_skew_on  = 1'b1;
  req_skew_from = cycle + 2000;
  wait_cycles(4);
  wait_apb();
  tally.check("APB read in the first cycle after the core reset", apb.by_tag["first_read"].done &&
              apb.by_tag["first_read"].done_cycle == first_active_cycle + 2 &&
              apb.by_tag["first_read"].rdata == LIF_ID_VALUE,
              $sformatf("done at cycle %0d, first active %0d, 0x%h", apb.by_tag["first_read"].done_cycle,
                        first_active_cycle, apb.by_tag["first_read"].rdata));
  wait_data("alignment after the core reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
endtask

task automatic test_rstlane();
  longint position;
  longint marker;
  longint target;
  real    t_end;
  real    t_locked;
  bit     others_kept;
  offset[test_lane] = 0;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  rxc.disturb(-1);
  poll_period = 100;
  status_log.delete();
  status_cycle.delete();
  rx_rst_req[test_lane] = 1'b1;
  wait_cycles(40);

  // Release so that the first word taken holds the lane's next marker
  position = lif_c_position(test_lane);
  marker   = lif_c_marker_after(test_lane, position + 64);
  target   = (64 * marker + lif_c_delay(test_lane)) / 64;
  rx_side_end[test_lane]  = 0.0;
  rx_release_k[test_lane] = target - 2;
  rx_rst_req[test_lane]   = 1'b0;
  while (rx_side_end[test_lane] == 0.0) @(posedge clk);
  t_end = rx_side_end[test_lane];
  wait_data("realignment after the lane reset", t_end, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  poll_period = 0;

  others_kept = 1'b1;
  t_locked    = -1.0;
  foreach (status_log[index]) begin
    for (int lane = 0; lane < 4; lane++)
      if (lane != test_lane && !status_log[index][ST_LOCKED+lane]) others_kept = 1'b0;
    if (t_locked < 0.0 && status_log[index][ST_LOCKED+test_lane] &&
        real'(status_cycle[index]) * CORE_PERIOD > t_end)
      t_locked = real'(status_cycle[index]) * CORE_PERIOD;
  end
  tally.check("other lanes keep their lock", others_kept, "");
  tally.check("first lane word after the lane reset taken", t_locked > 0.0 &&
              t_locked - t_end < 3060.0 * rx_period,
              $sformatf("lane locked %0.0f lane words after its reset ended", (t_locked - t_end) / rx_period));
  $display("measure lane lock after its reset     %0.0f lane words (marker in the first word taken)",
           (t_locked - t_end) / rx_period);
  wait_frames(2.0);
  exp_count[CNT_ALIGN_LOSS] = 1;
  exp_alarm[AL_ALIGN_LOSS]  = 1'b1;
endtask

task automatic test_rsttx();
  bit  kept;
  bit  stopped;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  poll_period = 50;
  status_log.delete();
  txc.allowed_gap_runs = 1;
  txc.allowed_skips    = 1;
  tx_data_in_reset     = 0;
  tx_rst_arm = 1'b1;
  while (tx_rst_arm) @(posedge clk);
  wait_cycles(150);
  req_skew_on  = 1'b0;
  tx_release_k = tx_k + 2;
  tx_rst_req   = 1'b0;
  tx_side_end  = 0.0;
  while (tx_side_end == 0.0) @(posedge clk);
  wait_cycles(20);
  tx_reqs        = 0;
  tx_lane_cycles = 0;
  req_skew_min   = 1 << 30;
  req_skew_max   = -(1 << 30);
  req_skew_on    = 1'b1;
  req_skew_from  = cycle + 200;
  wait_frames(3.0);
  poll_period = 0;
  kept    = 1'b1;
  stopped = 1'b0;
  foreach (status_log[index]) begin
    if (!status_log[index][ST_TX_LOCKED]) kept = 1'b0;
    if (!status_log[index][ST_TX_RUNNING]) stopped = 1'b1;
  end
  tally.check("transmit frame lock kept through the lane reset", kept, "");
  tally.check("TX_RUNNING low in the lane reset", stopped, "");
  tally.check("transmit lanes carry fill in the lane reset", tx_data_in_reset == 0,
              $sformatf("%0d lane words", tx_data_in_reset));
  tally.check("tx_req low in the lane reset", req_in_txreset == 0, $sformatf("%0d edges", req_in_txreset));
  // Entries due while the FIFO is in reset are lost with it
  tally.check("first word after the lane reset sent first", txc.first_after_skip == tx_total_at_reset,
              $sformatf("first entry after restart %0d, first entry of a word taken after the reset %0d",
                        txc.first_after_skip, tx_total_at_reset));
  $display("first entry sent after the transmit lane reset: %0d, first entry of a word taken after it: %0d",
           txc.first_after_skip, tx_total_at_reset);
endtask

task automatic test_txlock();
  bit seen_unlocked;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  poll_period = 100;
  status_log.delete();
  lif_m_src_fas_error(0, SX_LIF_LOSS_MISSES);
  wait_frames(12.0);
  poll_period = 0;
  seen_unlocked = 1'b0;
  foreach (status_log[index]) if (!status_log[index][ST_TX_LOCKED]) seen_unlocked = 1'b1;
  tally.check("transmit lock lost after five bad FAS", seen_unlocked && lif_m_tx_lock_losses() == 1,
              $sformatf("model lock losses %0d", lif_m_tx_lock_losses()));
  exp_alarm[AL_TX_LOCK_LOSS] = 1'b1;
endtask

task automatic test_fasemul();
  int  first;
  int  late;
  first = lif_m_src_mfas(1);
  late  = (first + 3) % 4;
  lif_m_gen_emulate(0, late, 300);
  for (int lane = 0; lane < 4; lane++) lif_m_gen_emulate(40, lane, 300);
  $display("FAS emulated at lane word 300 of frame 0 on logical lane %0d, and of frame 40 on every lane", late);
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset with an emulated FAS", -1.0, real'(SX_LIF_ALIGN_FRAMES + 4), 28.0);
  while (lif_m_frames(1) < 46) @(posedge clk);
  wait_frames(3.0);
endtask

// ---------------------------------------------------------------------------
// Sequence
// ---------------------------------------------------------------------------
always @(posedge clk) begin
  if (active && first_active_cycle == 0) first_active_cycle = cycle;
  if (active && !tx_lane_rst_n && tx_req) req_in_txreset++;
end

initial begin
  tally = new();
  configure();
  rng = new(seed);
  lif_m_init(longint'(seed));
  apb = new();
  rxc = new(tally, 1, "rx");
  txc = new(tally);
  check_scrambler();

  for (int lane = 0; lane < 4; lane++) begin
    map[lane]    = lane;
    skew[lane]   = 0;
    offset[lane] = rng.below(64);
  end
  src_on       = 1'b1;
  apb_allowed  = 1'b1;
  ctrl_q       = LIF_CTRL_RESET[1:0];
  req_skew_min = 1 << 30;
  req_skew_max = -(1 << 30);
  rst_n        = 1'b1;
  tx_valid     = 1'b0;
  tx_data      = '0;
  psel         = 1'b0;
  penable      = 1'b0;
  pwrite       = 1'b0;
  paddr        = '0;
  pwdata       = '0;
  expect_clean();

  case (test_name)
    "perm": begin
      permutation(perm_index, map);
      for (int lane = 0; lane < 4; lane++) skew[lane] = rng.below(9);
    end
    "skew": skew[test_lane] = SX_LIF_SKEW_TOL;
    "skewearly": for (int lane = 0; lane < 4; lane++) skew[lane] = lane == test_lane ? 0 : SX_LIF_SKEW_TOL;
    "skewzero": for (int lane = 0; lane < 4; lane++) offset[lane] = 0;
    "loop", "scroff", "scrchange": begin
      tx_feeds_rx = 1'b1;
      permutation(int'(seed % 24), map);
      for (int lane = 0; lane < 4; lane++) skew[lane] = rng.below(40);
    end
    default: permutation(int'(seed % 24), map);
  endcase
  if (test_name == "loop" || test_name == "scroff" || test_name == "scrchange") rxc.stream = 0;
  clocks_setup(rng.below(201) - 100, rng.below(201) - 100, 40.0);

  case (test_name)
    "perm", "skew", "skewearly", "skewzero": test_align();
    "slip":      test_slip();
    "ber":       test_ber(32);
    "loop":      test_ber(8);
    "stop":      test_stop();
    "dup":       test_dup();
    "skewover":  test_skewover();
    "scroff":    test_scroff();
    "scrchange": test_scrchange();
    "txunder":   test_txunder();
    "txover":    test_txover();
    "rstcore":   test_rstcore();
    "rstlane":   test_rstlane();
    "rsttx":     test_rsttx();
    "fasemul":   test_fasemul();
    "txlock":    test_txlock();
`include "sx_lif_tb_mutcases.svh"
    default:     tally.check("known test name", 1'b0, test_name);
  endcase
  final_checks();
  finish_test();
end
