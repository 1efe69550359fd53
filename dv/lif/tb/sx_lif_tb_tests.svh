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
    "fasnear":   return 64'h4C49_0014_0000 + 64'(test_lane);
    "fasslip":   return 64'h4C49_0015_0000 + 64'(test_lane);
    "slipbits":  return 64'h4C49_0016_0000 + 64'(test_lane);
    "rstphase":  return 64'h4C49_0017_0000 + 64'(test_lane);
    "txphase":   return 64'h4C49_0018_0000;
    "cntclear":  return 64'h4C49_0019_0000;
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
// Clock edges and reset phases
// ---------------------------------------------------------------------------
// Edge 1 of a change is the first rising edge of clk at or after it
function automatic longint edge_at_or_after(real when);
  if (when <= clk_first) return 1;
  return longint'($ceil((when - clk_first) / CORE_PERIOD - 1.0e-6)) + 1;
endfunction

function automatic real edge_time(longint number);
  return clk_first + real'(number - 1) * CORE_PERIOD;
endfunction

real    tx_fall_time;
real    tx_fall_seen;
longint tx_fall_edge;

always @(negedge tx_lane_rst_n) tx_fall_time = $realtime;

// Called at every clk edge before the source decides its next word
function automatic void reset_watch();
  if (!tx_lane_rst_n && tx_fall_time > tx_fall_seen) begin
    tx_fall_seen = tx_fall_time;
    tx_fall_edge = edge_at_or_after(tx_fall_time);
  end
  if (active && !tx_lane_rst_n && tx_req && cycle >= tx_fall_edge + 3) req_in_txreset++;

  // The first request after a transmit lane reset is answered at once
  if (tx_wait_request && active && tx_lane_rst_n && tx_req) begin
    tx_first_request = cycle - 1;
    tx_wait_request  = 1'b0;
    tx_quiet         = 1'b0;
  end
endfunction

// Registered edge of a logged STATUS read
function automatic longint status_edge(int index);
  return status_cycle[index] - 1;
endfunction

// ---------------------------------------------------------------------------
// Lock model
// ---------------------------------------------------------------------------
function automatic string event_name(int kind);
  case (kind)
    LIF_L_CONFIRM:    return "confirm";
    LIF_L_LOCK:       return "lock";
    LIF_L_HUNT:       return "hunt";
    LIF_L_HELD:       return "held";
    LIF_L_MARKER_HIT: return "marker hit";
    LIF_L_AFTER_HIT:  return "after hit";
    LIF_L_DISCARD:    return "discard";
    LIF_L_SLIP:       return "slip";
    LIF_L_BAD:        return "bad";
    LIF_L_LOSS:       return "loss";
    LIF_L_RESTART:    return "restart";
    default:          return "?";
  endcase
endfunction

// First event of a kind from index on, or -1
function automatic longint find_event(int lane, longint from, int kind);
  int     found_kind;
  longint k;
  int     hit;
  int     mfas;
  real    when;
  for (longint index = from; index < lif_l_events(lane); index++)
    if (lif_l_event(lane, index, found_kind, k, hit, mfas, when) && found_kind == kind) return index;
  return -1;
endfunction

function automatic real event_time(int lane, longint index);
  int     kind;
  longint k;
  int     hit;
  int     mfas;
  real    when;
  if (index < 0 || !lif_l_event(lane, index, kind, k, hit, mfas, when)) return -1.0;
  return when;
endfunction

function automatic int event_offset(int lane, longint index);
  int     kind;
  longint k;
  int     hit;
  int     mfas;
  real    when;
  if (index < 0 || !lif_l_event(lane, index, kind, k, hit, mfas, when)) return -1;
  return hit;
endfunction

function automatic void show_events(int lane, longint from);
  int     kind;
  longint k;
  int     hit;
  int     mfas;
  real    when;
  for (longint index = from; index < lif_l_events(lane); index++)
    if (lif_l_event(lane, index, kind, k, hit, mfas, when))
      $display("model lane %0d: %-10s lane edge %0d offset %0d MFAS 0x%h at %0.0f ps", lane,
               event_name(kind), k, hit, mfas[7:0], when);
endfunction

