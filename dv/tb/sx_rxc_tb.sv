// =============================================================================
// sx_rxc_tb.sv : receive core testbench on aligned superframes
// =============================================================================

module sx_rxc_tb;

  import sx_tb_pkg::*;

  parameter int ITERATIONS  = 4;
  parameter int DEC_ENGINES = 4;

  localparam int DAT_LANES = 32;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  logic         aln_rx_valid;
  logic [255:0] aln_rx_data;
  logic         aln_rx_sof;
  logic         aln_rx_sfs;
  logic         aln_rx_sf_end;
  logic         aln_rx_sf_ok;
  logic         csr_rx_bypass;
  logic         sys_rx_valid;
  logic [255:0] sys_rx_data;
  logic         sys_rx_sof;
  logic [  4:0] itr_drop_cnt;
  logic         itr_skip;
  logic         itr_scan_valid;
  logic [  9:0] itr_uncorr_h;
  logic [  9:0] itr_uncorr_s;
  logic         itr_decoded;
  logic         itr_flushed;
  logic [ 31:0] dat_done_valid;
  logic [ 31:0] dat_done_code;
  logic [ 31:0] dat_done_old;

  sx_rxc #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_data   (aln_rx_data),
      .aln_rx_sof    (aln_rx_sof),
      .aln_rx_sfs    (aln_rx_sfs),
      .aln_rx_sf_end (aln_rx_sf_end),
      .aln_rx_sf_ok  (aln_rx_sf_ok),
      .csr_rx_bypass (csr_rx_bypass),
      .sys_rx_valid  (sys_rx_valid),
      .sys_rx_data   (sys_rx_data),
      .sys_rx_sof    (sys_rx_sof),
      .itr_drop_cnt  (itr_drop_cnt),
      .itr_skip      (itr_skip),
      .itr_scan_valid(itr_scan_valid),
      .itr_uncorr_h  (itr_uncorr_h),
      .itr_uncorr_s  (itr_uncorr_s),
      .itr_decoded   (itr_decoded),
      .itr_flushed   (itr_flushed),
      .dat_done_valid(dat_done_valid),
      .dat_done_code (dat_done_code),
      .dat_done_old  (dat_done_old)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string           test_name;
  string           target_name;
  string           cases_dir;
  string           pattern_name;
  int              sf_hold;
  int              sf_hold_left;
  int              pattern_kind;
  int              superframes;
  int              clean_superframes;
  real             ber;
  longint unsigned seed;
  longint unsigned watchdog;
  int              stop_cycles;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  sx_tally         tally;
  sx_valid_pattern pattern;
  sx_rng           rng;

  longint unsigned cycle;
  bit              reset_seen;
  bit              traffic_on;
  bit              draining;
  bit              force_first_word;
  bit              overload;

  bit              valid_ring     [TB_RING];

  // Source of encoded words
  bit      [255:0] enc_queue      [$];
  bit              enc_sof_queue  [$];
  bit              src_sof_queue  [$];
  longint          channel_bits;

  // Aligner emulation on the drive side
  int              sf_count;
  int              drive_sf;
  int              drive_word;
  bit              drive_open;
  bit              traffic_done;
  int              reset_request;
  int              reset_left;

  // Line stops, keyed by superframe and word
  longint          hold_cycles    [longint];
  longint          hold_ref       [longint];
  longint          hold_gap       [longint];
  longint          word_edge      [SX_SF_WORDS];
  int              stop_left;
  bit              stop_resume;
  longint          expect_stop_flushed;

  // Word driven for the next edge
  int              side_sf;
  int              side_decision_sf;
  bit      [255:0] side_clean;

  // Expected words by input index
  longint          in_index;
  longint          out_index;
  bit      [255:0] exp_word       [TB_RING];
  bit      [255:0] clean_word     [TB_RING];
  bit              exp_sof        [TB_RING];
  bit              exp_pending    [TB_RING];
  int              exp_sf         [TB_RING];
  longint          sf_first_index [int];
  bit              sf_decode      [int];
  int              core_slots     [$];

  // Plans and results
  bit      [255:0] plan           [longint];
  bit              flush_plan     [int];
  bit              ones_plan      [int];
  longint          sf_dropped     [int];
  longint          sf_residual    [int];
  longint          sf_mismatch    [int];
  longint          compared;
  longint          tail_words;
  longint          excused_words;
  longint          planned_bits;
  int              last_decoded_sf;

  // Counters from the core outputs
  longint          count          [CNT_COUNT];
  longint          expect_decoded;
  longint          expect_flushed;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  function automatic longint unsigned named_seed(string name);
    case (name)
      "ber":     return 64'h0000_5358_2001;
      "burst":   return 64'h0000_5358_2002;
      "bank":    return 64'h0000_5358_2003;
      "miscorr": return 64'h0000_5358_2004;
      "flush":   return 64'h0000_5358_2005;
      "ones":    return 64'h0000_5358_2006;
      "reset":   return 64'h0000_5358_2007;
      "gaps":    return 64'h0000_5358_2008;
      "linestop": return 64'h0000_5358_2009;
      "stoplim": return 64'h0000_5358_200A;
      "limit":   return 64'h0000_5358_200B;
      default:   return 64'h0000_5358_20FF;
    endcase
  endfunction

  function automatic void configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ber";
    if (!$value$plusargs("TARGET_NAME=%s", target_name)) target_name = "tb-rxc";
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("PATTERN=%s", pattern_name)) pattern_name = "nominal";
    if (!$value$plusargs("SF=%d", superframes)) superframes = 6;
    if (!$value$plusargs("CLEAN=%d", clean_superframes)) clean_superframes = 1;
    if (!$value$plusargs("BER=%f", ber)) ber = 1.0e-3;
    if (!$value$plusargs("SEED=%d", seed)) seed = named_seed(test_name);
    if (!$value$plusargs("STOP=%d", stop_cycles)) stop_cycles = 3000;
    expect_stop_flushed = -1;

    case (test_name)
      "burst", "bank", "miscorr", "limit": ber = 0.0;
      "flush": begin
        pattern_name = "full";
        flush_plan[2] = 1'b1;
        flush_plan[4] = 1'b1;
      end
      "ones": ones_plan[2] = 1'b1;
      "reset": force_first_word = 1'b1;
      "linestop": begin
        hold_cycles[sf_key(3, SX_SF_WORDS - 1)] = stop_cycles;
        expect_stop_flushed = 1;
      end
      "stoplim": begin
        pattern_name = "full";
        superframes  = 13;
        plan_stoplim();
      end
      default: ;
    endcase
    overload     = test_name == "burst" || test_name == "ones" || test_name == "limit";
    // A pause after the first word of every superframe stretches it towards
    // SF_MAX while the previous superframe iterates
    sf_hold = 0;
    if (pattern_name == "sfgap") begin
      sf_hold      = 150;
      pattern_name = "full";
    end
    sf_hold_left = 0;
    pattern_kind = pattern_code(pattern_name);
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) begin
      watchdog = 64'(superframes + 3) * SX_SF_MAX_CYCLES * 2 + 4 * SX_D + 20000;
      if (test_name == "linestop") watchdog = watchdog + 64'(stop_cycles);
      if (test_name == "stoplim") watchdog = watchdog + 64'(superframes) * 6000;
    end

    $display("test %s seed 0x%0h pattern %s superframes %0d ber %g", test_name, seed, pattern_name,
             superframes, ber);
  endfunction

  // ---------------------------------------------------------------------------
  // Line stops
  // ---------------------------------------------------------------------------
  function automatic longint sf_key(int sf, int word);
    return longint'(sf) * TB_SF_KEY + word;
  endfunction

  // Superframes 3 to 11, in edges from t0: a decision one edge before and at
  // the flush point, a stop inside, one half-iteration left and a schedule
  // without its final scan. The bench drives 100 % valid around them.
  function automatic void plan_stoplim();
    longint flush;
    longint deadline;
    longint tail;
    longint latency;
    longint half;
    longint scan;
    longint left;
    flush    = sx_m_limit("SX_RX_FLUSH");
    deadline = sx_m_limit("SX_RX_DEADLINE");
    tail     = sx_m_limit("SX_RX_START_TAIL");
    latency  = sx_m_limit("SX_RX_START_LAT");
    half     = sx_m_limit("SX_HALF");
    scan     = sx_m_limit("SX_SCAN_CYCLES");

    hold_ref[sf_key(3, SX_SF_WORDS - 1)] = 0;
    hold_gap[sf_key(3, SX_SF_WORDS - 1)] = flush - 1;
    hold_ref[sf_key(5, SX_SF_WORDS - 1)] = 0;
    hold_gap[sf_key(5, SX_SF_WORDS - 1)] = flush;
    hold_cycles[sf_key(7, 50)] = 3000;

    left = half + scan + 20;
    hold_ref[sf_key(9, 50)] = 0;
    hold_gap[sf_key(9, 50)] = deadline - tail - left - (SX_SF_WORDS - 1 - 51);

    left = 2 * ITERATIONS * half + scan / 2;
    hold_ref[sf_key(11, SX_SF_WORDS - 1)] = 0;
    hold_gap[sf_key(11, SX_SF_WORDS - 1)] = deadline - latency - left;
    expect_stop_flushed = 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Planned errors
  // ---------------------------------------------------------------------------
  function automatic void plan_flip(int ordinal, int row, int col);
    int     word;
    int     bit_index;
    longint key;
    array_to_word(row, col, word, bit_index);
    key = longint'(ordinal) * TB_SF_KEY + word;
    if (!plan.exists(key)) plan[key] = '0;
    plan[key][bit_index] = ~plan[key][bit_index];
  endfunction

  function automatic void plan_row_set(int ordinal, int base, int stride, int count, int bank,
                                       int errors);
    int row;
    for (int m = 0; m < count; m++) begin
      row = base + m * stride;
      for (int e = 0; e < errors; e++) plan_flip(ordinal, row, column_for_bank(row, 96 + 288 * e, bank));
    end
  endfunction

  function automatic void plan_slope_set(int ordinal, int row, int col, int step);
    for (int m = 0; m < 4; m++) plan_flip(ordinal, row, col + m * step);
  endfunction

  function automatic void plan_bank();
    plan_row_set(2, 0, 1, 4, 5, 1);
    plan_row_set(2, 5, 16, 4, 6, 1);
    plan_row_set(2, 10, 32, 4, 7, 1);
    plan_row_set(2, 135, 64, 4, 8, 1);
    plan_row_set(2, 12, 128, 4, 9, 1);
    plan_row_set(2, 300, 1, 1, 10, 3);
    plan_row_set(2, 301, 1, 2, 11, 3);
    plan_row_set(2, 40, 256, 2, 12, 2);

    plan_slope_set(3, 50, 300, 1);
    plan_slope_set(3, 77, 70, 64);
    plan_slope_set(3, 160, 80, 128);
    plan_slope_set(3, 230, 90, 256);
    plan_slope_set(3, 311, 384, 16);
  endfunction

  // Three errors in each row of the last three read steps of both row blocks
  // of the first half-iteration. Block 0 rows all flip into one queue and
  // block 1 rows all cross into one slope bank, so both reach their room
  // limit on the last offers of the half. No slope row takes more than
  // three errors, so a refused correction is made again in the slope half.
  function automatic void plan_limit(int queue, int bank);
    int used[SX_ROWS];
    int row;
    int picked;
    int slope_row;
    int word;
    int bit_index;
    for (int block = 0; block < 2; block++) begin
      for (int index = 0; index < 3 * DEC_ENGINES; index++) begin
        row    = (block + 1) * SX_ROWS / 2 - 3 * DEC_ENGINES + index;
        picked = 0;
        for (int col = SX_CODE_LEN - 1; col >= 2 * SX_GROUP_COLS && picked < 3; col--) begin
          slope_row = SX_SBLK_ROWS * ((((row / SX_SBLK_ROWS) - (col / 64)) % SX_SBLKS + SX_SBLKS) %
                                      SX_SBLKS) + ((row - col - 1) % SX_SBLK_ROWS + SX_SBLK_ROWS) %
                                      SX_SBLK_ROWS;
          array_to_word(row, col, word, bit_index);
          if (used[slope_row] == 3) continue;
          if (block == 0 && 2 * (word / 128) + word % 2 != queue) continue;
          if (block == 1 && (slope_row % SX_BANKS != bank || 2 * (word / 128) + word % 2 == queue))
            continue;
          used[slope_row]++;
          plan_flip(2, row, col);
          picked++;
        end
        if (picked != 3) $fatal(1, "plan_limit: row %0d has %0d columns", row, picked);
      end
    end
  endfunction

  // Every row gets three errors whose slope rows share one bank, twice
  function automatic void plan_burst();
    for (int row = 0; row < SX_ROWS; row++) begin
      plan_flip(2, row, column_for_bank(row, 112, 9));
      plan_flip(2, row, column_for_bank(row, 400, 9));
      plan_flip(2, row, column_for_bank(row, 704, 9));
      plan_flip(4, row, column_for_bank(row, 160, 3));
      plan_flip(4, row, column_for_bank(row, 480, 3));
      plan_flip(4, row, column_for_bank(row, 800, 3));
    end
  endfunction

  function automatic void plan_miscorr();
    int    file;
    int    rows[6];
    int    used;
    int    errors[4];
    int    roots[3];
    string line;
    rows = '{7, 200, 333, 401, 450, 499};
    used = 0;
    file = $fopen({cases_dir, "/miscorr.txt"}, "r");
    tally.check("miscorr cases read", file != 0, "cannot open miscorr.txt");
    if (file == 0) return;
    while (used < 6 && $fgets(line, file) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %d %d", errors[0], errors[1], errors[2], errors[3],
                  roots[0], roots[1], roots[2]) != 7)
        continue;
      foreach (errors[e]) plan_flip(2, rows[used], errors[e]);
      used++;
    end
    $fclose(file);
    tally.check("miscorr cases read", used == 6, $sformatf("%0d patterns", used));
  endfunction

  function automatic int plan_bits();
    int total;
    total = 0;
    foreach (plan[key]) total += popcount256(plan[key]);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoded word source
  // ---------------------------------------------------------------------------
  function automatic void next_encoded(output bit [255:0] word, output bit sof);
    bit [255:0] data;
    int         src_sof;
    int         pushes;
    pushes = 0;
    while (enc_queue.size() == 0 && pushes < 4 * SX_SF_WORDS) begin
      sx_m_src_word(data, src_sof);
      sx_m_tx_push(data, src_sof, int'(CTRL_RESET));
      src_sof_queue.push_back(src_sof != 0);
      pushes++;
      while (sx_m_tx_pop(data) != 0) begin
        enc_queue.push_back(data);
        enc_sof_queue.push_back(src_sof_queue.pop_front());
      end
    end
    if (enc_queue.size() == 0) begin
      tally.check("model encoder output", 1'b0, "no word after 8160 pushes");
      word = '0;
      sof  = 1'b0;
      return;
    end
    word = enc_queue.pop_front();
    sof  = enc_sof_queue.pop_front();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the bench state
  // ---------------------------------------------------------------------------
  function automatic void reset_bench();
    sx_m_reset();
    foreach (valid_ring[index]) begin
      valid_ring[index]  = 1'b0;
      exp_pending[index] = 1'b0;
    end
    enc_queue.delete();
    enc_sof_queue.delete();
    src_sof_queue.delete();
    core_slots.delete();
    in_index        = 0;
    out_index       = 0;
    last_decoded_sf = -1;
    foreach (count[index]) count[index] = 0;
    expect_decoded = 0;
    expect_flushed = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Superframe decision
  // ---------------------------------------------------------------------------
  function automatic void decide(int ordinal, bit decode);
    bit [255:0] data;
    longint     index;
    int         slot;
    if (ordinal < 0 || !sf_first_index.exists(ordinal)) begin
      tally.check("decision for an open superframe", 1'b0, $sformatf("superframe %0d", ordinal));
      return;
    end
    sx_m_core_decide(int'(decode));
    sf_decode[ordinal] = decode;
    if (decode) expect_decoded++;
    else expect_flushed++;
    if (decode) last_decoded_sf = ordinal;
  endfunction

  // Model words in input order, as soon as the model has them
  function automatic void take_core_words();
    bit [255:0] data;
    int         slot;
    while (core_slots.size() != 0 && sx_m_core_pop(data) != 0) begin
      slot              = core_slots.pop_front();
      exp_word[slot]    = data;
      exp_pending[slot] = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output comparison
  // ---------------------------------------------------------------------------
  function automatic void check_output();
    int slot;
    int sf;
    bit match;
    slot = int'(out_index % TB_RING);
    sf   = exp_sf[slot];
    if (exp_pending[slot]) begin
      if (draining) tail_words++;
      else tally.check("decision before read-out", 1'b0, $sformatf("word %0d", out_index));
    end else begin
      match = sys_rx_data == exp_word[slot];
      compared++;
      if (sys_rx_sof == exp_sof[slot]) tally.pass("sys_rx_sof");
      else
        tally.check("sys_rx_sof", 1'b0, $sformatf("word %0d superframe %0d sof %0d expected %0d",
                                                  out_index, sf, sys_rx_sof, exp_sof[slot]));
      if (overload && sf >= 0 && sf_dropped.exists(sf) && sf_dropped[sf] != 0 && !match) begin
        excused_words++;
      end else if (match) begin
        tally.pass("words bit-exact");
      end else begin
        tally.check("words bit-exact", 1'b0,
                    $sformatf("word %0d superframe %0d word %0d cycle %0d, %s", out_index, sf,
                              sf >= 0 ? out_index - sf_first_index[sf] : -1, cycle,
                              diff_bits(sys_rx_data, exp_word[slot])));
        sf_mismatch[sf] = (sf_mismatch.exists(sf) ? sf_mismatch[sf] : 0) + 1;
      end
      if (sf >= 0 && sf_decode.exists(sf) && sf_decode[sf]) begin
        if (!sf_residual.exists(sf)) sf_residual[sf] = 0;
        sf_residual[sf] += popcount256(sys_rx_data ^ clean_word[slot]);
      end
    end
    out_index++;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  function automatic void collect_counters();
    int drops;
    drops = int'(itr_drop_cnt);
    count[CNT_DROPPED] += drops;
    if (drops != 0 && last_decoded_sf >= 0)
      sf_dropped[last_decoded_sf] = (sf_dropped.exists(last_decoded_sf) ?
                                     sf_dropped[last_decoded_sf] : 0) + drops;
    if (itr_skip) count[CNT_SKIPPED]++;
    if (itr_scan_valid) begin
      count[CNT_H_UNCORR] += itr_uncorr_h;
      count[CNT_S_UNCORR] += itr_uncorr_s;
    end
    if (itr_decoded) count[CNT_DECODED]++;
    if (itr_flushed) count[CNT_FLUSHED]++;
    for (int lane = 0; lane < DAT_LANES; lane++) begin
      if (!dat_done_valid[lane]) continue;
      if (dat_done_code[lane] == SX_CODE_HOR) begin
        if (dat_done_old[lane]) count[CNT_H_ONES]++;
        else count[CNT_H_ZEROS]++;
      end else begin
        if (dat_done_old[lane]) count[CNT_S_ONES]++;
        else count[CNT_S_ZEROS]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge
  // ---------------------------------------------------------------------------
  function automatic void tick();
    bit         active;
    int         ring_slot;
    int         slot;
    bit         exp_valid;
    bit         rst_next;
    bit         release_now;
    bit         next_valid;
    bit [255:0] next_data;
    bit [255:0] clean;
    bit         frame_start;
    bit         next_sfs;
    bit         next_end;
    bit         next_ok;
    longint     key;

    cycle     = cycle + 1;
    active    = rst_n;
    ring_slot = int'(cycle % TB_RING);

    // Reset
    if (!rst_n) begin
      if (!reset_seen) reset_bench();
      reset_seen = 1'b1;
      if (!sys_rx_valid) tally.pass("output quiet in reset");
      else tally.check("output quiet in reset", 1'b0, $sformatf("cycle %0d", cycle));
    end else begin
      if (reset_seen && force_first_word)
        tally.check("word at end of reset", aln_rx_valid, $sformatf("cycle %0d", cycle));
      reset_seen = 1'b0;
    end

    // Input sampled at this edge
    if (active) sx_m_edge(longint'(cycle), 0);
    valid_ring[ring_slot] = active && aln_rx_valid;
    if (active && aln_rx_valid) begin
      if (aln_rx_sf_end) decide(side_decision_sf, aln_rx_sf_ok);
      slot              = int'(in_index % TB_RING);
      exp_word[slot]    = aln_rx_data;
      clean_word[slot]  = side_clean;
      exp_sof[slot]     = 1'b0;
      exp_sf[slot]      = side_sf;
      exp_pending[slot] = 1'b0;
      if (side_sf >= 0) begin
        if (aln_rx_sfs) sf_first_index[side_sf] = in_index;
        sx_m_core_push_at(aln_rx_data);
        core_slots.push_back(slot);
        exp_pending[slot] = 1'b1;
        exp_sof[slot]     = aln_rx_sof;
      end
      in_index++;
    end
    if (active) take_core_words();

    // Output sampled at this edge
    if (rst_n) begin
      collect_counters();
      exp_valid = valid_ring[int'((cycle + TB_RING - SX_DAT_DELAY) % TB_RING)];
      if (sys_rx_valid == exp_valid) tally.pass("valid at SX_DAT_DELAY");
      else
        tally.check("valid at SX_DAT_DELAY", 1'b0, $sformatf("cycle %0d sys_rx_valid %0d",
                                                             cycle, sys_rx_valid));
      if (sys_rx_valid) check_output();
    end

    // Reset requests from the sequence
    rst_next    = rst_n;
    release_now = 1'b0;
    if (reset_request > 0) begin
      reset_left    = reset_request;
      reset_request = 0;
      rst_next      = 1'b0;
    end else if (reset_left > 0) begin
      reset_left = reset_left - 1;
      rst_next   = reset_left != 0 ? 1'b0 : 1'b1;
      release_now = reset_left == 0;
    end
    if (!rst_next) drive_open = 1'b0;

    // Next aligned word, with line stops
    if (stop_left > 0) begin
      next_valid = 1'b0;
      stop_left  = stop_left - 1;
    end else if (stop_resume) begin
      next_valid  = traffic_on && !traffic_done;
      stop_resume = 1'b0;
    end else begin
      next_valid = traffic_on && !traffic_done && pattern.next();
    end
    if (sf_hold_left > 0) begin
      next_valid   = 1'b0;
      sf_hold_left = sf_hold_left - 1;
    end
    if (release_now && force_first_word) next_valid = 1'b1;
    next_data        = '0;
    next_sfs         = 1'b0;
    next_end         = 1'b0;
    next_ok          = 1'b0;
    frame_start      = 1'b0;
    side_sf          = -1;
    side_decision_sf = -1;
    if (next_valid) begin
      next_encoded(clean, frame_start);
      next_data  = clean;
      side_clean = clean;

      // Decision for the superframe that just ended
      if (drive_open && drive_word == SX_SF_WORDS) begin
        next_end         = 1'b1;
        next_ok          = !flush_plan.exists(drive_sf);
        side_decision_sf = drive_sf;
        drive_open       = 1'b0;
        if (drive_sf >= superframes) traffic_done = 1'b1;
      end

      // Superframe start on MFAS[1:0] = 0
      if (frame_start && !drive_open && rst_next && clean[201:200] == 2'b00 && !traffic_done) begin
        next_sfs   = 1'b1;
        drive_open = 1'b1;
        sf_hold_left = sf_hold;
        drive_word = 0;
        drive_sf   = sf_count;
        sf_count   = sf_count + 1;
      end

      // Channel
      if (drive_open) begin
        side_sf = drive_sf;
        if (drive_sf >= clean_superframes && ber > 0.0)
          channel_bits += longint'(sx_m_bsc_word(next_data, ber));
        key = longint'(drive_sf) * TB_SF_KEY + drive_word;
        if (plan.exists(key)) begin
          next_data    = next_data ^ plan[key];
          planned_bits += popcount256(plan[key]);
        end
        if (ones_plan.exists(drive_sf) && drive_word >= 1896 && drive_word <= 1903) next_data = '1;
        word_edge[drive_word] = longint'(cycle) + 1;
        if (hold_cycles.exists(key)) begin
          stop_left   = int'(hold_cycles[key]);
          stop_resume = 1'b1;
        end
        if (hold_ref.exists(key)) begin
          stop_left   = int'(word_edge[hold_ref[key]] + hold_gap[key] - longint'(cycle) - 2);
          stop_resume = 1'b1;
          tally.check("stop plan reachable", stop_left >= 0,
                      $sformatf("superframe %0d word %0d hold %0d", drive_sf, drive_word, stop_left));
          if (stop_left < 0) stop_left = 0;
        end
        drive_word = drive_word + 1;
      end
    end

    rst_n         <= rst_next;
    aln_rx_valid  <= next_valid;
    aln_rx_data   <= next_data;
    aln_rx_sof    <= next_valid && frame_start && drive_open;
    aln_rx_sfs    <= next_sfs;
    aln_rx_sf_end <= next_end;
    aln_rx_sf_ok  <= next_ok;
  endfunction

  always @(posedge clk) begin
    tick();
    if (cycle > watchdog) begin
      tally.check("watchdog", 1'b0, $sformatf("%0d cycles", watchdog));
      tally.finish();
    end
  end

  // ---------------------------------------------------------------------------
  // Final checks
  // ---------------------------------------------------------------------------
  task automatic final_checks();
    longint model_count;
    bit     comparable;
    longint noisy;
    longint residual;
    longint after_ones;

    // A refused correction leaves the model, which never refuses, so only the
    // superframe counts stay comparable after one.
    comparable = !(overload && count[CNT_DROPPED] != 0);
    for (int index = 0; index < CNT_RX_COUNT; index++) begin
      model_count = sx_m_counter(index);
      if (comparable || index >= CNT_FLUSHED)
        tally.check({"counter ", counter_name(index)}, count[index] == model_count,
                    $sformatf("dut %0d model %0d", count[index], model_count));
      $display("%-14s dut %12s model %12s", counter_name(index), $sformatf("%0d", count[index]),
               $sformatf("%0d", model_count));
    end

    if (test_name == "burst") begin
      tally.check("planned errors sent", planned_bits == longint'(plan_bits()),
                  $sformatf("%0d of %0d", planned_bits, plan_bits()));
      tally.check("burst refusals counted", count[CNT_DROPPED] != 0,
                  $sformatf("%0d refused", count[CNT_DROPPED]));
      $display("words differing from the model in superframes with refusals: %0d", excused_words);
      foreach (sf_dropped[sf]) $display("superframe %0d: %0d refused", sf, sf_dropped[sf]);
    end else if (test_name == "limit") begin
      tally.check("planned errors sent", planned_bits == longint'(plan_bits()),
                  $sformatf("%0d of %0d", planned_bits, plan_bits()));
      tally.check("refusals counted", count[CNT_DROPPED] != 0,
                  $sformatf("%0d refused", count[CNT_DROPPED]));
      limit_checks();
    end else if (test_name != "ones") begin
      tally.check("no refused correction", count[CNT_DROPPED] == 0,
                  $sformatf("%0d refused", count[CNT_DROPPED]));
    end
    if (test_name == "bank" || test_name == "miscorr")
      tally.check("planned errors sent", planned_bits == longint'(plan_bits()),
                  $sformatf("%0d of %0d", planned_bits, plan_bits()));
    if (test_name == "flush")
      tally.check("flushes seen", expect_flushed == flush_plan.size(),
                  $sformatf("%0d", expect_flushed));
    if (expect_stop_flushed >= 0)
      tally.check("stopped superframes flushed", count[CNT_FLUSHED] == expect_stop_flushed &&
                  sx_m_counter(CNT_FLUSHED) == expect_stop_flushed, $sformatf(
                  "dut %0d model %0d planned %0d", count[CNT_FLUSHED], sx_m_counter(CNT_FLUSHED),
                  expect_stop_flushed));
    if (test_name == "stoplim")
      tally.check("cut schedules skipped", count[CNT_SKIPPED] != 0,
                  $sformatf("%0d skipped", count[CNT_SKIPPED]));

    noisy      = 0;
    residual   = 0;
    after_ones = 0;
    foreach (sf_residual[sf]) begin
      if (ones_plan.exists(sf)) continue;
      if (sf >= clean_superframes) noisy++;
      residual += sf_residual[sf];
      if (ones_plan.size() != 0 && sf > 2) after_ones += sf_residual[sf];
    end
    if (test_name == "ones")
      tally.check("clean traffic after ones columns", after_ones == 0,
                  $sformatf("%0d residual bits", after_ones));
    if (test_name == "ber" || test_name == "gaps" || test_name == "flush" || test_name == "limit")
      tally.check("zero residual errors", residual == 0, $sformatf("%0d bits", residual));
    $display("decoded superframes %0d, at BER %g %0d, channel bit errors %0d, residual bits %0d",
             expect_decoded, ber, noisy, channel_bits, residual);
    if (test_name == "ber" || test_name == "gaps")
      $display("target 4 (%s): %s, %0d refused corrections at DEC_ENGINES %0d", target_name,
               verdict(count[CNT_DROPPED] == 0), count[CNT_DROPPED], DEC_ENGINES);

    foreach (sf_mismatch[sf])
      $display("superframe %0d: %0d words differ from the model", sf, sf_mismatch[sf]);
    tally.check("words compared", compared > 0, "");
    $display("compared %0d words, %0d undecided tail words, %0d excused", compared, tail_words,
             excused_words);
  endtask

  // Offers at the room limits of admission, as the bound checker counted them
  task automatic limit_checks();
    int admitted[4];
    int refused[4];
    for (int check = 0; check < 4; check++) begin
      admitted[check] = u_dut.u_itr.u_adm.u_sx_itr_adm_chk.edge_admitted[check];
      refused[check]  = u_dut.u_itr.u_adm.u_sx_itr_adm_chk.edge_refused[check];
    end
    tally.check("FIFO room limit reached on both sides", admitted[0] > 0 && refused[0] > 0,
                $sformatf("%0d admitted, %0d refused", admitted[0], refused[0]));
    tally.check("flip queue room limit reached on both sides", admitted[2] > 0 && refused[2] > 0,
                $sformatf("%0d admitted, %0d refused", admitted[2], refused[2]));
    $display("offers at the limits (admitted, refused): FIFO room %0d %0d, FIFO push limit %0d %0d, flip queue room %0d %0d, flip queue push limit %0d %0d",
             admitted[0], refused[0], admitted[1], refused[1], admitted[2], refused[2],
             admitted[3], refused[3]);
    $display("least time left at an offer: %0d", u_dut.u_itr.u_sx_itr_chk.least_left);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    tally = new();
    configure();
    pattern = new(pattern_kind);
    rng     = new(seed);
    foreach (count[index]) count[index] = 0;
    last_decoded_sf = -1;

    sx_m_init_params(ITERATIONS, DEC_ENGINES);
    sx_m_src_seed(longint'(seed));
    sx_m_bsc_seed(longint'(seed ^ 64'h5BD1_E995_0000_0002));
    case (test_name)
      "bank":    plan_bank();
      "burst":   plan_burst();
      "limit":   plan_limit(10, 5);
      "miscorr": plan_miscorr();
      default:   ;
    endcase

    aln_rx_valid  = 1'b0;
    aln_rx_data   = '0;
    aln_rx_sof    = 1'b0;
    aln_rx_sfs    = 1'b0;
    aln_rx_sf_end = 1'b0;
    aln_rx_sf_ok  = 1'b0;
    csr_rx_bypass = 1'b0;
    reset_left    = 8;
    traffic_on    = 1'b1;

    // Give the asynchronous reset a falling edge before the first clock edge
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;

    if (test_name == "reset") begin
      repeat (2 * SX_SF_MAX_CYCLES + rng.below(SX_SF_WORDS)) @(posedge clk);
      reset_request = 12;
    end

    while (!traffic_done) @(posedge clk);
    draining = 1'b1;
    repeat (SX_DAT_DELAY + 2 * SX_SF_MAX_CYCLES) @(posedge clk);
    final_checks();
    tally.finish();
  end

endmodule
