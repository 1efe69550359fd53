// =============================================================================
// sx_ilvsyn_tb.sv : interleaver and syndrome store testbench
// =============================================================================

module sx_ilvsyn_tb;

  parameter TX = 0;
  parameter MODE = 0;

  localparam SF_WORDS = 2040;
  localparam MAX_WORDS = 16384;
  localparam MAX_SF = 8;
  localparam LANES = 32;
  localparam SYN_TAIL = 160;
  localparam RD_LAT = 2;
  localparam TIMEOUT = 40000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic            in_valid;
  logic [   255:0] in_data;
  logic            in_sfs;
  logic            in_sf_end;
  logic            in_sf_ok;
  logic            ilv_sf_start;
  logic            ilv_sf_set;
  logic            ilv_seg_valid;
  logic            ilv_seg_set;
  logic [     4:0] ilv_seg_group;
  logic            ilv_seg_first;
  logic            ilv_seg_last;
  logic [     8:0] ilv_seg_hor_row;
  logic [   511:0] ilv_seg_hor_data;
  logic [     8:0] ilv_seg_slp_row;
  logic [   511:0] ilv_seg_slp_data;
  logic            syn_done;
  logic            syn_done_set;
  logic            syn_set;
  logic [    31:0] syn_rd_req;
  logic [32*9-1:0] syn_rd_row;
  logic [  1023:0] syn_rd_data;
  logic [    31:0] syn_wb_req;
  logic [32*9-1:0] syn_wb_row;
  logic [  1023:0] syn_wb_data;
  logic [    31:0] syn_xu_req;
  logic [32*9-1:0] syn_xu_row;
  logic [  1023:0] syn_xu_delta;

  sx_ilv #(
      .TX(TX)
  ) u_ilv (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_in_valid    (in_valid),
      .ilv_in_data     (in_data),
      .ilv_in_sfs      (in_sfs),
      .ilv_in_sf_end   (in_sf_end),
      .ilv_in_sf_ok    (in_sf_ok),
      .ilv_sf_start    (ilv_sf_start),
      .ilv_sf_set      (ilv_sf_set),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data)
  );

  sx_syn #(
      .MODE(MODE)
  ) u_syn (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data),
      .syn_done        (syn_done),
      .syn_done_set    (syn_done_set),
      .syn_set         (syn_set),
      .syn_rd_req      (syn_rd_req),
      .syn_rd_row      (syn_rd_row),
      .syn_rd_data     (syn_rd_data),
      .syn_wb_req      (syn_wb_req),
      .syn_wb_row      (syn_wb_row),
      .syn_wb_data     (syn_wb_data),
      .syn_xu_req      (syn_xu_req),
      .syn_xu_row      (syn_xu_row),
      .syn_xu_delta    (syn_xu_delta)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  longint unsigned cyc = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0d: %s", cyc, what);
    end
  endfunction

  task automatic finish_test();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "ilvsyn test failed");
    $finish(0);
  endtask

  // Seeded xorshift, so every run draws the same numbers
  logic [31:0] rng_state = 32'h2545_f491;

  function automatic logic [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic logic [255:0] rnd_word();
    logic [255:0] value;
    for (int k = 0; k < 8; k++) value[32*k+:32] = rnd();
    return value;
  endfunction

  always @(posedge clk) cyc <= cyc + 1;

  // ===========================================================================
  // Superframe stream
  // ===========================================================================

  logic   [255:0] words           [  MAX_WORDS];
  logic   [  3:0] flags           [  MAX_WORDS];
  logic   [ 31:0] expect_words    [MAX_SF*1024];
  logic   [ 31:0] meta            [   2+MAX_SF];
  string          vec_dir;
  string          pattern;
  string          test_name;

  int             word_count;
  int             sf_count;
  int             word_next = 0;
  int             sf_word = -1;
  int             sf_driven = -1;
  bit             reset_taken     [  MAX_WORDS];
  int             done_sf         [     MAX_SF];
  int             done_total;
  longint         last_word_edge  [     MAX_SF];
  bit             sf_set_expect   [     MAX_SF];
  int             expect_index    [     MAX_SF];
  bit             stream_done = 0;

  function automatic bit valid_slot(longint unsigned c);
    case (pattern)
      "full":   return 1'b1;
      "gear":   return (c % 11) < 9;
      "gaps":   return (c % 2550) < 2040;
      "random": return (rnd() % 100) < 72;
      default:  return 1'b1;
    endcase
  endfunction

  // Start edge of each sfs word, checked against ilv_sf_start
  longint sfs_edge[$];
  bit     sfs_set [$];

  task automatic drive_idle();
    in_valid  <= 1'b0;
    in_data   <= rnd_word();
    in_sfs    <= rnd() % 2;
    in_sf_end <= rnd() % 2;
    in_sf_ok  <= rnd() % 2;
  endtask

  // Reset, at start and where the stream asks for it in mid-traffic
  int reset_hold = 5;
  bit reset_request = 1'b0;

  always @(posedge clk) begin
    if (reset_request) begin
      reset_hold    = 3;
      reset_request = 1'b0;
    end
    if (reset_hold > 0) begin
      rst_n <= 1'b0;
      reset_hold--;
    end else begin
      rst_n <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || test_name == "ports") begin
      in_valid  <= 1'b0;
      in_sfs    <= 1'b0;
      in_sf_end <= 1'b0;
      in_sf_ok  <= 1'b0;
    end else if (word_next < word_count && flags[word_next][3] && !reset_taken[word_next]) begin
      reset_taken[word_next] = 1'b1;
      reset_request = 1'b1;
      sf_word = -1;
      drive_idle();
    end else if (word_next < word_count && valid_slot(cyc)) begin
      in_valid  <= 1'b1;
      in_data   <= words[word_next];
      in_sfs    <= flags[word_next][0];
      in_sf_end <= flags[word_next][1];
      in_sf_ok  <= flags[word_next][2];
      if (flags[word_next][0]) begin
        sf_word = 0;
        sf_driven++;
        sfs_edge.push_back(cyc + 2);
        sfs_set.push_back(sf_set_expect[sf_driven]);
      end else if (sf_word >= 0) begin
        sf_word++;
      end
      if (sf_word == SF_WORDS - 1) begin
        last_word_edge[sf_driven] = cyc + 1;
        sf_word = -1;
      end
      word_next++;
    end else begin
      drive_idle();
      if (word_next >= word_count) stream_done = 1;
    end
  end

  // ===========================================================================
  // Superframe start and set
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && test_name != "ports") begin
      if (sfs_edge.size() != 0 && sfs_edge[0] == cyc) begin
        check(ilv_sf_start === 1'b1 && ilv_sf_set === sfs_set[0], $sformatf(
              "ilv_sf_start/ilv_sf_set (set %0d expected)", sfs_set[0]));
        void'(sfs_edge.pop_front());
        void'(sfs_set.pop_front());
      end else if (ilv_sf_start !== 1'b0) begin
        check(1'b0, "ilv_sf_start without a superframe word");
      end
    end
  end

  // ===========================================================================
  // Syndrome read-out after syn_done
  // ===========================================================================

  int done_count = 0;
  int read_step = -1;
  int read_sf;
  bit read_set;
  int sf_mismatch    [  MAX_SF];
  int tail_max = 0;
  int pipe_step      [RD_LAT+1];
  int pipe_sf        [RD_LAT+1];


  // ===========================================================================
  // Iteration port model
  // ===========================================================================

  // Requests follow the port rules. A read never meets a cross update of its
  // row issued one or two edges earlier, whose visibility is left open.
  localparam PORT_CYCLES = 6000;

  logic   [31:0] model              [       2] [LANES] [32];
  longint        last_xu            [       2] [LANES] [32];
  longint        last_wb            [       2] [LANES] [32];
  int            hit_wb_rd = 0;
  int            hit_rd_wb_same = 0;
  int            hit_xu_wb = 0;
  int            hit_wb_xu = 0;
  int            hit_xu_xu = 0;
  logic   [31:0] port_expect        [RD_LAT+1] [LANES];
  logic   [31:0] port_valid         [RD_LAT+1];
  int            port_cycle = 0;

  task automatic port_step();
    logic [31:0] rd_req;
    logic [31:0] wb_req;
    logic [31:0] xu_req;
    logic        set;
    int          rows_used;

    rd_req = '0;
    wb_req = '0;
    xu_req = '0;
    set = (port_cycle < 64) ? port_cycle[5] : rnd() % 2;
    rows_used = (port_cycle < 3000) ? 2 : 32;

    for (int k = RD_LAT; k > 0; k--) begin
      port_expect[k] = port_expect[k-1];
      port_valid[k]  = port_valid[k-1];
    end
    port_valid[0] = '0;

    for (int lane = 0; lane < LANES; lane++) begin
      int          kind;
      int          rd_addr;
      int          wr_addr;
      logic [31:0] word;

      kind    = (port_cycle < 64) ? 2 : int'(rnd() % 5);
      rd_addr = (port_cycle < 64) ? 0 : int'(rnd() % rows_used);
      wr_addr = (port_cycle < 64) ? port_cycle % 32 : int'(rnd() % rows_used);
      word    = rnd();

      // kind 0 idle, 1 read, 2 write-back, 3 read and write-back, 4 cross update
      if ((kind == 1 || kind == 3) && (port_cycle - last_xu[set][lane][rd_addr] <= 2)) begin
        kind = (kind == 3) ? 2 : 0;
      end
      // Hazard coverage
      if ((kind == 1 || kind == 3) && last_wb[set][lane][rd_addr] == port_cycle - 1) hit_wb_rd++;
      if (kind == 3 && rd_addr == wr_addr) hit_rd_wb_same++;
      if ((kind == 2 || kind == 3) && last_xu[set][lane][wr_addr] == port_cycle - 1) hit_xu_wb++;
      if (kind == 4 && last_wb[set][lane][wr_addr] == port_cycle - 1) hit_wb_xu++;
      if (kind == 4 && last_xu[set][lane][wr_addr] == port_cycle - 1) hit_xu_xu++;

      if (kind == 1 || kind == 3) begin
        rd_req[lane] = 1'b1;
        syn_rd_row[9*lane+:9] <= {5'(rd_addr), 4'(lane % 16)};
        port_valid[0][lane]  = 1'b1;
        port_expect[0][lane] = model[set][lane][rd_addr];
      end
      if (kind == 2 || kind == 3) begin
        wb_req[lane] = 1'b1;
        syn_wb_row[9*lane+:9]    <= {5'(wr_addr), 4'(lane % 16)};
        syn_wb_data[32*lane+:32] <= word;
        model[set][lane][wr_addr]   = word;
        last_wb[set][lane][wr_addr] = port_cycle;
      end
      if (kind == 4) begin
        xu_req[lane] = 1'b1;
        syn_xu_row[9*lane+:9]     <= {5'(wr_addr), 4'(lane % 16)};
        syn_xu_delta[32*lane+:32] <= word;
        model[set][lane][wr_addr] ^= word;
        last_xu[set][lane][wr_addr] = port_cycle;
      end
    end

    syn_set    <= set;
    syn_rd_req <= rd_req;
    syn_wb_req <= wb_req;
    syn_xu_req <= xu_req;
    port_cycle++;
  endtask

  task automatic readout_step();
    // Compare the words requested two edges ago
    if (pipe_step[RD_LAT] >= 0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int row;
        int index;
        row   = 16 * pipe_step[RD_LAT] + lane % 16;
        index = expect_index[pipe_sf[RD_LAT]] * 1024 + (lane / 16) * 512 + row;
        if (syn_rd_data[32*lane+:32] !== expect_words[index]) begin
          sf_mismatch[pipe_sf[RD_LAT]]++;
          if (sf_mismatch[pipe_sf[RD_LAT]] <= 4) begin
            $display("  superframe %0d code %0d row %0d: got %08x expected %08x", pipe_sf[RD_LAT],
                     lane / 16, row, syn_rd_data[32*lane+:32], expect_words[index]);
          end
        end
      end
      if (pipe_step[RD_LAT] == 31) begin
        check(sf_mismatch[pipe_sf[RD_LAT]] == 0, $sformatf(
              "superframe %0d: %0d of 1024 words differ",
              pipe_sf[RD_LAT],
              sf_mismatch[pipe_sf[RD_LAT]]
              ));
      end
    end

    for (int k = RD_LAT; k > 0; k--) begin
      pipe_step[k] = pipe_step[k-1];
      pipe_sf[k]   = pipe_sf[k-1];
    end
    pipe_step[0] = -1;

    if (syn_done) begin
      longint tail;
      int sf;
      sf   = done_sf[done_count];
      tail = cyc - last_word_edge[sf];
      if (tail > tail_max) tail_max = int'(tail);
      check(syn_done_set === sf_set_expect[sf], $sformatf("syn_done_set of superframe %0d", sf));
      check(tail <= SYN_TAIL, $sformatf("tail %0d cycles", tail));
      if (meta[2+sf][0]) begin
        read_step = 0;
        read_sf   = sf;
        read_set  = syn_done_set;
      end
      done_count++;
    end

    syn_rd_req <= '0;
    if (read_step >= 0) begin
      syn_set    <= read_set;
      syn_rd_req <= '1;
      for (int lane = 0; lane < LANES; lane++) begin
        syn_rd_row[9*lane+:9] <= 9'(16 * read_step + lane % 16);
      end
      pipe_step[0] = read_step;
      pipe_sf[0]   = read_sf;
      read_step    = (read_step == 31) ? -1 : read_step + 1;
    end
  endtask

  task automatic port_check();
    for (int lane = 0; lane < LANES; lane++) begin
      if (port_valid[RD_LAT][lane]) begin
        check(syn_rd_data[32*lane+:32] === port_expect[RD_LAT][lane], $sformatf(
              "port lane %0d got %08x expected %08x",
              lane,
              syn_rd_data[32*lane+:32],
              port_expect[RD_LAT][lane]
              ));
      end
    end
    if (port_cycle < PORT_CYCLES) begin
      port_step();
    end else begin
      syn_rd_req <= '0;
      syn_wb_req <= '0;
      syn_xu_req <= '0;
      for (int k = RD_LAT; k > 0; k--) begin
        port_expect[k] = port_expect[k-1];
        port_valid[k]  = port_valid[k-1];
      end
      port_valid[0] = '0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      syn_set      <= 1'b0;
      syn_rd_req   <= '0;
      syn_rd_row   <= '0;
      syn_wb_req   <= '0;
      syn_wb_row   <= '0;
      syn_wb_data  <= '0;
      syn_xu_req   <= '0;
      syn_xu_row   <= '0;
      syn_xu_delta <= '0;
      for (int k = 0; k <= RD_LAT; k++) begin
        pipe_step[k]  = -1;
        pipe_sf[k]    = 0;
        port_valid[k] = '0;
      end
      for (int set = 0; set < 2; set++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int addr = 0; addr < 32; addr++) begin
            last_xu[set][lane][addr] = -10;
            last_wb[set][lane][addr] = -10;
          end
        end
      end
    end else if (test_name == "ports") begin
      port_check();
    end else begin
      readout_step();
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    word_count = 0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "missing +test");
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "full";

    if (test_name != "ports") begin
      int checked;
      if (!$value$plusargs("vec=%s", vec_dir)) $fatal(1, "missing +vec");
      $readmemh({vec_dir, "/meta.hex"}, meta);
      if (meta[0] === 'x || meta[0] > MAX_WORDS) $fatal(1, "bad meta.hex in %s", vec_dir);
      word_count = int'(meta[0]);
      sf_count   = int'(meta[1]);
      $readmemh({vec_dir, "/words.hex"}, words, 0, word_count - 1);
      $readmemh({vec_dir, "/flags.hex"}, flags, 0, word_count - 1);
      checked = 0;
      done_total = 0;
      for (int k = 0; k < sf_count; k++) begin
        // A superframe cut by a reset leaves the next one on set 0
        if (k == 0 || meta[2+k-1][1]) sf_set_expect[k] = 1'b0;
        else sf_set_expect[k] = sf_set_expect[k-1] ^ meta[2+k-1][0];
        expect_index[k] = checked;
        if (!meta[2+k][1]) begin
          done_sf[done_total] = k;
          done_total++;
          if (meta[2+k][0]) checked++;
        end
      end
      $readmemh({vec_dir, "/expect.hex"}, expect_words, 0, 1024 * checked - 1);
    end

    wait (rst_n === 1'b1);

    if (test_name == "ports") begin
      wait (port_cycle == PORT_CYCLES);
      repeat (RD_LAT + 2) @(posedge clk);
      $display("ports: wb-rd %0d, rd+wb %0d, xu-wb %0d, wb-xu %0d, xu-xu %0d on one row",
               hit_wb_rd, hit_rd_wb_same, hit_xu_wb, hit_wb_xu, hit_xu_xu);
      check(hit_wb_rd > 0 && hit_rd_wb_same > 0 && hit_xu_wb > 0 && hit_wb_xu > 0 && hit_xu_xu > 0,
            "port hazards not all exercised");
    end else begin
      fork
        wait (done_count == done_total && read_step < 0);
        begin
          repeat (TIMEOUT * sf_count) @(posedge clk);
          check(1'b0, $sformatf("time-out with %0d of %0d superframes done", done_count, done_total
                ));
        end
      join_any
      repeat (RD_LAT + 2) @(posedge clk);
      check(stream_done, "stream not fully driven");
      $display("%s: %0d superframes, tail at most %0d cycles", test_name, sf_count, tail_max);
    end
    finish_test();
  end

endmodule
