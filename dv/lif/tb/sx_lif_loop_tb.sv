// =============================================================================
// sx_lif_loop_tb.sv : sx_top through sx_lif_top and four lanes
// =============================================================================
`timescale 1ps / 1fs

module sx_lif_loop_tb;

  import sx_tb_pkg::*;
  import sx_lif_model_pkg::*;
  import sx_lif_tb_pkg::*;

  parameter int ITERATIONS  = 4;
  parameter int DEC_ENGINES = 4;

  localparam int RING = 8192;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  logic [  3:0] rx_lane_clk;
  logic [  3:0] rx_lane_rst_n;
  logic [255:0] rx_lane_data;
  logic         tx_lane_clk;
  logic         tx_lane_rst_n;
  logic [255:0] tx_lane_data;

  logic [255:0] line_rx_data;
  logic         line_rx_valid;
  logic         lif_rx_sof;
  logic [255:0] line_tx_data;
  logic         line_tx_valid;
  logic         tx_req;
  logic [255:0] sys_rx_data;
  logic         sys_rx_valid;
  logic         sys_rx_sof;
  logic [255:0] sys_tx_data;
  logic         sys_tx_valid;
  logic         sys_tx_sof;

  logic         top_psel;
  logic         top_penable;
  logic         top_pwrite;
  logic [ 11:0] top_paddr;
  logic [ 31:0] top_pwdata;
  logic [ 31:0] top_prdata;
  logic         top_pready;
  logic         top_pslverr;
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
  ) u_top (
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
      .psel         (top_psel),
      .penable      (top_penable),
      .pwrite       (top_pwrite),
      .paddr        (top_paddr),
      .pwdata       (top_pwdata),
      .prdata       (top_prdata),
      .pready       (top_pready),
      .pslverr      (top_pslverr)
  );

  sx_lif_top u_lif (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_lane_clk  (rx_lane_clk),
      .rx_lane_rst_n(rx_lane_rst_n),
      .rx_lane_data (rx_lane_data),
      .rx_data      (line_rx_data),
      .rx_valid     (line_rx_valid),
      .rx_sof       (lif_rx_sof),
      .tx_data      (line_tx_data),
      .tx_valid     (line_tx_valid),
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

  // The ODU source follows the request strobe
  bit         src_on;
  bit         src_pause;
  bit [255:0] src_data;
  bit         src_sof;
  assign sys_tx_valid = tx_req && src_on && !src_pause;
  assign sys_tx_data  = src_data;
  assign sys_tx_sof   = src_sof;

  // ---------------------------------------------------------------------------
  // Bench
  // ---------------------------------------------------------------------------
  sx_tally         tally;
  sx_rng           rng;
  lif_apb          apb;
  lif_apb          top_apb;
  lif_rx_check     rxc;
  lif_tx_check     txc;

  string           test_name;
  longint unsigned seed;
  longint          cycle;
  longint          watchdog;
  int              superframes;
  real             ber;

  `include "sx_lif_tb_clocks.svh"

  bit        [1:0] sync;
  bit              active;
  longint          words_taken;
  longint          tx_reqs;
  longint          req_skew_min;
  longint          req_skew_max;
  bit              req_skew_on;
  longint          req_skew_from;
  longint          compared_top_tx;
  longint          compared_top_rx;

  // Line receive words by edge, for the words that leave sys_rx D edges later
  bit              ring_valid   [RING];
  longint          ring_frame   [RING];
  int              ring_word    [RING];
  bit      [255:0] ring_data    [RING];
  longint          prev_frame;
  int              prev_word;
  bit      [255:0] prev_data;
  bit              ring_moved   [RING];
  bit              prev_moved;

  // Superframes seen on sys_rx
  bit              sf_open;
  int              sf_count;
  longint          sf_first_frame;
  bit              sf_whole;
  longint          sf_corrected;
  longint          sf_residual;
  longint          sf_errors;
  longint          sf_total;
  longint          sf_clean;
  longint          sf_noisy;
  longint          sf_mixed;
  longint          sf_mixed_corrected;
  longint          residual_bits;
  longint          channel_in_whole;
  longint          sf_noisy_since_ber;
  bit              ber_on;
  longint          mixed_after_loss;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  function automatic longint unsigned named_seed(string name);
    case (name)
      "loop": return 64'h4C49_1001_0000;
      "li1":  return 64'h4C49_1002_0000;
      "li3":  return 64'h4C49_1003_0000;
      default: return 64'h4C49_10FF_0000;
    endcase
  endfunction

  function automatic void configure();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "loop";
    if (!$value$plusargs("SEED=%d", seed)) seed = named_seed(test_name);
    if (!$value$plusargs("SF=%d", superframes)) superframes = 20;
    if (!$value$plusargs("BER=%f", ber)) ber = 1.0e-3;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 400000;
    $display("test %s seed 0x%0h superframes %0d ber %g", test_name, seed, superframes, ber);
  endfunction

  // ---------------------------------------------------------------------------
  // sys_rx superframes
  // ---------------------------------------------------------------------------
  // A whole superframe is words 0 to 2,039 of one transmitted superframe.
  // Any other group of 2,040 words that sx_top frames as a superframe is
  // mixed, and must pass uncorrected.
  function automatic void close_superframe();
    sf_total++;
    if (sf_whole) begin
      residual_bits += sf_residual;
      if (sf_errors > 0) begin
        sf_noisy++;
        channel_in_whole += sf_errors;
      end else sf_clean++;
      tally.check("no residual error in whole superframes", sf_residual == 0,
                  $sformatf("superframe from frame %0d: %0d residual bits, %0d channel bits",
                            sf_first_frame, sf_residual, sf_errors));
    end else begin
      sf_mixed++;
      if (sf_corrected != 0) sf_mixed_corrected++;
      tally.check("no mixed superframe decoded", sf_corrected == 0,
                  $sformatf("superframe ending at cycle %0d, first word from frame %0d: %0d words corrected",
                            cycle, sf_first_frame, sf_corrected));
    end
    sf_open = 1'b0;
  endfunction

  function automatic void sys_rx_word();
    int         slot;
    bit [255:0] clean;
    bit [255:0] expected;
    int         expected_sof;
    int         got;
    slot = int'((cycle - SX_D + RING) % RING);

    // Against the decoder model
    got = sx_m_rx_pop(expected, expected_sof);
    if (got != 0) begin
      compared_top_rx++;
      tally.check("sys_rx equals the decoder model", expected == sys_rx_data &&
                  (expected_sof != 0) == sys_rx_sof, $sformatf("cycle %0d sof %0d/%0d, %s", cycle,
                  sys_rx_sof, expected_sof, diff_bits(sys_rx_data, expected)));
    end else tally.check("decoder model word ready", 1'b0, $sformatf("cycle %0d", cycle));

    if (!ring_valid[slot]) begin
      tally.check("sys_rx word has a line_rx word D edges before", 1'b0, $sformatf("cycle %0d", cycle));
      return;
    end

    if (sys_rx_sof && !sf_open) begin
      sf_open        = 1'b1;
      sf_count       = 0;
      sf_first_frame = ring_frame[slot];
      sf_whole       = ring_frame[slot] >= 0 && ring_word[slot] == 0 && !ring_moved[slot] &&
          lif_m_frame_mfas(0, ring_frame[slot]) % 4 == 0;
      sf_corrected   = 0;
      sf_residual    = 0;
      sf_errors      = 0;
    end
    if (!sf_open) return;

    // Words that a lane shift moved before the loss was found are not a
    // copy of the sent superframe, whatever frame they stand in
    if (ring_frame[slot] != sf_first_frame + sf_count / SX_LIF_FRAME_WORDS ||
        ring_word[slot] != sf_count % SX_LIF_FRAME_WORDS || ring_moved[slot]) sf_whole = 1'b0;
    if (sys_rx_data != ring_data[slot]) sf_corrected++;
    if (ring_frame[slot] >= 0 && lif_m_frame_word(0, ring_frame[slot], ring_word[slot], clean)) begin
      sf_residual += popcount256(sys_rx_data ^ clean);
      sf_errors += popcount256(ring_data[slot] ^ clean);
    end
    sf_count++;
    if (sf_count == 4 * SX_LIF_FRAME_WORDS) close_superframe();
  endfunction

  // ---------------------------------------------------------------------------
  // One core clock edge
  // ---------------------------------------------------------------------------
  function automatic void tick();
    bit [1:0]   sync_next;
    bit [255:0] expected;
    bit [255:0] next_data;
    int         next_sof;
    int         got;
    int         slot;
    lif_apb_op  op;
    bit         sel;
    bit         enable;
    bit         wr;
    bit  [11:0] addr;
    bit  [31:0] wdata;

    cycle     = cycle + 1;
    active    = rst_n && sync[1];
    sync_next = rst_n ? {sync[0], 1'b1} : 2'b00;
    slot      = int'(cycle % RING);

    if (active) sx_m_edge(longint'(cycle), 1);

    // sx_top transmit input and output
    if (active && sys_tx_valid) sx_m_tx_push_at(sys_tx_data, int'(sys_tx_sof));
    if (active && line_tx_valid) begin
      got = sx_m_tx_pop(expected);
      compared_top_tx++;
      tally.check("line_tx equals the decoder model", got != 0 && expected == line_tx_data,
                  $sformatf("cycle %0d, %s", cycle, diff_bits(line_tx_data, expected)));
    end

    // Line interface transmit input
    if (active && line_tx_valid && tx_lane_rst_n) begin
      lif_m_tx_push(line_tx_data, 1);
      words_taken++;
    end
    if (active && tx_req) tx_reqs++;
    if (active && req_skew_on && cycle > req_skew_from) begin
      if (tx_lane_cycles - tx_reqs < req_skew_min) req_skew_min = tx_lane_cycles - tx_reqs;
      if (tx_lane_cycles - tx_reqs > req_skew_max) req_skew_max = tx_lane_cycles - tx_reqs;
    end

    // Line interface receive output into sx_top
    ring_valid[slot] = 1'b0;
    if (active) begin
      rxc.sample(cycle, $realtime, line_rx_valid, line_rx_data, lif_rx_sof, 1'b1);
      // With the line frame-aligned, sx_top realigns at byte offset 0, so
      // the word that leaves D edges after line word k is line word k - 1
      if (line_rx_valid) begin
        sx_m_rx_push_at(line_rx_data, 32'hA09);
        ring_valid[slot] = 1'b1;
        ring_frame[slot] = prev_frame;
        ring_word[slot]  = prev_word;
        ring_data[slot]  = prev_data;
        ring_moved[slot] = prev_moved;
        prev_moved       = rxc.last_data && rxc.last_dont_care;
        prev_frame       = rxc.last_data ? rxc.last_frame : -1;
        prev_word        = rxc.last_data ? rxc.last_word : -1;
        prev_data        = line_rx_data;
      end
    end
    if (active && sys_rx_valid) sys_rx_word();

    // Registers
    op = apb.sample(cycle, active && pready, prdata, pslverr);
    op = top_apb.sample(cycle, active && top_pready, top_prdata, top_pslverr);
    apb.drive(rst_n && sync_next[1], sel, enable, wr, addr, wdata);
    psel    <= sel;
    penable <= enable;
    pwrite  <= wr;
    paddr   <= addr;
    pwdata  <= wdata;
    top_apb.drive(rst_n && sync_next[1], sel, enable, wr, addr, wdata);
    top_psel    <= sel;
    top_penable <= enable;
    top_pwrite  <= wr;
    top_paddr   <= addr;
    top_pwdata  <= wdata;

    // Next source word once this one is taken
    if (active && sys_tx_valid) begin
      sx_m_src_word(next_data, next_sof);
      src_data <= next_data;
      src_sof  <= next_sof != 0;
    end
    sync = sync_next;
  endfunction

  always @(posedge clk) begin
    tick();
    if (cycle > watchdog) begin
      tally.check("cycle watchdog", 1'b0, $sformatf("%0d cycles", watchdog));
      report();
      tally.finish();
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
    while (!apb.idle() || !top_apb.idle()) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic wait_data(longint limit_frames);
    longint count_before;
    longint deadline;
    count_before = rxc.starts;
    deadline     = cycle + longint'(real'(limit_frames) * FRAME_TIME / CORE_PERIOD);
    while (rxc.starts == count_before && cycle < deadline) @(posedge clk);
    tally.check("aligned data on the line", rxc.starts != count_before,
                $sformatf("none within %0d frames", limit_frames));
  endtask

  // Wait until line_rx carries word w of a frame in position j of its superframe
  task automatic wait_position(int frame_in_sf, int word);
    while (!(rxc.data_mode && rxc.last_data && rxc.last_word == word &&
             lif_m_frame_mfas(0, rxc.last_frame) % 4 == frame_in_sf) && cycle < watchdog)
      @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Report and final checks
  // ---------------------------------------------------------------------------
  task automatic report();
    $display("sys_rx superframes %0d: %0d whole with channel errors, %0d whole without, %0d mixed (%0d of them corrected)",
             sf_total, sf_noisy, sf_clean, sf_mixed, sf_mixed_corrected);
    $display("channel bit errors %0d, in whole superframes %0d, residual bits %0d",
             lif_c_bit_errors(), channel_in_whole, residual_bits);
    $display("compared: line_tx %0d, sys_rx %0d, line_rx data %0d, tx lane entries %0d",
             compared_top_tx, compared_top_rx, rxc.compared, txc.data_matched);
    $display("tx FIFO: model entries queued at each lane read %0d to %0d, lane cycles less requests %0d to %0d",
             txc.level_min, txc.level_max, req_skew_min, req_skew_max);
    if (rxc.latency_words > 0)
      $display("measure receive latency %0.1f to %0.1f clk cycles over %0d words, bound %0d",
               rxc.latency_min, rxc.latency_max, rxc.latency_words, SX_LIF_RX_LAT_MAX);
    $display("line_rx: %0d losses of alignment, %0d starts", rxc.losses, rxc.starts);
  endtask

  task automatic final_checks(longint expect_losses, longint expect_underflow);
    longint flushed;
    longint decoded;
    longint model_count;
    wait_apb();
    void'(apb.read(A_STATUS, "status"));
    void'(apb.read(A_ALARM, "alarm"));
    void'(apb.read(A_ALIGN_LOSS, "align_loss"));
    void'(apb.read(A_UNDERFLOW, "underflow"));
    void'(apb.read(A_OVERFLOW, "overflow"));
    for (int index = 0; index < CNT_RX_COUNT; index++)
      void'(top_apb.read(ADDR_CNT + 12'(4 * index), counter_name(index)));
    wait_apb();
    for (int index = 0; index < CNT_RX_COUNT; index++) begin
      model_count = sx_m_counter(index);
      tally.check({"sx_top ", counter_name(index)}, longint'(top_apb.by_tag[counter_name(index)].rdata) == model_count,
                  $sformatf("dut %0d model %0d", top_apb.by_tag[counter_name(index)].rdata, model_count));
      $display("sx_top %-14s %10d model %10d", counter_name(index), top_apb.by_tag[counter_name(index)].rdata,
               model_count);
    end
    flushed = longint'(top_apb.by_tag["CNT_FLUSHED"].rdata);
    decoded = longint'(top_apb.by_tag["CNT_DECODED"].rdata);
    // A loss flushes the superframe in progress, and sx_top may open one more
    // superframe of fill before it goes out of frame
    tally.check("superframes flushed by the losses of alignment", flushed >= expect_losses &&
                flushed <= 2 * expect_losses, $sformatf("%0d flushed, %0d losses", flushed, expect_losses));
    tally.check("line interface losses as placed", rxc.losses == expect_losses &&
                longint'(apb.by_tag["align_loss"].rdata) == expect_losses,
                $sformatf("%0d seen on line_rx, CNT_ALIGN_LOSS %0d, %0d placed", rxc.losses,
                          apb.by_tag["align_loss"].rdata, expect_losses));
    tally.check("transmit FIFO underflows", longint'(apb.by_tag["underflow"].rdata) == expect_underflow &&
                apb.by_tag["overflow"].rdata == 0,
                $sformatf("%0d underflows, %0d overflows", apb.by_tag["underflow"].rdata,
                          apb.by_tag["overflow"].rdata));
    tally.check("sx_lif_top STATUS", apb.by_tag["status"].rdata == 32'hFFF,
                $sformatf("0x%h", apb.by_tag["status"].rdata));
    tally.check("transmit FIFO level bounded", txc.level_max - txc.level_min <= SX_LIF_TXQ_DEPTH,
                $sformatf("%0d to %0d", txc.level_min, txc.level_max));
    tally.check("receive latency within the bound", rxc.latency_max <= real'(SX_LIF_RX_LAT_MAX),
                $sformatf("%0.1f cycles", rxc.latency_max));
    tally.check("channel never ran dry", lif_c_underrun() == 0, "");
    tally.check("tx_req count follows the transmit lane cycles", req_skew_max >= req_skew_min &&
                req_skew_max - req_skew_min <= SX_LIF_TX_JITTER,
                $sformatf("lane cycles less requests %0d to %0d", req_skew_min, req_skew_max));
    $display("sx_lif_top STATUS 0x%h ALARM 0x%h, sx_top CNT_DECODED %0d", apb.by_tag["status"].rdata,
             apb.by_tag["alarm"].rdata, decoded);
    report();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int map[4];
    int skew_words;
    int tx_ppm;
    bit [255:0] first_word;
    int first_sof;
    longint losses;
    longint underflows;

    tally   = new();
    configure();
    rng     = new(seed);
    apb     = new();
    top_apb = new();
    rxc     = new(tally, 0, "line_rx");
    txc     = new(tally);
    lif_m_init(longint'(seed));
    sx_m_init_params(ITERATIONS, DEC_ENGINES);
    sx_m_reset();
    sx_m_src_seed(longint'(seed));

    tx_feeds_rx = 1'b1;
    prev_frame  = -1;
    prev_word   = -1;
    permutation(int'(seed % 24), map);
    lif_c_config(0, 4);
    for (int lane = 0; lane < 4; lane++) begin
      skew_words = lane == 0 ? SX_LIF_SKEW_TOL : rng.below(SX_LIF_SKEW_TOL);
      lif_c_lane(lane, map[lane], skew_words, rng.below(64));
      $display("lane %0d: logical %0d, delay %0d bits", lane, map[lane], lif_c_delay(lane) - 256);
    end
    tx_ppm = test_name == "li1" ? -100 : 100;
    clocks_setup(0, tx_ppm, 40.0);

    sx_m_src_word(first_word, first_sof);
    src_data = first_word;
    src_sof  = first_sof != 0;
    src_on   = 1'b1;
    top_psel = 1'b0;
    top_penable = 1'b0;
    psel     = 1'b0;
    penable  = 1'b0;
    req_skew_min = 1 << 30;
    req_skew_max = -(1 << 30);

    rst_n = 1'b1;
    #100;
    rst_n     = 1'b0;
    clocks_go = 1'b1;
    wait_cycles(10);
    rst_n <= 1'b1;
    while (!active) @(posedge clk);
    req_skew_on = 1'b1;
    req_skew_from = cycle + 2000;

    // First aligned data, then errors on every lane
    wait_data(30);
    wait_frames(1.0);
    lif_c_ber(ber, 1);
    ber_on = 1'b1;
    losses     = 0;
    underflows = 0;

    case (test_name)
      "li3": begin
        superframes = 14;
        // Lane reset in the middle of frame j of a superframe on line_rx
        for (int frame_in_sf = 0; frame_in_sf < 4; frame_in_sf++) begin
          while (sf_noisy < longint'(2 + 3 * frame_in_sf) && cycle < watchdog) @(posedge clk);
          wait_position(frame_in_sf, 255);
          $display("loss placed in frame %0d of a superframe at cycle %0d", frame_in_sf, cycle);
          rxc.disturb(-1);
          rx_rst_req[frame_in_sf] = 1'b1;
          wait_cycles(30);
          rx_release_k[frame_in_sf] = rx_k[frame_in_sf] + 2;
          rx_rst_req[frame_in_sf]   = 1'b0;
          losses++;
        end
        while (sf_noisy < 14 && cycle < watchdog) @(posedge clk);
      end
      "li1": begin
        while (sf_noisy < superframes / 2 && cycle < watchdog) @(posedge clk);
        // The source stops for 40 requests, which reaches the lanes D_enc later
        txc.allowed_gap_runs = 1;
        src_pause = 1'b1;
        wait_cycles(40);
        src_pause = 1'b0;
        losses     = 1;
        underflows = 1;
        while (sf_noisy < superframes && cycle < watchdog) @(posedge clk);
      end
      default: while (sf_noisy < superframes && cycle < watchdog) @(posedge clk);
    endcase
    tally.check("superframes with channel errors decoded", sf_noisy >= superframes,
                $sformatf("%0d", sf_noisy));
    final_checks(losses, underflows);
    tally.finish();
  end

endmodule
