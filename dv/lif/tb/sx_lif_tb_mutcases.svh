// =============================================================================
// sx_lif_tb_mutcases.svh : added cases for cover points and mutant rows
// =============================================================================

// -----------------------------------------------------------------------------
// Deskew overflow after the lockstep start
// -----------------------------------------------------------------------------
// The late lane of a skew at the tolerance stops for STOP clk cycles, below
// the activity limit, so the early buffers pass 128 words while aligned. The
// stopped lane comes back about 49 words off its marker count, which is no
// slip, so it relocks only after five bad markers and a new hunt.
"dskovf": begin
  int stop_cycles;
  if (!$value$plusargs("STOP=%d", stop_cycles)) stop_cycles = 62;
  skew[test_lane] = SX_LIF_SKEW_TOL;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  rxc.stop_pending = 1'b1;
  rxc.disturb(-1);
  lane_stopped[test_lane] = 1'b1;
  wait_cycles(stop_cycles);
  lane_stopped[test_lane] = 1'b0;
  wait_data("realignment after the deskew overflow", $realtime, 0.0, 40.0);
  wait_frames(2.0);
  exp_alarm[AL_DSK_OVF]    = 1'b1;
  exp_alarm[AL_ALIGN_LOSS] = 1'b1;
  alarm_care[AL_LANE_LOSS+test_lane]     = 1'b0;
  alarm_care[AL_LANE_SLIP+test_lane]     = 1'b0;
  alarm_care[AL_LANE_INACTIVE+test_lane] = 1'b0;
  alarm_care[AL_FC_ERR]                  = 1'b0;
  exp_mode[CNT_ALIGN_LOSS]       = EXP_AT_LEAST;
  exp_count[CNT_ALIGN_LOSS]      = 1;
  exp_mode[CNT_SLIP0+test_lane]  = EXP_ANY;
  exp_mode[CNT_BAD0+test_lane]   = EXP_ANY;
  check_skew = 1'b0;
end

// -----------------------------------------------------------------------------
// Deskew overflow with every lane kept in lock
// -----------------------------------------------------------------------------
// The late lane of a skew at the tolerance is held for HOLD lane clock edges
// and its stream is delayed by as many words, so no word is lost and its
// markers stay in place. The early buffers overflow. The early lanes are then
// held as long, one after the other, which restores the skew, so the deskew
// realigns well within five frames and the fill count alone holds data back.
"dskhold": begin
  int     hold_words;
  int     held_lane;
  longint stop_k;
  if (!$value$plusargs("HOLD=%d", hold_words)) hold_words = 50;
  skew[test_lane] = SX_LIF_SKEW_TOL;
  start_run();
  wait_cycles(4);
  wait_data("alignment from reset", -1.0, real'(SX_LIF_ALIGN_FRAMES), 24.0);
  wait_frames(2.0);
  rxc.stop_pending = 1'b1;
  rxc.disturb(-1);

  // Late lane first, then each early lane
  for (int step = 0; step < 4; step++) begin
    held_lane = (test_lane + step) % 4;
    @(negedge rx_lane_clk[held_lane]);
    #1;
    stop_k                  = rx_k[held_lane];
    lane_stopped[held_lane] = 1'b1;
    lif_c_slip(held_lane, 64 * hold_words);
    wait (rx_k[held_lane] == stop_k + hold_words);
    #(rx_period * 0.75);
    lane_stopped[held_lane] = 1'b0;
  end

  wait_data("realignment after the held lanes", $realtime, 0.0, 40.0);
  wait_frames(2.0);
  exp_alarm[AL_DSK_OVF]     = 1'b1;
  exp_alarm[AL_ALIGN_LOSS]  = 1'b1;
  alarm_care[AL_FC_ERR]     = 1'b0;
  exp_mode[CNT_ALIGN_LOSS]  = EXP_AT_LEAST;
  exp_count[CNT_ALIGN_LOSS] = 1;
  check_skew = 1'b0;
end

// -----------------------------------------------------------------------------
// Counters cleared one at a time
// -----------------------------------------------------------------------------
// Every counter written in turn while all hold a count: each write clears its
// own counter and changes no other register.
"cntclear": test_cntclear();
