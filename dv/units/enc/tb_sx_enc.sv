// =============================================================================
// tb_sx_enc.sv : encoder unit testbench
// =============================================================================

module tb_sx_enc;

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam int HALF_PERIOD = 1;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_CYCLES = SX_ENC_DELAY + 16;
  localparam int HISTORY = 1 << 20;
  localparam int FILL_COL_LO = 124;
  localparam int FILL_COL_HI = 127;
  localparam int LAST_INFO_WORD = (SX_SF_OTU_ROWS * SX_OTU_ROW_HALVES - SX_FEC_HALVES - 1) / 2;
  localparam int FIRST_FEC_WORD = SX_INFO_HALVES / 2;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         aln_tx_valid = 1'b0;
  logic [255:0] aln_tx_data = '0;
  logic         aln_tx_sof = 1'b0;
  logic         aln_tx_sfs = 1'b0;
  logic         csr_tx_fec_en = 1'b0;
  wire          line_tx_valid;
  wire  [255:0] line_tx_data;
  wire          enc_tx_late;

  always #HALF_PERIOD clk = ~clk;

  sx_enc dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .aln_tx_valid (aln_tx_valid),
      .aln_tx_data  (aln_tx_data),
      .aln_tx_sof   (aln_tx_sof),
      .aln_tx_sfs   (aln_tx_sfs),
      .csr_tx_fec_en(csr_tx_fec_en),
      .line_tx_valid(line_tx_valid),
      .line_tx_data (line_tx_data),
      .enc_tx_late  (enc_tx_late)
  );

  // ===========================================================================
  // Seeded source
  // ===========================================================================

  longint unsigned rng_state;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic logic [255:0] rng_word();
    return {rng_next(), rng_next(), rng_next(), rng_next()};
  endfunction

  function automatic int rng_below(int limit);
    return int'(rng_next() % longint'(limit));
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  int log_fd;
  int edge_count = -1;
  int valid_errors = 0;
  int reset_edges = 0;
  int out_words = 0;
  bit in_valid_hist[HISTORY];

  // Edge 0 is the first edge with reset released. Output valid at edge n
  // must equal input valid at edge n - SX_ENC_DELAY, and zero before.
  always @(posedge clk) begin
    if (rst_n) begin
      edge_count <= edge_count + 1;
      in_valid_hist[edge_count+1] <= aln_tx_valid;
      if (aln_tx_valid) begin
        $fdisplay(log_fd, "I %0d %0d %0d %064h", edge_count + 1, aln_tx_sfs, csr_tx_fec_en,
                  aln_tx_data);
      end
      if (line_tx_valid) begin
        $fdisplay(log_fd, "O %0d %064h", edge_count + 1, line_tx_data);
        out_words <= out_words + 1;
      end
      if (enc_tx_late) begin
        $fdisplay(log_fd, "L %0d", edge_count + 1);
      end
      if (line_tx_valid !== ((edge_count + 1 >= SX_ENC_DELAY) ?
                             in_valid_hist[edge_count+1-SX_ENC_DELAY] : 1'b0)) begin
        if (valid_errors < 5) begin
          $display("valid mismatch at edge %0d", edge_count + 1);
        end
        valid_errors <= valid_errors + 1;
      end
    end else begin
      edge_count <= -1;
      if (reset_edges > 0 && line_tx_valid !== 1'b0) begin
        valid_errors <= valid_errors + 1;
      end
    end
    if (!rst_n) reset_edges <= reset_edges + 1;
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int frame_pos = 0;

  task automatic drive_idle();
    @(negedge clk);
    aln_tx_valid = 1'b0;
    aln_tx_sof   = 1'b0;
    aln_tx_sfs   = 1'b0;
    aln_tx_data  = rng_word();
  endtask

  task automatic drive_word(input logic [255:0] data, input bit sfs);
    @(negedge clk);
    aln_tx_valid = 1'b1;
    aln_tx_sfs   = sfs;
    aln_tx_sof   = (frame_pos == 0);
    aln_tx_data  = data;
    frame_pos    = (frame_pos + 1) % SX_FRAME_WORDS;
  endtask

  // Information half-word n carries column 1019 - n/4.
  function automatic bit half_in_fill(int half);
    int otu_row = half / SX_OTU_ROW_HALVES;
    int pos = half % SX_OTU_ROW_HALVES;
    int info = SX_INFO_HALVES * otu_row + pos;
    int col = 1019 - info / 4;
    return (pos < SX_INFO_HALVES) && (col >= FILL_COL_LO) && (col <= FILL_COL_HI);
  endfunction

  function automatic logic [255:0] sf_data(int word, bit fill_ones);
    logic [255:0] data = rng_word();
    if (fill_ones) begin
      if (half_in_fill(2 * word)) data[255:128] = '1;
      if (half_in_fill(2 * word + 1)) data[127:0] = '1;
    end
    return data;
  endfunction

  // Valid patterns
  localparam int PAT_FULL = 0;
  localparam int PAT_GEAR = 1;
  localparam int PAT_MAXGAP = 2;
  localparam int PAT_FOUR_FIVE = 3;
  localparam int PAT_LATE = 4;
  localparam int PAT_RANDOM = 5;
  localparam int PAT_PAUSE = 6;

  int pattern_phase = 0;
  int random_gaps[SX_SF_WORDS];
  int pause_word = 0;
  int pause_cycles = 0;

  task automatic gap_before_word(int pattern, int word);
    case (pattern)
      PAT_GEAR: begin
        // 9 valid cycles in every 11
        while (pattern_phase >= 9) begin
          drive_idle();
          pattern_phase = (pattern_phase + 1) % 11;
        end
        pattern_phase = (pattern_phase + 1) % 11;
      end
      PAT_FOUR_FIVE: begin
        while (pattern_phase >= 4) begin
          drive_idle();
          pattern_phase = (pattern_phase + 1) % 5;
        end
        pattern_phase = (pattern_phase + 1) % 5;
      end
      PAT_MAXGAP: begin
        if (word == 0) begin
          repeat (SX_SF_MAX_CYCLES - SX_SF_WORDS) drive_idle();
        end
      end
      PAT_RANDOM: begin
        // The idle allowance of one superframe spread over random words
        if (word == 0) begin
          foreach (random_gaps[i]) random_gaps[i] = 0;
          repeat (SX_SF_MAX_CYCLES - SX_SF_WORDS) begin
            random_gaps[rng_below(SX_SF_WORDS)] += 1;
          end
        end
        repeat (random_gaps[word]) drive_idle();
      end
      PAT_LATE: begin
        // The whole idle allowance falls before the last information word,
        // which makes the parity as late as the valid rules allow.
        if (word == LAST_INFO_WORD) begin
          repeat (SX_SF_MAX_CYCLES - SX_SF_WORDS) drive_idle();
        end
      end
      PAT_PAUSE: begin
        // Full rate with one pause
        if (word == pause_word) begin
          repeat (pause_cycles) drive_idle();
        end
      end
      default: ;
    endcase
  endtask

  // Full rate apart from one pause before the given word
  task automatic send_paused(int word, int cycles, bit fec_en);
    pause_word   = word;
    pause_cycles = cycles;
    send_superframe(PAT_PAUSE, fec_en, 1'b0, 1'b0);
  endtask

  // One superframe. The enable toggles right after the first word and at a
  // random point later, so only the value at the first word may count.
  task automatic send_superframe(int pattern, bit fec_en, bit fill_ones, bit scramble_csr,
                                 int words = SX_SF_WORDS);
    int flip_at = 1 + rng_below(SX_SF_WORDS - 2);
    for (int word = 0; word < words; word++) begin
      gap_before_word(pattern, word);
      if (word == 0) begin
        @(negedge clk);
        csr_tx_fec_en = fec_en;
        aln_tx_valid = 1'b1;
        aln_tx_sfs = 1'b1;
        aln_tx_sof = 1'b1;
        aln_tx_data = sf_data(0, fill_ones);
        frame_pos = 1;
      end else begin
        drive_word(sf_data(word, fill_ones), 1'b0);
        if (scramble_csr && (word == 1 || word == flip_at)) begin
          csr_tx_fec_en = ~csr_tx_fec_en;
        end
      end
    end
  endtask

  task automatic send_plain(int words);
    for (int word = 0; word < words; word++) begin
      drive_word(rng_word(), 1'b0);
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  string test_name;
  string log_name;

  task automatic run_test();
    case (test_name)
      "full": begin
        rng_state = 64'h5EED_0000_F011_0001;
        send_plain(37);
        repeat (4) send_superframe(PAT_FULL, 1'b1, 1'b0, 1'b0);
        send_plain(11);
      end
      "gear": begin
        rng_state = 64'h5EED_0000_6EA2_0911;
        repeat (4) send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0);
      end
      "four_five": begin
        rng_state = 64'h5EED_0000_0004_0005;
        repeat (3) send_superframe(PAT_FOUR_FIVE, 1'b1, 1'b0, 1'b0);
      end
      "fill": begin
        rng_state = 64'h5EED_0000_F111_0124;
        send_superframe(PAT_GEAR, 1'b1, 1'b1, 1'b0);
        repeat (3) send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0);
      end
      "toggle": begin
        rng_state = 64'h5EED_0000_7066_1E00;
        for (int sf = 0; sf < 5; sf++) begin
          send_superframe(PAT_MAXGAP, sf[0], 1'b0, 1'b1);
        end
      end
      "random": begin
        rng_state = 64'h5EED_0000_0A4D_0003;
        send_plain(1 + rng_below(40));
        for (int sf = 0; sf < 4; sf++) begin
          send_superframe(PAT_RANDOM, rng_below(4) != 0, 1'b0, 1'b1);
        end
      end
      "late": begin
        rng_state = 64'h5EED_0000_1A7E_2550;
        repeat (3) send_superframe(PAT_LATE, 1'b1, 1'b0, 1'b0);
      end
      "overdue": begin
        // At full rate words 119 and 2039 are 1,920 edges apart, so a pause
        // between them sets the span. Pages alternate, so the FEC-off
        // superframe leaves the page that the later late superframe finds.
        int at_limit = SX_TX_LATE_SPAN - (SX_SF_WORDS - 1 - FIRST_FEC_WORD);
        rng_state = 64'h5EED_0000_0D0E_2643;
        send_superframe(PAT_FULL, 1'b1, 1'b0, 1'b0);
        send_paused(1000, at_limit, 1'b1);
        send_paused(SX_SF_WORDS - 1, at_limit + 1, 1'b1);
        send_superframe(PAT_FULL, 1'b1, 1'b0, 1'b0);
        send_paused(1001, 2000, 1'b1);
        send_paused(1001, 2000, 1'b0);
        send_superframe(PAT_FULL, 1'b1, 1'b0, 1'b0);
        send_superframe(PAT_FULL, 1'b0, 1'b0, 1'b0);
        send_superframe(PAT_FULL, 1'b1, 1'b0, 1'b0);
        send_paused(LAST_INFO_WORD, at_limit + 1, 1'b1);
        send_paused(FIRST_FEC_WORD, 3000, 1'b1);
        send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0);
      end
      "reset": begin
        // Reset in the middle of a superframe, then clean traffic. Words
        // in flight at the reset are lost, and the log restarts there.
        rng_state = 64'h5EED_0000_2E5E_7000;
        send_plain(50);
        send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0);
        send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0, 700);
        @(negedge clk);
        rst_n = 1'b0;
        aln_tx_valid = 1'b0;
        repeat (RESET_CYCLES) @(negedge clk);
        $fdisplay(log_fd, "R");
        rst_n = 1'b1;
        frame_pos = 0;
        repeat (3) send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0);
      end
      "pause": begin
        // Bursts that resume near one latency after they began, so the
        // writes of the new burst meet the reads of the old one.
        int lengths[6] = '{2, 7, 64, 300, 511, 1000};
        rng_state = 64'h5EED_0000_9A05_E000;
        foreach (lengths[i]) begin
          for (int offset = -2; offset <= 2; offset++) begin
            send_plain(lengths[i]);
            repeat (SX_ENC_DELAY - lengths[i] + offset) drive_idle();
          end
        end
        repeat (2) send_superframe(PAT_GEAR, 1'b1, 1'b0, 1'b0);
      end
      default: begin
        $display("unknown test %s", test_name);
        $fatal(1);
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "full";
    if (!$value$plusargs("log=%s", log_name)) log_name = "enc.log";
    log_fd = $fopen(log_name, "w");
    rng_state = 64'h1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    run_test();
    repeat (DRAIN_CYCLES) drive_idle();
    $fclose(log_fd);
    $display("TB %s edges=%0d out_words=%0d valid_errors=%0d", test_name, edge_count, out_words,
             valid_errors);
    if (valid_errors != 0) $fatal(1, "valid errors");
    $finish;
  end

endmodule