// First marker frame of a physical lane that the generator has not begun,
// with the frame before it also still to come
function automatic longint marker_frame_ahead(int lane, int ahead);
  longint next_frame;
  int     next_mfas;
  next_frame = lif_m_frames(1);
  next_mfas  = lif_m_src_mfas(1);
  for (longint frame = next_frame + ahead; frame < next_frame + ahead + 4; frame++)
    if (((next_mfas + int'(frame - next_frame)) & 3) == map[lane]) return frame;
  return -1;
endfunction

// Lane bit of an emulated FAS that the search of a locked lane finds in the
// word rel after the marker position at offset hit, counted from the start
// of the marker
function automatic longint emulated_bit(int rel, int hit, int locked);
  return longint'(64 * rel + hit - locked);
endfunction

// Offsets of a relative word where an emulated FAS leaves the marker's FAS
// and MFAS intact
function automatic void free_offsets(int rel, int locked, ref int offsets[$]);
  longint bit_position;
  offsets.delete();
  for (int hit = 0; hit < 64; hit++) begin
    bit_position = emulated_bit(rel, hit, locked);
    if (bit_position + SX_LIF_FAS_BITS <= 0 || bit_position >= MARKER_BITS) offsets.push_back(hit);
  end
endfunction

// Wait until the model has taken words past a channel word of a lane
task automatic wait_lane_past(int lane, longint frame, int words);
  while ((lif_c_frame_base(frame) < 0 || lif_c_position(lane) < lif_c_frame_base(frame) + words) &&
         cycle < watchdog)
    @(posedge clk);
endtask

// The lane relocks when the model does: after from_time, the first STATUS
// read with LANE_LOCKED set that follows one with it clear must be registered
// after the model's lock, within the poll period and register path
function automatic void check_relock(int lane, longint from_event, real from_time, string label);
  longint lock_event;
  real    t_model;
  real    t_seen;
  bit     seen_clear;
  lock_event = find_event(lane, from_event, LIF_L_LOCK);
  t_model    = event_time(lane, lock_event);
  t_seen     = -1.0;
  seen_clear = 1'b0;
  foreach (status_log[index]) begin
    if (edge_time(status_edge(index)) <= from_time) continue;
    if (!status_log[index][ST_LOCKED+lane]) seen_clear = 1'b1;
    else if (seen_clear && t_seen < 0.0) t_seen = edge_time(status_edge(index));
  end
  tally.check({label, ": lane relocks when the model does"}, lock_event >= 0 && t_seen >= t_model &&
              t_seen <= t_model + real'(RELOCK_SLACK) * CORE_PERIOD,
              $sformatf("model lock at %0.0f ps, LANE_LOCKED seen again at %0.0f ps", t_model, t_seen));
  if (lock_event >= 0 && t_seen > 0.0)
    $display("measure %s: LANE_LOCKED seen %0.1f clk cycles after the model's lock", label,
             (t_seen - t_model) / CORE_PERIOD);
endfunction

// Fixed phases of a reset input after a clk edge, in ps, across one period
function automatic real reset_phase(int index);
  if (index == 0) return 0.0;
  if (index == 1) return 1.0;
  if (index == RESET_PHASES - 1) return CORE_PERIOD - 1.0;
  return real'(index - 1) * CORE_PERIOD / real'(RESET_PHASES - 2);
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
  int     slips[$];
  longint position;
  longint marker;
  longint count_before;
  longint from_event;
  longint slip_event;
  real    t_marker;
  real    t_loss;
  real    t_slip;
  string  label;
  if (test_name == "slipbits") slips = '{31, -31, 63, -63};
  else slips = '{1, -1, 64, -64};
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  poll_period = POLL_CYCLES;
  foreach (slips[index]) begin
    label    = $sformatf("slip %0d bits", slips[index]);
    position = lif_c_position(test_lane);
    rxc.disturb(position - 1);
    from_event = lif_l_events(test_lane);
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

    // The model decides the slip at c = 0 or c = 1 of the marker
    slip_event = find_event(test_lane, from_event, LIF_L_SLIP);
    t_slip     = event_time(test_lane, slip_event);
    tally.check("model slip at the next marker", slip_event >= 0 &&
                t_slip >= t_marker - 1.5 * rx_period && t_slip <= t_marker + 2.5 * rx_period,
                $sformatf("%s: model slip at %0.0f ps, marker sampled %0.0f ps", label, t_slip, t_marker));
    tally.check("alignment lost after the model's slip", t_loss >= t_slip &&
                t_loss <= t_slip + real'(SX_LIF_RX_LAT_MAX) * CORE_PERIOD,
                $sformatf("%s: loss %0.1f clk cycles after the model's slip", label,
                          (t_loss - t_slip) / CORE_PERIOD));
    wait_data($sformatf("realignment after slip %0d", slips[index]), t_marker,
              real'(SX_LIF_ALIGN_FRAMES), 24.0);
    check_relock(test_lane, slip_event, t_slip, label);
    wait_frames(2.0);
  end
  poll_period = 0;
  show_events(test_lane, 0);
  tally.check("model slips and bad markers", lif_l_total(test_lane, LIF_L_SLIP) == slips.size() &&
              lif_l_total(test_lane, LIF_L_BAD) == 0,
              $sformatf("%0d slips, %0d bad markers", lif_l_total(test_lane, LIF_L_SLIP),
                        lif_l_total(test_lane, LIF_L_BAD)));
  exp_count[CNT_SLIP0+test_lane] = slips.size();
  exp_count[CNT_ALIGN_LOSS]      = slips.size();
  exp_alarm[AL_LANE_SLIP+test_lane] = 1'b1;
  exp_alarm[AL_LANE_LOSS+test_lane] = 1'b1;
  exp_alarm[AL_ALIGN_LOSS]          = 1'b1;
endtask

// Offsets of the near tests: one lane pair with room for a FAS before the
// marker in its own word, the other after it
function automatic int near_offset(int lane);
  return lane % 2 == 0 ? 52 + lane : 3 + lane;
endfunction

// Exact FAS one word before, in and one word after good markers of one lane
task automatic test_fasnear();
  int     lane;
  int     locked;
  int     offsets[$];
  int     picks[$];
  int     rels[$];
  int     hits[$];
  int     want_kind[$];
  int     want_hit[$];
  longint frame;
  longint from_event;
  int     kind;
  longint k;
  int     hit;
  int     mfas;
  real    when;
  int     got;
  bit     in_place;
  lane         = test_lane;
  offset[lane] = near_offset(lane);
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(1.0);
  tally.check("lock model in LOCK", lif_l_state(lane) == 2, $sformatf("state %0d", lif_l_state(lane)));
  locked = lif_l_offset(lane);

  // Plan: lowest, highest, middle and the locked offset where free
  for (int rel = -1; rel <= 1; rel++) begin
    free_offsets(rel, locked, offsets);
    if (offsets.size() == 0) continue;
    picks = '{offsets[0], offsets[offsets.size()-1], offsets[offsets.size()/2]};
    foreach (offsets[index]) if (offsets[index] == locked) picks.push_back(locked);
    picks = picks.unique();
    foreach (picks[index]) begin
      rels.push_back(rel);
      hits.push_back(picks[index]);
      if (rel < 0) begin
        want_kind.push_back(LIF_L_HELD);
        want_hit.push_back(picks[index]);
        want_kind.push_back(LIF_L_DISCARD);
        want_hit.push_back(picks[index]);
      end else begin
        want_kind.push_back(rel == 0 ? LIF_L_MARKER_HIT : LIF_L_AFTER_HIT);
        want_hit.push_back(picks[index]);
      end
    end
  end
  from_event = lif_l_events(lane);
  frame      = marker_frame_ahead(lane, 2);
  foreach (rels[index]) begin
    lif_m_gen_emulate_at(frame + 4 * index, map[lane], emulated_bit(rels[index], hits[index], locked));
    $display("FAS emulated on lane %0d at the marker of frame %0d, word %0d after it, offset %0d (locked %0d)",
             lane, frame + 4 * index, rels[index], hits[index], locked);
  end
  wait_lane_past(lane, frame + 4 * (rels.size() - 1), 8);
  wait_frames(2.0);

  // The model sees each FAS where it was placed and keeps its lock
  show_events(lane, from_event);
  got      = 0;
  in_place = lif_l_events(lane) - from_event == want_kind.size();
  for (longint index = from_event; index < lif_l_events(lane); index++) begin
    void'(lif_l_event(lane, index, kind, k, hit, mfas, when));
    if (got >= want_kind.size() || kind != want_kind[got] || hit != want_hit[got]) in_place = 1'b0;
    got++;
  end
  tally.check("model finds each emulated FAS in its planned word and offset", in_place,
              $sformatf("%0d events, %0d planned", lif_l_events(lane) - from_event, want_kind.size()));
  tally.check("model keeps lock through every emulated FAS", lif_l_state(lane) == 2 &&
              lif_l_total(lane, LIF_L_SLIP) == 0 && lif_l_total(lane, LIF_L_LOSS) == 0 &&
              lif_l_total(lane, LIF_L_BAD) == 0, "");
  tally.check("every rx word compared", rxc.skipped == 0 && rxc.losses == 0,
              $sformatf("%0d skipped, %0d losses", rxc.skipped, rxc.losses));
  $display("measure emulated FAS near good markers: %0d placed, %0d slips, %0d losses", rels.size(),
           lif_l_total(lane, LIF_L_SLIP), rxc.losses);
endtask

// Marker corrupted beyond the tolerance, alone and with an emulated FAS near
// it: a bad marker, then slips to the emulated positions
task automatic test_fasslip();
  int     lane;
  int     locked;
  int     offsets[$];
  int     expected;
  int     early;
  longint frame;
  longint from_event;
  longint slip_event;
  longint losses_before;
  longint deadline;
  real    t_slip;
  real    t_loss;
  string  label;
  lane         = test_lane;
  offset[lane] = near_offset(lane);
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(1.0);
  locked      = lif_l_offset(lane);
  poll_period = POLL_CYCLES;

  for (int scenario = 0; scenario < 4; scenario++) begin
    frame = marker_frame_ahead(lane, 2);
    lif_m_gen_corrupt(frame, SX_LIF_FAS_TOL + 1);
    expected = -1;
    case (scenario)
      1: begin
        label    = "FAS one word early";
        expected = locked;
        lif_m_gen_emulate_at(frame, map[lane], emulated_bit(-1, locked, locked));
      end
      2: begin
        // The early FAS is placed clear of the one in the marker word
        label = "FAS one word early and in the marker word";
        free_offsets(0, locked, offsets);
        expected = offsets[0];
        free_offsets(-1, locked, offsets);
        early = offsets[0];
        foreach (offsets[index]) begin
          longint distance;
          distance = emulated_bit(0, expected, locked) - emulated_bit(-1, offsets[index], locked);
          if (distance >= SX_LIF_FAS_BITS || distance <= -SX_LIF_FAS_BITS) early = offsets[index];
        end
        lif_m_gen_emulate_at(frame, map[lane], emulated_bit(-1, early, locked));
        lif_m_gen_emulate_at(frame, map[lane], emulated_bit(0, expected, locked));
      end
      3: begin
        label = "FAS one word late";
        free_offsets(1, locked, offsets);
        expected = offsets[offsets.size()/2];
        lif_m_gen_emulate_at(frame, map[lane], emulated_bit(1, expected, locked));
      end
      default: label = "bad marker alone";
    endcase
    $display("scenario %0d on lane %0d, marker of frame %0d corrupted: %s, slip expected to offset %0d",
             scenario, lane, frame, label, expected);
    from_event    = lif_l_events(lane);
    losses_before = rxc.losses;
    if (scenario > 0) rxc.disturb(-1);
    wait_lane_past(lane, frame, 8);
    wait_cycles(64);
    show_events(lane, from_event);

    if (scenario == 0) begin
      tally.check("model counts a bad marker without a slip",
                  find_event(lane, from_event, LIF_L_BAD) >= 0 && find_event(lane, from_event, LIF_L_SLIP) < 0,
                  "");
      tally.check("no loss at a bad marker", rxc.losses == losses_before, "");
      continue;
    end

    slip_event = find_event(lane, from_event, LIF_L_SLIP);
    t_slip     = event_time(lane, slip_event);
    tally.check({"model slips to the emulated FAS nearest the marker"},
                slip_event >= 0 && event_offset(lane, slip_event) == expected,
                $sformatf("%s: slip to offset %0d, expected %0d", label, event_offset(lane, slip_event),
                          expected));
    deadline = cycle + 2000;
    while (rxc.losses == losses_before && cycle < deadline) @(posedge clk);
    t_loss = rxc.losses > losses_before ? rxc.loss_time[rxc.loss_time.size() - 1] : -1.0;
    tally.check("alignment lost after the model's slip", t_loss >= t_slip &&
                t_loss <= t_slip + real'(SX_LIF_RX_LAT_MAX) * CORE_PERIOD,
                $sformatf("%s: loss at %0.0f ps, model slip at %0.0f ps", label, t_loss, t_slip));

    // An emulated FAS may cost one marker period, which the late one exceeds
    // because the hunt starts past the lane's own marker
    wait_data($sformatf("realignment after a slip to a %s", label), t_slip,
              scenario == 3 ? 0.0 : real'(SX_LIF_ALIGN_FRAMES + 4), 24.0);
    check_relock(lane, slip_event, t_slip, label);
    wait_frames(1.0);
  end
  poll_period = 0;

  tally.check("model slips and bad markers", lif_l_total(lane, LIF_L_SLIP) == 3 &&
              lif_l_total(lane, LIF_L_BAD) == 1,
              $sformatf("%0d slips, %0d bad markers", lif_l_total(lane, LIF_L_SLIP),
                        lif_l_total(lane, LIF_L_BAD)));
  exp_count[CNT_SLIP0+lane] = lif_l_total(lane, LIF_L_SLIP);
  exp_count[CNT_BAD0+lane]  = lif_l_total(lane, LIF_L_BAD);
  exp_count[CNT_ALIGN_LOSS] = 3;
  exp_alarm[AL_LANE_SLIP+lane] = 1'b1;
  exp_alarm[AL_LANE_LOSS+lane] = 1'b1;
  exp_alarm[AL_ALIGN_LOSS]     = 1'b1;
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

  // Release so that the lane's next marker is sampled at the fourth lane
  // edge, the first word taken at the latest
  position = lif_c_position(test_lane);
  marker   = lif_c_marker_after(test_lane, position + 64);
  target   = (64 * marker + lif_c_delay(test_lane)) / 64;
  rx_side_end[test_lane]  = 0.0;
  rx_release_k[test_lane] = target - 3;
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
  tally.check("tx_req low from edge 4 after the fall", req_in_txreset == 0, $sformatf("%0d edges", req_in_txreset));
  // Entries due while the FIFO is in reset are lost with it
  tally.check("first word after the lane reset sent first", txc.first_after_skip == tx_total_at_reset,
              $sformatf("first entry after restart %0d, first entry of a word taken after the reset %0d",
                        txc.first_after_skip, tx_total_at_reset));
  $display("first entry sent after the transmit lane reset: %0d, first entry of a word taken after it: %0d",
           txc.first_after_skip, tx_total_at_reset);
endtask

// Lane reset asserted at each phase of clk, released with the marker in the
// first word taken
task automatic test_rstphase();
  int     lane;
  longint position;
  longint marker;
  longint target;
  longint first_edge;
  longint from_event;
  real    t_fall;
  real    t_end;
  int     last_before;
  int     cleared;
  bit     ok_cleared;
  bit     others_kept;
  string  label;
  lane         = test_lane;
  offset[lane] = 0;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(1.0);

  for (int index = 0; index < RESET_PHASES; index++) begin
    label = $sformatf("lane reset %0.1f ps after a clk edge", reset_phase(index));
    rxc.disturb(-1);
    status_log.delete();
    status_cycle.delete();
    poll_period = 1;
    wait_cycles(12);

    // Fall
    @(posedge clk);
    #(reset_phase(index));
    rx_rst_now[lane] = 1'b1;
    rx_rst_req[lane] = 1'b1;
    t_fall           = $realtime;
    first_edge       = edge_at_or_after(t_fall);
    $display("%s: fall at %0.1f ps, clk edge 1 at %0.1f ps", label, t_fall, edge_time(first_edge));
    wait_cycles(24);
    rx_rst_now[lane] = 1'b0;
    poll_period      = 0;
    wait_apb();

    // STATUS registered before edge 1 shows the lane locked, from edge 4 on
    // it shows the lane neither locked nor active
    last_before      = -1;
    cleared     = 0;
    ok_cleared  = 1'b1;
    others_kept = 1'b1;
    foreach (status_log[entry]) begin
      for (int other = 0; other < 4; other++)
        if (other != lane && !status_log[entry][ST_LOCKED+other]) others_kept = 1'b0;
      if (status_edge(entry) < first_edge) last_before = entry;
      if (status_edge(entry) >= first_edge + 3) begin
        cleared++;
        if (status_log[entry][ST_LOCKED+lane] || status_log[entry][ST_ACTIVE+lane]) ok_cleared = 1'b0;
      end
    end
    tally.check("lane locked before its reset", last_before >= 0 && status_log[last_before][ST_LOCKED+lane],
                label);
    tally.check("LANE_LOCKED and LANE_ACTIVE clear from edge 4 after the fall",
                ok_cleared && cleared > 0, $sformatf("%s: %0d reads", label, cleared));
    tally.check("other lanes keep their lock", others_kept, label);

    // Rise, with an APB read in the first cycle after it
    position = lif_c_position(lane);
    marker   = lif_c_marker_after(lane, position + 64);
    target   = (64 * marker + lif_c_delay(lane)) / 64;
    rx_side_end[lane]  = 0.0;
    rise_seen_low      = 1'b0;
    rise_watch         = lane;
    from_event         = lif_l_events(lane);
    rx_release_k[lane] = target - 3;
    rx_rst_req[lane]   = 1'b0;
    while (rx_side_end[lane] == 0.0) @(posedge clk);
    t_end = rx_side_end[lane];
    wait_apb();
    tally.check("APB read in the first cycle after the lane reset", apb.by_tag["after_rise"].done &&
                apb.by_tag["after_rise"].done_cycle == rise_edge + 3 && !apb.by_tag["after_rise"].slverr &&
                !apb.by_tag["after_rise"].rdata[ST_LOCKED+lane],
                $sformatf("%s: done at cycle %0d, rise seen at %0d, STATUS 0x%h", label,
                          apb.by_tag["after_rise"].done_cycle, rise_edge, apb.by_tag["after_rise"].rdata));

    poll_period = POLL_CYCLES;
    status_log.delete();
    status_cycle.delete();
    wait_data($sformatf("realignment after %s", label), t_end, real'(SX_LIF_ALIGN_FRAMES), 24.0);
    check_relock(lane, from_event, t_fall, label);
    poll_period = 0;
    wait_apb();
    wait_frames(0.5);
  end
  show_events(lane, 0);
  exp_count[CNT_ALIGN_LOSS] = RESET_PHASES;
  exp_alarm[AL_ALIGN_LOSS]  = 1'b1;
endtask

real tx_rise_time;

always @(posedge tx_lane_rst_n) tx_rise_time = $realtime;

// Transmit lane reset asserted at each phase of clk, from a quiet source
// that answers the first request after it at once
task automatic test_txphase();
  longint first_edge;
  longint rise_first;
  longint allowed[$];
  longint reqs_before;
  longint deadline;
  real    t_fall;
  real    lane_edges[$];
  int     last_before;
  int     cleared;
  bit     ok_cleared;
  bit     kept;
  string  label;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(1.0);
  tx_data_in_reset = 0;

  for (int index = 0; index < RESET_PHASES; index++) begin
    label = $sformatf("transmit lane reset %0.1f ps after a clk edge", reset_phase(index));
    txc.allowed_gap_runs++;
    txc.allowed_skips++;
    txc.first_after_gap = -1;
    status_log.delete();
    status_cycle.delete();
    poll_period = 1;

    // The entries of the last word pair are written six edges after it
    tx_quiet_arm = 1'b1;
    while (!tx_quiet) @(posedge clk);
    wait_cycles(6);
    req_skew_on = 1'b0;
    reqs_before = req_in_txreset;

    // Fall
    @(posedge clk);
    #(reset_phase(index));
    tx_rst_now        = 1'b1;
    tx_rst_req        = 1'b1;
    t_fall            = $realtime;
    first_edge        = edge_at_or_after(t_fall);
    $display("%s: fall at %0.1f ps, clk edge 1 at %0.1f ps", label, t_fall, edge_time(first_edge));
    tx_total_at_reset = lif_m_tx_total();
    wait_cycles(4);
    tx_wait_request = 1'b1;
    wait_cycles(20);
    tx_rst_now  = 1'b0;
    poll_period = 0;
    wait_apb();

    // tx_req low from edge 4, TX_RUNNING clear in STATUS registered from
    // edge 4, the frame lock kept
    last_before     = -1;
    cleared    = 0;
    ok_cleared = 1'b1;
    kept       = 1'b1;
    foreach (status_log[entry]) begin
      if (!status_log[entry][ST_TX_LOCKED]) kept = 1'b0;
      if (status_edge(entry) < first_edge) last_before = entry;
      if (status_edge(entry) >= first_edge + 3) begin
        cleared++;
        if (status_log[entry][ST_TX_RUNNING]) ok_cleared = 1'b0;
      end
    end
    tally.check("transmit lanes running before the reset", last_before >= 0 && status_log[last_before][ST_TX_RUNNING],
                label);
    tally.check("TX_RUNNING clear from edge 4 after the fall", ok_cleared && cleared > 0,
                $sformatf("%s: %0d reads", label, cleared));
    tally.check("transmit frame lock kept through the lane reset", kept, label);
    tally.check("tx_req low from edge 4 after the fall", req_in_txreset == reqs_before,
                $sformatf("%s: %0d requests", label, req_in_txreset - reqs_before));

    // Rise, with an APB read in the first cycle after it
    tx_edge_log.delete();
    tx_edge_log_on = 1'b1;
    rise_seen_low  = 1'b0;
    rise_watch     = 4;
    tx_release_k   = tx_k + 2;
    tx_rst_req     = 1'b0;
    deadline       = cycle + 200;
    while (tx_wait_request && cycle < deadline) @(posedge clk);
    tx_edge_log_on = 1'b0;
    wait_apb();
    tally.check("APB read in the first cycle after the transmit lane reset",
                apb.by_tag["after_rise"].done && apb.by_tag["after_rise"].done_cycle == rise_edge + 3 &&
                !apb.by_tag["after_rise"].slverr && !apb.by_tag["after_rise"].rdata[ST_TX_RUNNING] &&
                apb.by_tag["after_rise"].rdata[ST_TX_LOCKED],
                $sformatf("%s: done at cycle %0d, rise seen at %0d, STATUS 0x%h", label,
                          apb.by_tag["after_rise"].done_cycle, rise_edge, apb.by_tag["after_rise"].rdata));

    // First request at clk edge 3 or 4 after the third or fourth lane edge,
    // and not before clk edge 3 after the write side leaves reset
    lane_edges.delete();
    foreach (tx_edge_log[entry]) if (tx_edge_log[entry] >= tx_rise_time) lane_edges.push_back(tx_edge_log[entry]);
    allowed.delete();
    for (int lane_edge = 2; lane_edge <= 3 && lane_edge < lane_edges.size(); lane_edge++)
      for (int step = 2; step <= 3; step++) allowed.push_back(edge_at_or_after(lane_edges[lane_edge]) + step);
    rise_first = edge_at_or_after(tx_rise_time);
    tally.check("first tx_req after the transmit lane reset on time", !tx_wait_request &&
                tx_first_request inside {allowed} && tx_first_request >= rise_first + 3,
                $sformatf("%s: raised at clk edge %0d after the rise, allowed %p after it", label,
                          tx_first_request - rise_first + 1, allowed));
    $display("measure %s: first tx_req at clk edge %0d after the rise", label,
             tx_first_request - rise_first + 1);

    // The word that answers it is the first entry sent
    wait_cycles(80);
    tally.check("first word after the transmit lane reset sent first",
                txc.first_after_gap == tx_total_at_reset,
                $sformatf("%s: first entry after the gap %0d, entry of the first word after the reset %0d",
                          label, txc.first_after_gap, tx_total_at_reset));

    tx_reqs        = 0;
    tx_lane_cycles = 0;
    req_skew_min   = 1 << 30;
    req_skew_max   = -(1 << 30);
    req_skew_on    = 1'b1;
    req_skew_from  = cycle + 200;
    wait_cycles(300);
  end
  tally.check("transmit lanes carry fill in the lane reset", tx_data_in_reset == 0,
              $sformatf("%0d lane words", tx_data_in_reset));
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
// Counters cleared one at a time
// ---------------------------------------------------------------------------
// Values that CTRL, ALARM and the counters must hold, while no event occurs
longint    cnt_held [LIF_CNT_COUNT];
bit [31:0] alarm_held;

// Reads CTRL, ALARM and every counter after the write named by label and
// compares each with the value held
task automatic read_registers(string label);
  bit [31:0] value;
  string     wrong;
  wait_apb();
  void'(apb.read(A_CTRL, {label, " CTRL"}));
  void'(apb.read(A_ALARM, {label, " ALARM"}));
  for (int index = 0; index < LIF_CNT_COUNT; index++)
    void'(apb.read(counter_addr(index), {label, " ", counter_label(index)}));
  wait_apb();
  wrong = "";
  value = apb.by_tag[{label, " CTRL"}].rdata;
  if (value != {30'd0, ctrl_q}) wrong = {wrong, $sformatf(" CTRL 0x%h expected 0x%h", value, ctrl_q)};
  value = apb.by_tag[{label, " ALARM"}].rdata;
  if (value != alarm_held) wrong = {wrong, $sformatf(" ALARM 0x%h expected 0x%h", value, alarm_held)};
  for (int index = 0; index < LIF_CNT_COUNT; index++) begin
    value = apb.by_tag[{label, " ", counter_label(index)}].rdata;
    if (longint'(value) != cnt_held[index])
      wrong = {wrong, $sformatf(" %s %0d expected %0d", counter_label(index), value, cnt_held[index])};
  end
  tally.check({"registers after ", label}, wrong == "", wrong);
endtask

// Every counter is given a count: i + 1 bad markers on lane i, one slip of
// one bit on each lane in turn (four losses of alignment), then an underflow
// and an overflow of the transmit FIFO. With every event source
// quiet, CTRL is written with its own value, one ALARM bit is cleared, each
// counter is written in turn and ALARM is written with ones. All registers
// are read after every write: only the written register may change.
task automatic test_cntclear();
  longint    frames [4];
  longint    count_before;
  bit [31:0] value;
  longint    dut_count;
  bit        ok;
  bit        all_counted;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(1.0);

  // Lane i is given i + 1 bad markers, in rounds of one marker per lane,
  // which stays below the SX_LIF_LOSS_MISSES successive misses of a loss
  for (int round = 0; round < 4; round++) begin
    for (int lane = round; lane < 4; lane++) begin
      frames[lane] = marker_frame_ahead(lane, 2);
      lif_m_gen_corrupt(frames[lane], SX_LIF_FAS_TOL + 1);
    end
    for (int lane = round; lane < 4; lane++) wait_lane_past(lane, frames[lane], 8);
    wait_cycles(64);
  end
  for (int lane = 0; lane < 4; lane++) begin
    tally.check("model bad markers", lif_l_total(lane, LIF_L_BAD) == lane + 1 &&
                lif_l_total(lane, LIF_L_SLIP) == 0,
                $sformatf("lane %0d: %0d bad markers, %0d slips", lane, lif_l_total(lane, LIF_L_BAD),
                          lif_l_total(lane, LIF_L_SLIP)));
    exp_count[CNT_BAD0+lane] = lif_l_total(lane, LIF_L_BAD);
  end

  for (int lane = 0; lane < 4; lane++) begin
    rxc.disturb(lif_c_position(lane) - 1);
    count_before = rxc.losses;
    lif_c_slip(lane, 1);
    while (rxc.losses == count_before && cycle < watchdog) @(posedge clk);
    wait_data($sformatf("realignment after a slip of lane %0d", lane), $realtime, 0.0, 24.0);
    wait_frames(2.0);
  end

  txc.allowed_gap_runs = 1;
  src_pause            = 40;
  wait_frames(3.0);
  txc.allowed_skips = 1000;
  src_extra         = 150;
  wait_cycles(150);
  src_skip_req = SX_LIF_TXQ_START;
  wait_frames(3.0);

  // The counts and alarms of these events
  exp_count[CNT_ALIGN_LOSS] = 4;
  for (int lane = 0; lane < 4; lane++) exp_count[CNT_SLIP0+lane] = 1;
  exp_count[CNT_UNDERFLOW] = 1;
  exp_count[CNT_OVERFLOW]  = 1;
  exp_mode[CNT_OVERFLOW]   = EXP_AT_LEAST;
  exp_alarm[AL_LANE_LOSS+:4] = 4'hF;
  exp_alarm[AL_LANE_SLIP+:4] = 4'hF;
  exp_alarm[AL_ALIGN_LOSS]   = 1'b1;
  exp_alarm[AL_TX_UNDERFLOW] = 1'b1;
  exp_alarm[AL_TX_OVERFLOW]  = 1'b1;

  wait_apb();
  void'(apb.read(A_ALARM, "held ALARM"));
  for (int index = 0; index < LIF_CNT_COUNT; index++)
    void'(apb.read(counter_addr(index), {"held ", counter_label(index)}));
  wait_apb();
  alarm_held = apb.by_tag["held ALARM"].rdata;
  tally.check("ALARM before the writes", alarm_held == exp_alarm,
              $sformatf("0x%h expected 0x%h", alarm_held, exp_alarm));
  all_counted = 1'b1;
  for (int index = 0; index < LIF_CNT_COUNT; index++) begin
    dut_count       = longint'(apb.by_tag[{"held ", counter_label(index)}].rdata);
    cnt_held[index] = dut_count;
    ok = exp_mode[index] == EXP_AT_LEAST ? dut_count >= exp_count[index] : dut_count == exp_count[index];
    tally.check({"counter before the writes ", counter_label(index)}, ok,
                $sformatf("%0d expected %s%0d", dut_count,
                          exp_mode[index] == EXP_AT_LEAST ? "at least " : "", exp_count[index]));
    if (dut_count == 0) all_counted = 1'b0;
    $display("%-18s %10d before the writes", counter_label(index), dut_count);
  end
  tally.check("every counter holds a count before the writes", all_counted, "");

  // CTRL, then one ALARM bit
  void'(apb.write(A_CTRL, {30'd0, ctrl_q}));
  read_registers("the CTRL write");
  void'(apb.write(A_ALARM, 32'h1 << AL_TX_UNDERFLOW));
  alarm_held[AL_TX_UNDERFLOW] = 1'b0;
  read_registers("the ALARM write of TX_UNDERFLOW");

  // Each counter, written with zero and with ones in turn
  for (int index = 0; index < LIF_CNT_COUNT; index++) begin
    value = index % 2 == 0 ? 32'h0 : 32'hFFFF_FFFF;
    void'(apb.write(counter_addr(index), value));
    cnt_held[index] = 0;
    read_registers({"the write of ", counter_label(index)});
  end

  void'(apb.write(A_ALARM, 32'hFFFF_FFFF));
  alarm_held = '0;
  read_registers("the ALARM write of ones");

  // At the end every counter and ALARM read zero
  foreach (exp_count[index]) begin
    exp_count[index] = 0;
    exp_mode[index]  = EXP_EXACT;
  end
  exp_alarm = '0;
endtask

// ---------------------------------------------------------------------------
// Sequence
// ---------------------------------------------------------------------------
always @(posedge clk) begin
  if (active && first_active_cycle == 0) first_active_cycle = cycle;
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
  rise_watch   = -1;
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
    "rstphase":  test_rstphase();
    "txphase":   test_txphase();
    "fasnear":   test_fasnear();
    "fasslip":   test_fasslip();
    "slipbits":  test_slip();
    "fasemul":   test_fasemul();
    "txlock":    test_txlock();
`include "sx_lif_tb_mutcases.svh"
    default:     tally.check("known test name", 1'b0, test_name);
  endcase
  final_checks();
  finish_test();
end
