// =============================================================================
// sx_top_tb.sv : sx_top encode, channel and decode loop
// =============================================================================

module sx_top_tb;

  import sx_tb_pkg::*;

  parameter int ITERATIONS  = 4;
  parameter int DEC_ENGINES = 4;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  logic [255:0] line_rx_data;
  logic         line_rx_valid;
  logic [255:0] sys_rx_data;
  logic         sys_rx_valid;
  logic         sys_rx_sof;
  logic [255:0] sys_tx_data;
  logic         sys_tx_valid;
  logic         sys_tx_sof;
  logic [255:0] line_tx_data;
  logic         line_tx_valid;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  sx_top #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_rx_data (line_rx_data),
      .line_rx_valid(line_rx_valid),
      .sys_rx_data  (sys_rx_data),
      .sys_rx_valid (sys_rx_valid),
      .sys_rx_sof   (sys_rx_sof),
      .sys_tx_data  (sys_tx_data),
      .sys_tx_valid (sys_tx_valid),
      .sys_tx_sof   (sys_tx_sof),
      .line_tx_data (line_tx_data),
      .line_tx_valid(line_tx_valid),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The model keeps its own drain table, so its SX_HALF is checked against
  // the one the RTL takes from sx_params.vh
  localparam int TB_RTL_HALF = (SX_ROWS + DEC_ENGINES - 1) / DEC_ENGINES +
      int'(SX_HALF_DRAIN_TABLE[8*(DEC_ENGINES-1)+:8]);

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string           test_name;
  string           target_name;
  string           cases_dir;
  string           case_name;
  int              pattern_kind;
  int              superframes;
  int              clean_superframes;
  int              byte_offset;
  real             ber;
  longint unsigned seed;
  longint unsigned watchdog;
  real             curve_ber       [$];
  int              curve_span;
  int              stop_cycles;
  bit              compare_alarms;
  bit              row_burst;
  bit              row_cut;
  bit              row_case;
  bit              alternate;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  sx_tally         tally;
  sx_channel       channel;
  sx_apb_master    apb;
  sx_valid_pattern pattern;
  sx_rng           rng;

  longint unsigned cycle;
  bit        [1:0] sync;
  bit              reset_seen;
  bit              traffic_on;
  bit              draining;
  bit              force_first_word;
  bit              track_residual;
  bit              toggle_writes;
  bit              fas_emulation;
  bit              burst_test;
  longint          src_words_left;

  bit        [31:0] ctrl_q;
  bit        [31:0] lof_q;

  // Source pauses and timed writes, keyed by source word index
  longint          src_issued;
  longint          src_edge        [TB_RING];
  int              tx_hold_left;
  bit              tx_resume;
  longint          hold_cycles     [longint];
  longint          hold_ref        [longint];
  longint          hold_gap        [longint];
  bit       [31:0] write_at_word   [longint];
  bit        [1:0] edge_mask       [longint];
  longint          rx_start_plan   [int];
  longint          rx_start_seen   [int];
  bit              late_plan       [int];
  bit              parity_plan     [int];
  longint          parity_halves   [int];
  longint          planned_writes;
  longint          edge_writes;
  longint          edge_hits;
  longint          active_edge;
  longint          reset_end_edge;
  longint          done_edge       [string];
  longint          expect_tx_late;
  longint          expect_flushed;

  bit              rx_valid_ring   [TB_RING];
  bit              tx_valid_ring   [TB_RING];

  // Transmit side positions
  longint          src_index;
  longint          src_frame_word;
  longint          src_frames;
  longint          first_sof;
  longint          tx_index;
  longint          tx_sf_start;
  int              tx_sf;
  int              tx_sf_count;
  longint          first_sf_start;
  bit              toggle_due;

  bit      [255:0] ref_word        [TB_REF_RING];
  int              ref_sf          [TB_REF_RING];
  int              ref_sf_word     [TB_REF_RING];

  // Receive side positions
  longint          rx_index;
  longint          out_index;
  longint          tail_words;
  longint          tx_tail_words;
  longint          compared_rx;
  longint          compared_tx;
  longint          burst_mismatch;
  longint          sof_misplaced;
  longint          ctrl_writes;
  longint          planned_bits;

  // Planned errors and per-superframe results
  bit      [255:0] plan            [longint];
  int              slip_plan       [int];
  longint          sf_residual     [int];
  longint          sf_words        [int];
  longint          sf_sofs         [int];
  longint          sf_channel      [int];
  real             sf_ber          [int];
  bit              burst_sf        [int];
  longint          sf_mismatch     [int];
  longint          sf_first_residual[int];
  longint          sf_model_residual[int];
  longint          sf_extra_residual[int];
  longint          row_first_extra;
  string           row_residual;
  string           row_extra;

  // Errors of the row burst or of a case file, as (row, column)
  int              burst_rows      [$];
  int              burst_cols      [$];

  // Source edges kept for the schedule check, keyed by source word index
  longint          watch_edge      [longint];

  // Counter polls, one for each errored superframe of the long run
  int              poll_sf         [$];
  longint          poll_last       [CNT_COUNT];
  longint          poll_model_last [CNT_COUNT];
  longint          poll_count;
  longint          poll_refused_sf;
  int              poll_drop_sf;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  function automatic longint unsigned named_seed(string name);
    case (name)
      "loop":       return 64'h0000_5358_1001;
      "fas_emul":   return 64'h0000_5358_1002;
      "slip":       return 64'h0000_5358_1003;
      "burst":      return 64'h0000_5358_1004;
      "bank":       return 64'h0000_5358_1005;
      "miscorr":    return 64'h0000_5358_1006;
      "toggle":     return 64'h0000_5358_1007;
      "reset":      return 64'h0000_5358_1008;
      "gaps":       return 64'h0000_5358_1009;
      "bercurve":   return 64'h0000_5358_100A;
      "txlate":     return 64'h0000_5358_100B;
      "linestop":   return 64'h0000_5358_100C;
      "stoplim":    return 64'h0000_5358_100D;
      "ctrledge":   return 64'h0000_5358_100E;
      "rowburst":   return 64'h0000_5358_100F;
      "rowhalf":    return 64'h0000_5358_1010;
      "droprun":    return 64'h0000_5358_1011;
      "refuse":     return 64'h0000_5358_1012;
      "refusehalf": return 64'h0000_5358_1013;
      default:      return 64'h0000_5358_10FF;
    endcase
  endfunction

  function automatic void configure();
    string pattern_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "loop";
    if (!$value$plusargs("TARGET_NAME=%s", target_name)) target_name = "tb-top";
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "";
    if (!$value$plusargs("PATTERN=%s", pattern_name)) pattern_name = "nominal";
    if (!$value$plusargs("SF=%d", superframes)) superframes = 8;
    if (!$value$plusargs("CLEAN=%d", clean_superframes)) clean_superframes = 0;
    if (!$value$plusargs("OFFSET=%d", byte_offset)) byte_offset = 13;
    if (!$value$plusargs("BER=%f", ber)) ber = 0.0;
    if (!$value$plusargs("SEED=%d", seed)) seed = named_seed(test_name);
    if (!$value$plusargs("SPAN=%d", curve_span)) curve_span = 10;
    if (!$value$plusargs("STOP=%d", stop_cycles)) stop_cycles = 3000;
    poll_drop_sf   = -1;
    track_residual = 1'b1;
    case (test_name)
      "loop": begin
        if (clean_superframes == 0) clean_superframes = superframes / 2;
        if (ber == 0.0) ber = 1.0e-3;
      end
      "fas_emul": fas_emulation = 1'b1;
      "slip": begin
        track_residual = 1'b0;
        if (superframes < 20) superframes = 20;
      end
      "burst": burst_test = 1'b1;
      "toggle": begin
        toggle_writes  = 1'b1;
        track_residual = 1'b0;
        pattern_name   = "maxgap";
      end
      "reset": begin
        track_residual   = 1'b0;
        force_first_word = 1'b1;
      end
      "bercurve": begin
        curve_ber  = '{1.0e-4, 2.0e-4, 5.0e-4, 1.0e-3, 2.0e-3, 3.0e-3, 4.0e-3};
        clean_superframes = 2;
        superframes = clean_superframes + curve_span * curve_ber.size();
      end
      "txlate": begin
        track_residual = 1'b0;
        compare_alarms = 1'b1;
        pattern_name   = "full";
        superframes    = 14;
      end
      "linestop": begin
        track_residual    = 1'b0;
        compare_alarms    = 1'b1;
        superframes       = 6;
        clean_superframes = 2;
        ber               = 1.0e-3;
      end
      "stoplim": begin
        track_residual    = 1'b0;
        compare_alarms    = 1'b1;
        pattern_name      = "full";
        superframes       = 14;
        clean_superframes = 2;
        ber               = 1.0e-3;
      end
      "ctrledge": begin
        track_residual    = 1'b0;
        compare_alarms    = 1'b1;
        pattern_name      = "maxgap";
        superframes       = 10;
        clean_superframes = 1;
        ber               = 1.0e-3;
      end
      "rowburst", "rowhalf", "refuse", "refusehalf": begin
        row_burst      = 1'b1;
        row_cut        = test_name == "rowhalf" || test_name == "refusehalf";
        row_case       = test_name == "refuse" || test_name == "refusehalf";
        compare_alarms = 1'b1;
        pattern_name   = "full";
        superframes    = 6;
        ber            = 0.0;
      end
      "droprun": begin
        alternate      = 1'b1;
        pattern_name   = "full";
        if (clean_superframes == 0) clean_superframes = 2;
        if (ber == 0.0) ber = 1.0e-3;
      end
      default: ;
    endcase

    pattern_kind   = pattern_code(pattern_name);
    src_words_left = longint'(SX_SF_WORDS) * (superframes + 2) + SX_SF_WORDS / 2;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) begin
      watchdog = 64'(src_words_left) * 14 / 10 + 4 * SX_D + 20000;
      if (compare_alarms) watchdog = watchdog + 64'(superframes) * 6000 + 64'(stop_cycles);
      if (test_name == "reset") watchdog = watchdog + 2 * SX_D;
    end

    $display("test %s seed 0x%0h pattern %s superframes %0d ber %g offset %0d",
             test_name, seed, pattern_name, superframes, ber, byte_offset);
  endfunction

  // Channel bit error rate for line superframe ordinal
  function automatic real ber_for(int ordinal);
    int point;
    if (ordinal < clean_superframes) return 0.0;
    if (alternate && ((ordinal - clean_superframes) % 2 != 0 || ordinal >= superframes)) return 0.0;
    if (curve_ber.size() != 0) begin
      point = (ordinal - clean_superframes) / curve_span;
      if (point >= curve_ber.size()) point = curve_ber.size() - 1;
      return curve_ber[point];
    end
    return ber;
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

  // Rows base + m * stride, one error each, crossing into one slope bank
  function automatic void plan_row_set(int ordinal, int base, int stride, int count, int bank,
                                       int errors);
    int row;
    for (int m = 0; m < count; m++) begin
      row = base + m * stride;
      for (int e = 0; e < errors; e++) plan_flip(ordinal, row, column_for_bank(row, 96 + 288 * e, bank));
    end
  endfunction

  // Four errors in one row, one in each of four slope rows spaced by step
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

  function automatic void plan_burst();
    for (int row = 0; row < SX_ROWS; row++) begin
      plan_flip(2, row, column_for_bank(row, 112, 9));
      plan_flip(2, row, column_for_bank(row, 400, 9));
      plan_flip(2, row, column_for_bank(row, 704, 9));
    end
    burst_sf[2] = 1'b1;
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

  // Ten errors in rows 440 to 447, at most three in any horizontal row, so
  // that the first horizontal half-iteration corrects all of them
  function automatic void plan_row_burst();
    for (int index = 0; index < TB_ROW_ERRORS; index++) begin
      burst_rows.push_back(TB_ROW_ROWS[index]);
      burst_cols.push_back(TB_ROW_COLS[index]);
      plan_flip(TB_ROW_SF, TB_ROW_ROWS[index], TB_ROW_COLS[index]);
    end
  endfunction

  // Errors of refuse_<case>.txt, one row and column a line, in the same
  // superframe as the row burst
  function automatic void plan_row_case();
    int    file;
    int    row;
    int    col;
    int    line_number;
    int    unparsed;
    string name;
    string line;
    name = {cases_dir, "/refuse_", case_name, ".txt"};
    file = case_name == "" ? 0 : $fopen(name, "r");
    tally.check("case file read", file != 0, $sformatf("cannot open %s", name));
    if (file == 0) return;
    line_number = 0;
    unparsed    = 0;
    while ($fgets(line, file) > 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if ($sscanf(line, "%d %d", row, col) != 2 || row < 0 || row >= SX_ROWS || col < 0 ||
          col >= SX_CODE_LEN) begin
        tally.check("case file lines parsed", 1'b0, $sformatf("%s line %0d: %s", name,
                                                              line_number, line));
        unparsed++;
        continue;
      end
      burst_rows.push_back(row);
      burst_cols.push_back(col);
      plan_flip(TB_ROW_SF, row, col);
    end
    $fclose(file);
    tally.check("case file read", burst_rows.size() != 0 && unparsed == 0,
                $sformatf("%s: %0d errors, %0d lines not parsed", name, burst_rows.size(),
                          unparsed));
    $display("case %s: %0d errors in superframe %0d", case_name, burst_rows.size(), TB_ROW_SF);
  endfunction

  function automatic int plan_bits();
    int count;
    count = 0;
    foreach (plan[key]) count += popcount256(plan[key]);
    return count;
  endfunction

  // One-byte slips in frames 0 to 3 of widely spaced superframes
  function automatic void plan_slips();
    slip_plan[2]  = 0;
    slip_plan[7]  = 1;
    slip_plan[12] = 2;
    slip_plan[17] = 3;
  endfunction

  // ---------------------------------------------------------------------------
  // Source pauses and timed writes
  // ---------------------------------------------------------------------------
  // The source ends inside its last superframe, which is therefore late on
  // transmit and flushed on receive, so it is added to each expected count.
  // These tests hold the source until the end of reset, so source word 0 is
  // the first word sampled and opens transmit superframe 0.
  //
  // Source word w of transmit superframe m has index 2,040·m + w. It is sampled
  // on line_rx D_enc + 1 edges after sys_tx and becomes word w − 1 of receive
  // superframe m, because the aligner takes the channel offset of 13 bytes.
  function automatic longint sf_index(int sf, int word);
    return longint'(sf) * SX_SF_WORDS + word;
  endfunction

  // Resume with the word after index, sampled gap edges after word ref_index
  function automatic void plan_resume(longint index, longint ref_index, longint gap);
    hold_ref[index] = ref_index;
    hold_gap[index] = gap;
  endfunction

  function automatic void plan_txlate();
    longint span;
    int     late_sfs[3];
    int     parity_sfs[5];
    late_sfs   = '{2, 6, 10};
    parity_sfs = '{3, 4, 7, 8, 11};
    span = sx_m_limit("SX_TX_LATE_SPAN");
    write_at_word[0] = 32'h3;
    hold_cycles[sf_index(2, 1000)] = 2000;
    plan_resume(sf_index(4, 1000), sf_index(4, 119), span - (2039 - 1001));
    plan_resume(sf_index(6, 1000), sf_index(6, 119), span + 1 - (2039 - 1001));
    hold_cycles[sf_index(8, 1000)] = SX_SF_MAX_CYCLES - SX_SF_WORDS;
    foreach (late_sfs[index]) late_plan[late_sfs[index]] = 1'b1;
    foreach (parity_sfs[index]) parity_plan[parity_sfs[index]] = 1'b1;
    write_at_word[sf_index(9, 1000)] = 32'h2;
    hold_cycles[sf_index(10, 1000)] = 2000;
    write_at_word[sf_index(10, 500)] = 32'h3;
    expect_tx_late = 3 + 1;
  endfunction

  function automatic void plan_linestop();
    hold_cycles[sf_index(4, 0)] = stop_cycles;
    expect_flushed = 1 + 1;
  endfunction

  // Receive superframes 3 to 11, in edges from t0: a decision one edge before
  // and at the flush point, a stop inside, one half-iteration left and a
  // schedule without its final scan.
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

    plan_resume(sf_index(4, 0), sf_index(3, 1), flush - 1);
    plan_resume(sf_index(6, 0), sf_index(5, 1), flush);
    hold_cycles[sf_index(7, 51)] = 3000;

    left = half + scan + 20;
    plan_resume(sf_index(9, 51), sf_index(9, 1), deadline - tail - left - (SX_SF_WORDS - 52));

    left = 2 * ITERATIONS * half + scan / 2;
    plan_resume(sf_index(12, 0), sf_index(11, 1), deadline - latency - left);
    expect_flushed = 2 + 1;
  endfunction

  // The line stops after the last word of the superframe until
  // t0 + SX_RX_DEADLINE - SX_RX_START_LAT - SX_HALF, which leaves it one
  // half-iteration and no scan
  function automatic void plan_row_cut();
    longint deadline;
    longint latency;
    longint half;
    deadline = sx_m_limit("SX_RX_DEADLINE");
    latency  = sx_m_limit("SX_RX_START_LAT");
    half     = sx_m_limit("SX_HALF");
    plan_resume(sf_index(TB_ROW_SF + 1, 0), sf_index(TB_ROW_SF, 1), deadline - latency - half);
    watch_edge[sf_index(TB_ROW_SF, 1)]     = -1;
    watch_edge[sf_index(TB_ROW_SF + 1, 0)] = -1;
    watch_edge[sf_index(TB_ROW_SF + 1, 1)] = -1;
  endfunction

  // CTRL writes completing one edge before, at and after the capture edges,
  // from the first source word at the maximal gapping pattern
  function automatic void plan_ctrledge(longint first_edge);
    longint tx_start;
    longint rx_start;
    for (int sf = 2; sf < superframes; sf++) begin
      tx_start = first_edge + longint'(SX_SF_MAX_CYCLES) * sf;
      rx_start = tx_start + 1 + SX_D_ENC + 1;
      edge_mask[tx_start + 1 + (sf % 3) - 1]       = 2'b01;
      edge_mask[rx_start + 3 + ((sf + 1) % 3) - 1] = 2'b10;
      rx_start_plan[sf] = rx_start;
      planned_writes += 2;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Counter polls of the long run
  // ---------------------------------------------------------------------------
  function automatic void poll_counters(int sf);
    for (int index = 0; index <= CNT_DROPPED; index++)
      apb.read(ADDR_CNT + 12'(4 * index), $sformatf("poll_%0d", index));
    apb.read(ADDR_ALARM, "poll_alarm");
    poll_sf.push_back(sf);
  endfunction

  function automatic longint correction_sum(longint count[CNT_COUNT]);
    return count[CNT_H_ONES] + count[CNT_H_ZEROS] + count[CNT_S_ONES] + count[CNT_S_ZEROS];
  endfunction

  // Counter increments since the previous poll, all from one superframe
  function automatic void poll_done();
    longint dut_delta[CNT_COUNT];
    longint model_delta[CNT_COUNT];
    longint value;
    int     sf;
    bit     drop_alarm;

    sf = poll_sf.pop_front();
    foreach (dut_delta[index]) begin
      dut_delta[index]   = 0;
      model_delta[index] = 0;
    end
    for (int index = 0; index <= CNT_DROPPED; index++) begin
      value                  = longint'(apb.rdata[$sformatf("poll_%0d", index)]);
      dut_delta[index]       = value - poll_last[index];
      poll_last[index]       = value;
      value                  = sx_m_counter(index);
      model_delta[index]     = value - poll_model_last[index];
      poll_model_last[index] = value;
    end

    poll_count++;
    if (dut_delta[CNT_DROPPED] != 0) poll_refused_sf++;

    tally.check("no refusal in any superframe", dut_delta[CNT_DROPPED] == 0,
                $sformatf("seed 0x%0h superframe %0d cycle %0d: expected 0 refused, got %0d",
                          seed, sf, cycle, dut_delta[CNT_DROPPED]));
    if (dut_delta[CNT_DROPPED] != 0)
      $display("superframe %0d: %0d refused, %0d corrections, %0d channel bit errors", sf,
               dut_delta[CNT_DROPPED], correction_sum(dut_delta),
               sf_channel.exists(sf) ? sf_channel[sf] : 0);
    tally.check("corrections equal the model",
                correction_sum(dut_delta) == correction_sum(model_delta),
                $sformatf("seed 0x%0h superframe %0d cycle %0d: expected %0d corrections, got %0d",
                          seed, sf, cycle, correction_sum(model_delta), correction_sum(dut_delta)));

    // DROP is sticky, so only its first appearance is reported
    drop_alarm = apb.rdata["poll_alarm"][ALARM_DROP];
    if (!drop_alarm) begin
      tally.pass("ALARM.DROP clear at every read");
    end else if (poll_drop_sf < 0) begin
      poll_drop_sf = sf;
      tally.check("ALARM.DROP clear at every read", 1'b0, $sformatf(
                  "seed 0x%0h superframe %0d cycle %0d: expected DROP clear, got ALARM 0x%h", seed,
                  sf, cycle, apb.rdata["poll_alarm"]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the bench state
  // ---------------------------------------------------------------------------
  function automatic void reset_bench();
    sx_m_reset();
    foreach (rx_valid_ring[index]) begin
      rx_valid_ring[index] = 1'b0;
      tx_valid_ring[index] = 1'b0;
    end
    channel.clear(byte_offset);
    ctrl_q         = CTRL_RESET;
    lof_q          = LOF_RESET;
    src_index      = 0;
    src_frame_word = -1;
    first_sof      = -1;
    tx_index       = 0;
    tx_sf          = -1;
    tx_sf_start    = 0;
    first_sf_start = -1;
    rx_index       = 0;
    out_index      = 0;
    toggle_due     = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit side word tracking and channel
  // ---------------------------------------------------------------------------
  function automatic bit carry_tx_word(input bit [255:0] word, output bit [255:0] rx_word);
    longint frame_word;
    longint key;
    int     sf_word;
    int     slot;
    bit     [255:0] flips;
    longint errors_before;

    frame_word = (first_sof < 0 || tx_index < first_sof) ? -1 : (tx_index - first_sof) % SX_FRAME_WORDS;

    // Superframe start on MFAS[1:0] = 0
    if (frame_word == 0 && word[201:200] == 2'b00) begin
      tx_sf       = tx_sf_count;
      tx_sf_count = tx_sf_count + 1;
      tx_sf_start = tx_index;
      if (first_sf_start < 0) first_sf_start = tx_index;
      sf_ber[tx_sf] = ber_for(tx_sf);
      channel.ber   = sf_ber[tx_sf];
    end
    sf_word = (tx_sf >= 0 && tx_index - tx_sf_start < SX_SF_WORDS) ? int'(tx_index - tx_sf_start) : -1;

    // Planned errors and slips
    flips = '0;
    if (sf_word >= 0) begin
      key = longint'(tx_sf) * TB_SF_KEY + sf_word;
      if (plan.exists(key)) begin
        flips = plan[key];
        planned_bits += popcount256(flips);
      end
      if (slip_plan.exists(tx_sf) && sf_word == slip_plan[tx_sf] * SX_FRAME_WORDS + 200) begin
        channel.slip      = (slip_plan[tx_sf] % 2 == 0) ? -1 : 1;
        channel.slip_byte = 5;
      end
      if (toggle_writes && sf_word == 1000) toggle_due = 1'b1;
      if (alternate && sf_word == TB_POLL_WORD && sf_ber.exists(tx_sf - 2) &&
          sf_ber[tx_sf - 2] > 0.0)
        poll_counters(tx_sf - 2);
    end

    // FEC fields of planned late superframes are zero, the others carry parity
    if (sf_word >= 0 && (late_plan.exists(tx_sf) || parity_plan.exists(tx_sf))) begin
      for (int half = 2 * sf_word; half < 2 * sf_word + 2; half++) begin
        if (half % SX_OTU_ROW_HALVES < SX_INFO_HALVES) continue;
        if (late_plan.exists(tx_sf))
          tally.check("late FEC fields zero", (half % 2 == 0 ? word[255:128] : word[127:0]) == '0,
                      $sformatf("superframe %0d word %0d", tx_sf, sf_word));
        else if ((half % 2 == 0 ? word[255:128] : word[127:0]) != '0)
          parity_halves[tx_sf] = (parity_halves.exists(tx_sf) ? parity_halves[tx_sf] : 0) + 1;
      end
    end

    slot                 = int'(tx_index % TB_REF_RING);
    ref_word[slot]       = word;
    ref_sf[slot]         = sf_word >= 0 ? tx_sf : -1;
    ref_sf_word[slot]    = sf_word;
    errors_before        = longint'(channel.bit_errors);
    carry_tx_word        = channel.carry(word, int'(frame_word), flips, rx_word);
    if (sf_word >= 0) begin
      if (!sf_channel.exists(tx_sf)) sf_channel[tx_sf] = 0;
      sf_channel[tx_sf] += longint'(channel.bit_errors) - errors_before;
    end
    tx_index = tx_index + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive side comparison
  // ---------------------------------------------------------------------------
  function automatic void check_rx_word();
    bit [255:0] expected;
    int         expected_sof;
    int         got;
    bit         match;
    int         slot;
    int         sf;
    int         sf_word;
    bit [255:0] model_diff;
    bit [255:0] extra;

    got = sx_m_rx_pop(expected, expected_sof);
    sf  = -1;
    if (out_index >= 1) begin
      slot    = int'((out_index - 1) % TB_REF_RING);
      sf      = ref_sf[slot];
      sf_word = ref_sf_word[slot];
    end

    if (got == 0) begin
      if (draining) tail_words++;
      else tally.check("rx model word ready", 1'b0, $sformatf("sys_rx word %0d", out_index));
    end else begin
      match = expected == sys_rx_data;
      compared_rx++;
      if ((expected_sof != 0) == sys_rx_sof) tally.pass("sys_rx_sof");
      else
        tally.check("sys_rx_sof", 1'b0, $sformatf("word %0d sof %0d expected %0d", out_index,
                                                  sys_rx_sof, expected_sof));
      if (burst_test && sf >= 0 && burst_sf.exists(sf) && !match) burst_mismatch++;
      else if (match) tally.pass("rx words bit-exact");
      else
        tally.check("rx words bit-exact", 1'b0,
                    $sformatf("word %0d line superframe %0d word %0d cycle %0d, %s", out_index, sf,
                              sf >= 0 ? sf_word : -1, cycle, diff_bits(sys_rx_data, expected)));
      if (!match) sf_mismatch[sf] = (sf_mismatch.exists(sf) ? sf_mismatch[sf] : 0) + 1;
    end

    if (out_index >= 1 && sf >= 0 && sf_word == 0 && !rx_start_seen.exists(sf))
      rx_start_seen[sf] = longint'(cycle) - SX_D;

    // Residual errors against the transmitted word
    if (track_residual && out_index >= 1) begin
      if (sf >= 0) begin
        if (!sf_words.exists(sf)) begin
          sf_words[sf]    = 0;
          sf_sofs[sf]     = 0;
          sf_residual[sf] = 0;
        end
        sf_words[sf]++;
        if (sys_rx_sof && sf_word % SX_FRAME_WORDS == 0) sf_sofs[sf]++;
        if (sf_residual[sf] == 0 && sys_rx_data != ref_word[slot])
          sf_first_residual[sf] = longint'(cycle);
        if (row_burst && sf == TB_ROW_SF) note_row_residual(sf_word, sys_rx_data ^ ref_word[slot]);
        sf_residual[sf] += popcount256(sys_rx_data ^ ref_word[slot]);

        // Residual bits of the model, and those of the DUT where the model has none
        if (got != 0) begin
          model_diff = expected ^ ref_word[slot];
          extra      = (sys_rx_data ^ ref_word[slot]) & ~model_diff;
          sf_model_residual[sf] = (sf_model_residual.exists(sf) ? sf_model_residual[sf] : 0) +
              popcount256(model_diff);
          sf_extra_residual[sf] = (sf_extra_residual.exists(sf) ? sf_extra_residual[sf] : 0) +
              popcount256(extra);
          if (row_burst && sf == TB_ROW_SF && extra != '0) begin
            if (row_extra == "") row_first_extra = longint'(cycle);
            row_extra = {row_extra, array_bits(sf_word, extra)};
          end
        end
      end
      if (sys_rx_sof && (sf < 0 || sf_word % SX_FRAME_WORDS != 0)) sof_misplaced++;
    end
    out_index++;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge
  // ---------------------------------------------------------------------------
  function automatic void tick();
    bit         active;
    bit   [1:0] sync_next;
    bit         next_tx_valid;
    bit [255:0] next_tx_data;
    int         next_tx_sof;
    bit         next_rx_valid;
    bit [255:0] next_rx_data;
    bit [255:0] expected;
    int         got;
    int         ring_slot;
    bit         exp_valid;
    sx_apb_op   op;
    bit         apb_psel;
    bit         apb_penable;
    bit         apb_pwrite;
    bit  [11:0] apb_paddr;
    bit  [31:0] apb_pwdata;
    int         sf_position;

    cycle     = cycle + 1;
    active    = rst_n && sync[1];
    sync_next = rst_n ? {sync[0], 1'b1} : 2'b00;
    ring_slot = int'(cycle % TB_RING);

    // Reset
    if (!rst_n) begin
      if (!reset_seen) reset_bench();
      reset_seen = 1'b1;
      if (!sys_rx_valid && !line_tx_valid && prdata == '0 && !pready)
        tally.pass("outputs quiet in reset");
      else tally.check("outputs quiet in reset", 1'b0, $sformatf("cycle %0d", cycle));
    end else begin
      reset_seen = 1'b0;
    end

    // Inputs sampled at this edge
    rx_valid_ring[ring_slot] = active && line_rx_valid;
    tx_valid_ring[ring_slot] = active && sys_tx_valid;
    if (active) sx_m_edge(longint'(cycle), int'(ctrl_q));
    if (active && line_rx_valid) begin
      sx_m_rx_push_at(line_rx_data, int'(lof_q));
      rx_index++;
    end
    if (active && sys_tx_valid) begin
      sx_m_tx_push_at(sys_tx_data, int'(sys_tx_sof));
      if (sys_tx_sof && first_sof < 0) first_sof = src_index;
      src_index++;
    end

    // Outputs sampled at this edge
    next_rx_valid = 1'b0;
    next_rx_data  = '0;
    if (rst_n) begin
      exp_valid = rx_valid_ring[int'((cycle + TB_RING - SX_D) % TB_RING)];
      if (sys_rx_valid == exp_valid) tally.pass("rx valid at D");
      else
        tally.check("rx valid at D", 1'b0, $sformatf("cycle %0d sys_rx_valid %0d expected %0d",
                                                     cycle, sys_rx_valid, exp_valid));
      exp_valid = tx_valid_ring[int'((cycle + TB_RING - SX_D_ENC) % TB_RING)];
      if (line_tx_valid == exp_valid) tally.pass("tx valid at D_enc");
      else
        tally.check("tx valid at D_enc", 1'b0, $sformatf("cycle %0d line_tx_valid %0d expected %0d",
                                                         cycle, line_tx_valid, exp_valid));

      if (sys_rx_valid) check_rx_word();

      if (line_tx_valid) begin
        got = sx_m_tx_pop(expected);
        if (got != 0) compared_tx++;
        if (got == 0 && draining) tx_tail_words++;
        else if (got != 0 && expected == line_tx_data) tally.pass("tx words bit-exact");
        else
          tally.check("tx words bit-exact", 1'b0,
                      $sformatf("line_tx word %0d cycle %0d model %0d, %s", tx_index, cycle, got,
                                diff_bits(line_tx_data, expected)));
        next_rx_valid = carry_tx_word(line_tx_data, next_rx_data);
      end
    end

    // APB access phase, held until pready
    if (active && active_edge < 0) active_edge = longint'(cycle);
    if (!rst_n) active_edge = -1;
    if (apb.phase == 2 && pready) begin
      op = apb.complete(active, prdata, pslverr);
      if (op.tag != "") done_edge[op.tag] = longint'(cycle);
      if (op.tag == "poll_alarm") poll_done();
      if (active && op.write && op.addr == ADDR_CTRL) ctrl_q = op.wdata & 32'h3;
      if (active && op.write && op.addr == ADDR_LOF) lof_q = op.wdata & 32'hFFFF;
      if (active && op.write && op.addr == ADDR_CTRL && edge_mask.exists(longint'(cycle)))
        edge_hits++;
    end

    // Control writes away from both superframe starts
    if (toggle_due && first_sf_start >= 0) begin
      sf_position = int'((src_index - first_sf_start) % SX_SF_WORDS);
      if (sf_position > 16 && sf_position < SX_SF_WORDS - 16) begin
        apb.write(ADDR_CTRL, (tx_sf % 2 == 0) ? ctrl_q ^ 32'h2 : ctrl_q ^ 32'h1);
        toggle_due  = 1'b0;
        ctrl_writes = ctrl_writes + 1;
      end
    end

    // Writes due at a set edge, after setup and the wait state
    if (edge_mask.exists(longint'(cycle) + 3)) begin
      apb.write(ADDR_CTRL, ctrl_q ^ 32'(edge_mask[longint'(cycle) + 3]));
      edge_writes++;
    end

    // Next transmit word, with pauses
    if (tx_hold_left > 0) begin
      next_tx_valid = 1'b0;
      tx_hold_left--;
    end else if (tx_resume) begin
      next_tx_valid = traffic_on && src_words_left > 0;
      tx_resume     = 1'b0;
    end else begin
      next_tx_valid = traffic_on && src_words_left > 0 && (!compare_alarms || sync_next[1]) &&
          pattern.next();
    end
    if (force_first_word && rst_n && sync == 2'b01) next_tx_valid = 1'b1;
    next_tx_data = '0;
    next_tx_sof  = 0;
    if (next_tx_valid) begin
      src_edge[int'(src_issued % TB_RING)] = longint'(cycle) + 1;
      if (watch_edge.exists(src_issued)) watch_edge[src_issued] = longint'(cycle) + 1;
      if (test_name == "ctrledge" && src_issued == 0) plan_ctrledge(longint'(cycle) + 1);
      if (write_at_word.exists(src_issued)) apb.write(ADDR_CTRL, write_at_word[src_issued]);
      if (hold_cycles.exists(src_issued)) begin
        tx_hold_left = int'(hold_cycles[src_issued]);
        tx_resume    = 1'b1;
      end
      if (hold_ref.exists(src_issued)) begin
        tx_hold_left = int'(src_edge[int'(hold_ref[src_issued] % TB_RING)] + hold_gap[src_issued] -
                            longint'(cycle) - 2);
        tx_resume    = 1'b1;
        tally.check("pause plan reachable", tx_hold_left >= 0,
                    $sformatf("word %0d hold %0d", src_issued, tx_hold_left));
        if (tx_hold_left < 0) tx_hold_left = 0;
      end
      src_issued++;
      sx_m_src_word(next_tx_data, next_tx_sof);
      src_words_left--;
      if (next_tx_sof != 0) begin
        src_frame_word = 0;
        src_frames++;
      end else if (src_frame_word >= 0) begin
        src_frame_word++;
      end
      if (fas_emulation && src_frames > 8) begin
        if (src_frame_word == 100) next_tx_data[255-8*13-:48] = 48'hF6F6F6_282828;
        if (src_frame_word == 200) next_tx_data[255-:48] = 48'hF6F6F6_282828;
        if (src_frame_word == 300) next_tx_data[23:0] = 24'hF6F6F6;
        if (src_frame_word == 301) next_tx_data[255-:24] = 24'h282828;
      end
    end

    // First edge after reset ends gets a word on both inputs
    if (force_first_word && rst_n && sync == 2'b01) begin
      next_rx_valid = 1'b1;
      next_rx_data  = {8{32'hA5C3_0F96}};
    end

    apb.drive(rst_n, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata);

    sys_tx_valid  <= next_tx_valid;
    sys_tx_data   <= next_tx_data;
    sys_tx_sof    <= next_tx_sof != 0;
    line_rx_valid <= next_rx_valid;
    line_rx_data  <= next_rx_data;
    psel          <= apb_psel;
    penable       <= apb_penable;
    pwrite        <= apb_pwrite;
    paddr         <= apb_paddr;
    pwdata        <= apb_pwdata;
    sync           = sync_next;
  endfunction

  always @(posedge clk) begin
    tick();
    if (cycle > watchdog) begin
      tally.check("watchdog", 1'b0, $sformatf("%0d cycles", watchdog));
      tally.finish();
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_apb();
    while (!apb.idle()) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Final checks
  // ---------------------------------------------------------------------------
  task automatic final_checks();
    longint dut_count[CNT_COUNT];
    longint model_count;
    bit     counters_comparable;
    int     status;
    int     counters;

    // Only the late-superframe tests read CNT_TX_LATE, so that the other
    // tests do not depend on the bound APB checker knowing that address.
    counters = compare_alarms ? CNT_COUNT : CNT_RX_COUNT;
    foreach (dut_count[index]) dut_count[index] = 0;

    apb.read(ADDR_ID, "id");
    apb.read(ADDR_CONFIG, "config");
    for (int index = 0; index < counters; index++)
      apb.read(ADDR_CNT + 12'(4 * index), counter_name(index));
    apb.read(ADDR_STATUS, "status");
    apb.read(ADDR_ALARM, "alarm");
    apb.read(12'h018, "unmapped");
    wait_apb();

    tally.check("ID register", apb.done("id") && apb.rdata["id"] == ID_VALUE,
                $sformatf("0x%h", apb.rdata["id"]));
    tally.check("CONFIG register", apb.done("config") && apb.rdata["config"] ==
                {24'd0, 4'(DEC_ENGINES), 4'(ITERATIONS)}, $sformatf("0x%h", apb.rdata["config"]));
    tally.check("unmapped address error", apb.done("unmapped") && apb.slverr["unmapped"], "");

    for (int index = 0; index < counters; index++)
      dut_count[index] = longint'(apb.rdata[counter_name(index)]);

    // A refused correction leaves the model, which never refuses, so only the
    // superframe counts stay comparable after one.
    counters_comparable = !(burst_test && dut_count[CNT_DROPPED] != 0);
    for (int index = 0; index < counters; index++) begin
      model_count = sx_m_counter(index);
      if (counters_comparable || index >= CNT_FLUSHED)
        tally.check({"counter ", counter_name(index)}, dut_count[index] == model_count,
                    $sformatf("dut %0d model %0d", dut_count[index], model_count));
      $display("%-14s dut %12s model %12s", counter_name(index), $sformatf("%0d", dut_count[index]),
               $sformatf("%0d", model_count));
    end

    status = sx_m_rx_status();
    tally.check("STATUS receive bits", apb.rdata["status"][2:0] == 3'(status),
                $sformatf("dut 0x%h model 0x%h", apb.rdata["status"], status));
    $display("STATUS 0x%h ALARM 0x%h model ALARM 0x%h", apb.rdata["status"], apb.rdata["alarm"],
             sx_m_alarm());
    if (compare_alarms)
      tally.check("ALARM against the model", apb.rdata["alarm"] == 32'(sx_m_alarm()),
                  $sformatf("dut 0x%h model 0x%h", apb.rdata["alarm"], sx_m_alarm()));

    // Test specific
    case (test_name)
      "slip": begin
        tally.check("slip alarm", apb.rdata["alarm"][ALARM_SLIP], "");
        tally.check("slipped superframes flushed", dut_count[CNT_FLUSHED] >= 4,
                    $sformatf("%0d flushed", dut_count[CNT_FLUSHED]));
      end
      "fas_emul": begin
        tally.check("no slip from FAS emulation", !apb.rdata["alarm"][ALARM_SLIP], "");
        tally.check("no flush from FAS emulation", dut_count[CNT_FLUSHED] == 1,
                    $sformatf("%0d flushed, only the last superframe expected", dut_count[CNT_FLUSHED]));
      end
      "burst": begin
        tally.check("planned errors sent", planned_bits == longint'(plan_bits()),
                    $sformatf("%0d of %0d", planned_bits, plan_bits()));
        tally.check("burst refusals counted", dut_count[CNT_DROPPED] != 0 &&
                    apb.rdata["alarm"][ALARM_DROP], $sformatf("%0d refused", dut_count[CNT_DROPPED]));
        tally.check("mismatch only where refused", burst_mismatch == 0 ||
                    dut_count[CNT_DROPPED] != 0, $sformatf("%0d words", burst_mismatch));
        $display("burst superframe words differing from the model: %0d", burst_mismatch);
      end
      "toggle": begin
        tally.check("CTRL toggled every superframe", ctrl_writes + 3 >= superframes,
                    $sformatf("%0d writes", ctrl_writes));
      end
      "txlate": begin
        tally.check("late superframes counted", dut_count[CNT_TX_LATE] == expect_tx_late &&
                    sx_m_counter(CNT_TX_LATE) == expect_tx_late,
                    $sformatf("dut %0d model %0d planned %0d", dut_count[CNT_TX_LATE],
                              sx_m_counter(CNT_TX_LATE), expect_tx_late));
        tally.check("TX_LATE alarm", apb.rdata["alarm"][ALARM_TX_LATE], "");
        foreach (parity_plan[sf])
          tally.check("parity sent when not late", parity_halves.exists(sf) && parity_halves[sf] > 200,
                      $sformatf("superframe %0d, %0d nonzero FEC halves", sf,
                                parity_halves.exists(sf) ? parity_halves[sf] : 0));
      end
      "linestop", "stoplim": begin
        tally.check("stopped superframes flushed", dut_count[CNT_FLUSHED] == expect_flushed &&
                    sx_m_counter(CNT_FLUSHED) == expect_flushed,
                    $sformatf("dut %0d model %0d planned %0d", dut_count[CNT_FLUSHED],
                              sx_m_counter(CNT_FLUSHED), expect_flushed));
        tally.check("FLUSH alarm", apb.rdata["alarm"][ALARM_FLUSH], "");
        if (test_name == "stoplim")
          tally.check("cut schedules skipped", dut_count[CNT_SKIPPED] != 0 &&
                      apb.rdata["alarm"][ALARM_SKIP], $sformatf("%0d skipped",
                                                                dut_count[CNT_SKIPPED]));
      end
      "ctrledge": begin
        tally.check("writes at capture edges", edge_writes == planned_writes && planned_writes >= 12,
                    $sformatf("%0d of %0d", edge_writes, planned_writes));
        tally.check("writes completed at their edges", edge_hits == planned_writes,
                    $sformatf("%0d of %0d", edge_hits, planned_writes));
        foreach (rx_start_plan[sf])
          tally.check("receive superframe start as planned", rx_start_seen.exists(sf) &&
                      rx_start_seen[sf] == rx_start_plan[sf], $sformatf(
                      "superframe %0d planned %0d seen %0d", sf, rx_start_plan[sf],
                      rx_start_seen.exists(sf) ? rx_start_seen[sf] : -1));
      end
      "bank", "miscorr": begin
        tally.check("planned errors sent", planned_bits == longint'(plan_bits()),
                    $sformatf("%0d of %0d", planned_bits, plan_bits()));
      end
      "rowburst", "rowhalf", "refuse", "refusehalf":
        row_burst_checks(dut_count, apb.rdata["alarm"]);
      "reset": begin
        tally.check("APB read held through reset completes one edge after its end",
                    apb.done("lof_in_reset") && apb.accepted["lof_in_reset"] &&
                    done_edge["lof_in_reset"] == reset_end_edge + 1, $sformatf(
                    "completed at %0d, end of reset %0d", done_edge["lof_in_reset"],
                    reset_end_edge));
        tally.check("LOF_FRAMES reset value", apb.rdata["lof_in_reset"] == LOF_RESET,
                    $sformatf("0x%h", apb.rdata["lof_in_reset"]));
        tally.check("APB write after reset", apb.done("lof_write") && apb.accepted["lof_write"], "");
        tally.check("APB read after reset", apb.done("id_first") && apb.accepted["id_first"] &&
                    apb.rdata["id_first"] == ID_VALUE, $sformatf("0x%h", apb.rdata["id_first"]));
        tally.check("CTRL reset value", apb.done("ctrl_after") && apb.rdata["ctrl_after"] ==
                    CTRL_RESET, $sformatf("0x%h", apb.rdata["ctrl_after"]));
      end
      default: ;
    endcase
    if (test_name != "burst" && test_name != "toggle" && !row_burst)
      tally.check("no refused correction", dut_count[CNT_DROPPED] == 0,
                  $sformatf("%0d refused", dut_count[CNT_DROPPED]));

    foreach (sf_mismatch[sf])
      $display("line superframe %0d: %0d sys_rx words differ from the model", sf, sf_mismatch[sf]);
    tally.check("words compared", compared_rx > 0 && compared_tx > 0,
                $sformatf("rx %0d tx %0d", compared_rx, compared_tx));
    $display("compared rx %0d tx %0d words, tail words without a model word rx %0d tx %0d",
             compared_rx, compared_tx, tail_words, tx_tail_words);
    if (track_residual) residual_report(dut_count);
  endtask

  // ---------------------------------------------------------------------------
  // Row burst checks
  // ---------------------------------------------------------------------------
  function automatic void note_row_residual(int sf_word, bit [255:0] diff);
    row_residual = {row_residual, array_bits(sf_word, diff)};
  endfunction

  // Set bits of one superframe word as (I,J) of the code array
  function automatic string array_bits(int sf_word, bit [255:0] bits);
    string text;
    int    row;
    int    col;
    text = "";
    for (int index = 255; index >= 0; index--) begin
      if (!bits[index]) continue;
      word_to_array(sf_word, index, row, col);
      text = {text, $sformatf(" (%0d,%0d)", row, col)};
    end
    return text;
  endfunction

  // Each planned position maps to a word and bit and back
  function automatic void check_row_map();
    int word;
    int bit_index;
    int row;
    int col;
    foreach (burst_rows[index]) begin
      array_to_word(burst_rows[index], burst_cols[index], word, bit_index);
      word_to_array(word, bit_index, row, col);
      tally.check("array map round trip", row == burst_rows[index] && col == burst_cols[index],
                  $sformatf("(%0d,%0d): word %0d bit %0d maps back to (%0d,%0d)",
                            burst_rows[index], burst_cols[index], word, bit_index, row, col));
    end
  endfunction

  task automatic row_burst_checks(longint dut_count[CNT_COUNT], bit [31:0] alarm);
    longint model_count[CNT_COUNT];
    longint model_h;
    longint model_s;
    longint dut_h;
    longint dut_s;
    longint t0;
    longint t_last;
    longint t_end;
    longint start;
    longint left;
    longint half;
    longint halves;
    bit     scan;
    bit     flushed;
    bit     complete;
    int     errors;
    longint residual;
    longint model_residual;
    longint extra_residual;
    string  where;

    check_row_map();
    foreach (model_count[index]) model_count[index] = sx_m_counter(index);
    model_h = model_count[CNT_H_ONES] + model_count[CNT_H_ZEROS];
    model_s = model_count[CNT_S_ONES] + model_count[CNT_S_ZEROS];
    dut_h   = dut_count[CNT_H_ONES] + dut_count[CNT_H_ZEROS];
    dut_s   = dut_count[CNT_S_ONES] + dut_count[CNT_S_ZEROS];
    where   = $sformatf("seed 0x%0h superframe %0d", seed, TB_ROW_SF);

    errors  = burst_rows.size();
    tally.check("planned errors sent", errors != 0 && planned_bits == errors &&
                plan_bits() == errors, $sformatf("%s: expected %0d, got %0d", where, errors,
                                                 planned_bits));
    if (!row_case)
      tally.check("model corrects all horizontally", model_h == errors && model_s == 0,
                  $sformatf("%s: expected H %0d S 0, model H %0d S %0d", where, errors, model_h,
                            model_s));
    tally.check("corrections equal the model", dut_h == model_h && dut_s == model_s,
                $sformatf("%s: expected H %0d S %0d, got H %0d S %0d", where, model_h, model_s,
                          dut_h, dut_s));
    tally.check("no refused correction", dut_count[CNT_DROPPED] == 0,
                $sformatf("%s: expected CNT_DROPPED 0, got %0d", where, dut_count[CNT_DROPPED]));
    tally.check("ALARM.DROP clear", !alarm[ALARM_DROP],
                $sformatf("%s: expected DROP clear, got ALARM 0x%h", where, alarm));

    // A case cut to one half-iteration can leave bits that the model leaves too
    residual       = sf_residual.exists(TB_ROW_SF) ? sf_residual[TB_ROW_SF] : -1;
    model_residual = sf_model_residual.exists(TB_ROW_SF) ? sf_model_residual[TB_ROW_SF] : -1;
    extra_residual = sf_extra_residual.exists(TB_ROW_SF) ? sf_extra_residual[TB_ROW_SF] : -1;
    complete       = sf_words.exists(TB_ROW_SF) && sf_words[TB_ROW_SF] == SX_SF_WORDS;
    if (!row_case || !row_cut)
      tally.check("superframe leaves sys_rx as sent", complete && residual == 0, $sformatf(
                  "%s cycle %0d: expected 0 residual bits, got %0d at (I,J)%s", where,
                  sf_first_residual.exists(TB_ROW_SF) ? sf_first_residual[TB_ROW_SF] : -1,
                  residual, row_residual));
    if (row_case)
      tally.check("no residual beyond the model", complete && extra_residual == 0,
                  $sformatf("%s cycle %0d: expected 0, got %0d at (I,J)%s", where,
                            row_extra == "" ? -1 : row_first_extra, extra_residual, row_extra));
    $display("%s: corrections H %0d S %0d (model H %0d S %0d), refused %0d, residual bits %0d",
             where, dut_h, dut_s, model_h, model_s, dut_count[CNT_DROPPED], residual);
    $display("%s: model residual bits %0d, residual bits where the model has none %0d", where,
             model_residual, extra_residual);
    if (!row_cut) begin
      tally.check("full schedule", model_count[CNT_SKIPPED] == 0,
                  $sformatf("%s: expected 0 skipped, model %0d", where, model_count[CNT_SKIPPED]));
      return;
    end

    // Schedule length of section 5.4 from the edges that sampled the words
    half    = sx_m_limit("SX_HALF");
    t0      = watch_edge[sf_index(TB_ROW_SF, 1)] + SX_D_ENC + 1;
    t_last  = watch_edge[sf_index(TB_ROW_SF + 1, 0)] + SX_D_ENC + 1;
    t_end   = watch_edge[sf_index(TB_ROW_SF + 1, 1)] + SX_D_ENC + 1;
    start   = t_last + sx_m_limit("SX_RX_START_TAIL");
    if (t_end + sx_m_limit("SX_RX_START_LAT") > start)
      start = t_end + sx_m_limit("SX_RX_START_LAT");
    left    = t0 + sx_m_limit("SX_RX_DEADLINE") - start;
    if (left < 0) left = 0;
    halves  = left / half;
    if (halves > 2 * ITERATIONS) halves = 2 * ITERATIONS;
    scan    = left - halves * half >= sx_m_limit("SX_SCAN_CYCLES");
    flushed = t_end >= t0 + sx_m_limit("SX_RX_FLUSH");
    $display("%s: t0 %0d, t2039 %0d, tE %0d, L %0d, SX_HALF %0d, %0d half-iterations, scan %0d, %s",
             where, t0, t_last, t_end, left, half, halves, scan,
             flushed ? "flushed" : "not flushed");
    tally.check("superframe starts where planned", rx_start_seen.exists(TB_ROW_SF) &&
                rx_start_seen[TB_ROW_SF] == t0, $sformatf("%s: expected t0 %0d, got %0d", where, t0,
                rx_start_seen.exists(TB_ROW_SF) ? rx_start_seen[TB_ROW_SF] : -1));
    tally.check("schedule of one half-iteration", left == half && halves == 1 && !scan &&
                !flushed, $sformatf("%s: expected L %0d, got L %0d", where, half, left));
    tally.check("model skips the rest", model_count[CNT_SKIPPED] == 2 * ITERATIONS &&
                model_count[CNT_FLUSHED] == 1, $sformatf(
                "%s: expected %0d skipped 1 flushed, model %0d skipped %0d flushed", where,
                2 * ITERATIONS, model_count[CNT_SKIPPED], model_count[CNT_FLUSHED]));
  endtask

  // ---------------------------------------------------------------------------
  // Residual errors and targets
  // ---------------------------------------------------------------------------
  task automatic residual_report(longint dut_count[CNT_COUNT]);
    longint decoded;
    longint noisy;
    longint residual;
    longint noisy_residual;
    longint channel_bits;
    bit     timing_ok;
    bit     target3;
    real    point;
    longint point_sf;
    longint point_bits;
    longint point_residual;
    longint point_failed;

    decoded        = 0;
    noisy          = 0;
    residual       = 0;
    noisy_residual = 0;
    channel_bits   = 0;
    foreach (sf_words[sf]) begin
      if (sf_words[sf] != SX_SF_WORDS || sf_sofs[sf] != SX_SF_FRAMES) continue;
      decoded++;
      residual += sf_residual[sf];
      if (sf_ber[sf] > 0.0) begin
        noisy++;
        noisy_residual += sf_residual[sf];
        channel_bits += sf_channel.exists(sf) ? sf_channel[sf] : 0;
      end
    end
    $display("line superframes %0d", tx_sf_count);
    $display("superframes decoded %0d, with channel errors %0d, channel bit errors %0d, residual %0d",
             decoded, noisy, channel_bits, residual);
    tally.check("sys_rx_sof placement", sof_misplaced == 0, $sformatf("%0d misplaced", sof_misplaced));

    if (curve_ber.size() != 0) begin
      $display("");
      $display("%10s %12s %14s %14s %14s", "BER", "superframes", "channel bits", "residual bits",
               "failed frames");
      foreach (curve_ber[index]) begin
        point          = curve_ber[index];
        point_sf       = 0;
        point_bits     = 0;
        point_residual = 0;
        point_failed   = 0;
        foreach (sf_words[sf]) begin
          if (sf_words[sf] != SX_SF_WORDS || sf_ber[sf] != point) continue;
          point_sf++;
          point_bits += sf_channel.exists(sf) ? sf_channel[sf] : 0;
          point_residual += sf_residual[sf];
          if (sf_residual[sf] != 0) point_failed++;
        end
        $display("%10s %12s %14s %14s %14s", $sformatf("%.1e", point), $sformatf("%0d", point_sf),
                 $sformatf("%0d", point_bits), $sformatf("%0d", point_residual),
                 $sformatf("%0d", point_failed));
      end
      return;
    end

    if (test_name == "burst" || test_name == "bank" || test_name == "miscorr" || row_burst) return;

    timing_ok = tally.ok("rx valid at D") && tally.ok("tx valid at D_enc") &&
        tally.ok("rx words bit-exact") && tally.ok("tx words bit-exact");
    $display("target 1 (%s): %s, every word at D and D_enc and equal to the model",
             target_name, verdict(timing_ok));
    if (pattern_kind == PAT_FULL)
      $display("target 2 (%s): %s, %0d back-to-back superframes decoded at 100 %% valid",
               target_name, verdict(timing_ok && decoded >= 2), decoded);
    if (noisy != 0) begin
      target3 = noisy_residual == 0;
      tally.check("zero residual errors", target3, $sformatf("%0d residual bits", noisy_residual));
      $display("target 3 (%s): %s, %0d superframes at BER %g, %0d residual bits", target_name,
               verdict(target3), noisy, ber, noisy_residual);
      if (noisy < 200) $display("target 3 is only met by a run of 200 superframes or more");
      if (!alternate)
        $display("target 4 (%s): %s, %0d refused corrections at DEC_ENGINES %0d", target_name,
                 verdict(dut_count[CNT_DROPPED] == 0), dut_count[CNT_DROPPED], DEC_ENGINES);
    end
    if (alternate) begin
      tally.check("errored superframes read alone", poll_count == noisy && noisy > 0,
                  $sformatf("seed 0x%0h: expected %0d polls, got %0d", seed, noisy, poll_count));
      $display("long run (%s): seed 0x%0h, DEC_ENGINES %0d, ITERATIONS %0d, BER %g", target_name,
               seed, DEC_ENGINES, ITERATIONS, ber);
      $display("  errored superframes %0d, each followed by a clean one, %0d read alone",
               noisy, poll_count);
      $display("  channel bit errors %0d", channel_bits);
      $display("  corrections %0d (model %0d)", correction_sum(dut_count),
               sx_m_counter(CNT_H_ONES) + sx_m_counter(CNT_H_ZEROS) + sx_m_counter(CNT_S_ONES) +
               sx_m_counter(CNT_S_ZEROS));
      $display("  refused corrections %0d, in %0d superframes", dut_count[CNT_DROPPED],
               poll_refused_sf);
      $display("  residual bits %0d", noisy_residual);
      $display("target 4 (%s): %s, %0d refused in %0d errored superframes at DEC_ENGINES %0d",
               target_name, verdict(dut_count[CNT_DROPPED] == 0), dut_count[CNT_DROPPED], noisy,
               DEC_ENGINES);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    tally   = new();
    channel = new();
    apb     = new();
    configure();
    pattern = new(pattern_kind);
    rng     = new(seed);

    sx_m_init_params(ITERATIONS, DEC_ENGINES);
    tally.check("model SX_HALF equals the RTL", sx_m_limit("SX_HALF") == TB_RTL_HALF, $sformatf(
                "DEC_ENGINES %0d: model %0d, RTL %0d", DEC_ENGINES, sx_m_limit("SX_HALF"),
                TB_RTL_HALF));
    sx_m_src_seed(longint'(seed));
    sx_m_bsc_seed(longint'(seed ^ 64'h5BD1_E995_0000_0001));
    case (test_name)
      "bank":    plan_bank();
      "burst":   plan_burst();
      "miscorr": plan_miscorr();
      "slip":    plan_slips();
      "txlate":  plan_txlate();
      "linestop": plan_linestop();
      "stoplim": plan_stoplim();
      "rowburst": plan_row_burst();
      "rowhalf": begin
        plan_row_burst();
        plan_row_cut();
      end
      "refuse":   plan_row_case();
      "refusehalf": begin
        plan_row_case();
        plan_row_cut();
      end
      default:   ;
    endcase

    sys_tx_valid  = 1'b0;
    sys_tx_data   = '0;
    sys_tx_sof    = 1'b0;
    line_rx_valid = 1'b0;
    line_rx_data  = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;

    // Give the asynchronous reset a falling edge before the first clock edge
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    wait_cycles(8);
    rst_n      <= 1'b1;
    traffic_on = 1'b1;

    if (test_name == "reset") begin
      wait_cycles(3 * SX_SF_MAX_CYCLES + rng.below(SX_SF_WORDS));
      apb.write(ADDR_LOF, LOF_WRITTEN);
      wait_apb();
      apb.read(ADDR_LOF, "lof_in_reset", 1'b1);
      rst_n <= 1'b0;
      wait_cycles(12);
      apb.read(ADDR_ID, "id_first");
      apb.read(ADDR_CTRL, "ctrl_after");
      apb.write(ADDR_LOF, LOF_RESET, "lof_write");
      rst_n <= 1'b1;
      while (active_edge < 0) @(posedge clk);
      reset_end_edge = active_edge;
    end

    while (src_words_left > 0) @(posedge clk);
    traffic_on = 1'b0;
    draining   = 1'b1;
    wait_cycles(SX_D_ENC + SX_D + 64);
    final_checks();
    tally.finish();
  end

endmodule
