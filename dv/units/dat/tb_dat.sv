// =============================================================================
// tb_dat.sv : sx_dat delay, superframe and flip tests
// =============================================================================

module tb_dat;

  `include "sx_geom.vh"
  `include "sx_params.vh"

`ifdef TB_NF
  localparam int NF = `TB_NF;
`else
  localparam int NF = 12;
`endif
  localparam int ENG_INDEX = NF / 3 - 1;
  localparam int FQ_DEPTH = int'(SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]);
  localparam int D = SX_DAT_DELAY;
  localparam int QUEUES = 32;
  localparam int SF_WORDS = SX_SF_WORDS;
  localparam int PAIR_WORDS = SX_DAT_PAIR_WORDS;
  localparam int BUFFER_WORDS = SX_DAT_WORDS;
  localparam int FLIP_STOP = 300;

  // Valid patterns
  localparam int PAT_FULL = 0;
  localparam int PAT_9OF11 = 1;
  localparam int PAT_4OF5 = 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                clk;
  logic                rst_n;
  logic                aln_rx_valid;
  logic [       255:0] aln_rx_data;
  logic                aln_rx_sof;
  logic                aln_rx_sfs;
  logic                dat_sf_start;
  logic [         5:0] dat_sf_base;
  logic [      NF-1:0] itr_flip_valid;
  logic [         5:0] itr_flip_base;
  logic [   NF*11-1:0] itr_flip_word;
  logic [    NF*8-1:0] itr_flip_bit;
  logic [      NF-1:0] itr_flip_code;
  logic [QUEUES*5-1:0] dat_fq_level;
  logic [        31:0] dat_done_valid;
  logic [        31:0] dat_done_code;
  logic [        31:0] dat_done_old;
  logic                sys_rx_valid;
  logic [       255:0] sys_rx_data;
  logic                sys_rx_sof;

  sx_dat #(
      .NF      (NF),
      .FQ_DEPTH(FQ_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_data   (aln_rx_data),
      .aln_rx_sof    (aln_rx_sof),
      .aln_rx_sfs    (aln_rx_sfs),
      .dat_sf_start  (dat_sf_start),
      .dat_sf_base   (dat_sf_base),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_base (itr_flip_base),
      .itr_flip_word (itr_flip_word),
      .itr_flip_bit  (itr_flip_bit),
      .itr_flip_code (itr_flip_code),
      .dat_fq_level  (dat_fq_level),
      .dat_done_valid(dat_done_valid),
      .dat_done_code (dat_done_code),
      .dat_done_old  (dat_done_old),
      .sys_rx_valid  (sys_rx_valid),
      .sys_rx_data   (sys_rx_data),
      .sys_rx_sof    (sys_rx_sof)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  function automatic int unsigned rnd_below(int unsigned limit);
    return rnd() % limit;
  endfunction

  function automatic logic [255:0] rnd_word();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = rnd();
    return word;
  endfunction

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    logic        valid;
    logic        sof;
    int unsigned seq;
  } in_rec_t;

  typedef struct {
    int unsigned first_seq;
    int unsigned first_edge;
    int unsigned last_edge;
    int unsigned base;
    bit          complete;
  } sf_rec_t;

  typedef struct {
    logic        code;
    logic        old;
    int unsigned due;
  } done_rec_t;

  int unsigned         edge_count;
  int unsigned         seq_next;
  in_rec_t             in_hist         [int unsigned];
  logic        [255:0] ref_word        [int unsigned];
  sf_rec_t             sf_list         [     $];
  done_rec_t           done_expect     [QUEUES]       [$];
  int unsigned         ref_ptr;
  bit                  ref_in_sf;
  int unsigned         ref_sf_count;
  int unsigned         base_expect     [     $];

  int unsigned         errors;
  int unsigned         words_checked;
  int unsigned         flips_issued;
  int unsigned         flips_checked;
  int unsigned         starts_checked;
  int unsigned         writes_deferred;
  int unsigned         checker_base;

  // Traffic generator state
  int unsigned         gen_pattern;
  int unsigned         gen_phase;
  int unsigned         gen_sf_left;
  int unsigned         gen_frame_pos;
  int unsigned         flip_rate;
  bit                  gen_stop_mid;
  int unsigned         repeat_rate;
  bit                  one_queue;
  logic        [ 10:0] last_flip_word  [    NF];
  logic                last_flip_valid [    NF];

  // Level and pushes of each flip queue in the cycle before, the cycles that
  // pushed more than five flips into one queue and the highest level seen
  int unsigned         level_prev      [QUEUES];
  int unsigned         pushes_prev     [QUEUES];
  int unsigned         wide_pushes;
  int unsigned         level_max;

  function automatic void ref_clear();
    edge_count = 0;
    seq_next   = 0;
    in_hist.delete();
    ref_word.delete();
    sf_list.delete();
    base_expect.delete();
    for (int q = 0; q < QUEUES; q++) done_expect[q].delete();
    ref_ptr = 0;
    ref_in_sf = 0;
    ref_sf_count = 0;
    for (int i = 0; i < NF; i++) last_flip_valid[i] = 0;
  endfunction

  // Reference address rule
  function automatic int unsigned ref_next_pair_start(int unsigned addr);
    return ((addr / PAIR_WORDS + 1) * PAIR_WORDS) % BUFFER_WORDS;
  endfunction

  function automatic void ref_place(logic sfs);
    int unsigned addr;
    addr = ref_ptr;
    if (sfs) begin
      if (addr % PAIR_WORDS != 0) addr = ref_next_pair_start(addr);
      base_expect.push_back(addr / PAIR_WORDS);
      ref_in_sf = 1;
      ref_sf_count = 0;
    end
    if (ref_in_sf && ref_sf_count == SF_WORDS - 1) begin
      ref_ptr   = ref_next_pair_start(addr);
      ref_in_sf = 0;
    end else begin
      ref_ptr = (addr + 1) % BUFFER_WORDS;
      if (ref_in_sf) ref_sf_count++;
    end
  endfunction

  function automatic void fail(string what);
    if (errors < 20) $display("ERROR edge %0d: %s", edge_count, what);
    errors++;
  endfunction

  // ===========================================================================
  // Input side
  // ===========================================================================

  function automatic bit pattern_valid();
    case (gen_pattern)
      PAT_9OF11: return (gen_phase % 11) < 9;
      PAT_4OF5:  return (gen_phase % 5) < 4;
      default:   return 1;
    endcase
  endfunction

  // Drive one input word for the coming edge, opening a superframe on request
  function automatic void drive_word(bit valid, bit open_sf);
    int unsigned e;
    e = edge_count + 1;
    aln_rx_valid = valid;
    aln_rx_sfs = 0;
    aln_rx_sof = 0;
    aln_rx_data = rnd_word();
    if (valid) begin
      if (open_sf) begin
        gen_sf_left = SF_WORDS;
        gen_frame_pos = 0;
        aln_rx_sfs = 1;
        sf_list.push_back('{seq_next, e, 0, 0, 0});
      end
      if (gen_sf_left != 0) begin
        aln_rx_sof = (gen_frame_pos % SX_FRAME_WORDS) == 0;
        gen_frame_pos++;
        gen_sf_left--;
        if (gen_sf_left == 0) begin
          sf_list[$].last_edge = e;
          sf_list[$].complete  = 1;
        end
      end
      ref_place(aln_rx_sfs);
      if (open_sf) sf_list[$].base = base_expect[$];
      ref_word[seq_next] = aln_rx_data;
      in_hist[e] = '{1'b1, aln_rx_sof, seq_next};
      seq_next++;
    end else begin
      in_hist[e] = '{1'b0, 1'b0, 0};
    end
  endfunction

  // ===========================================================================
  // Flip side
  // ===========================================================================

  function automatic void drive_flips();
    int unsigned e;
    int unsigned pushes    [QUEUES];
    int          sf;
    int unsigned word;
    int unsigned first_word;
    int          first_queue;
    int unsigned queue;
    int unsigned level;
    int unsigned bit_index;
    int unsigned seq;
    logic        code;
    e = edge_count + 1;
    itr_flip_valid = '0;
    itr_flip_base = '0;
    itr_flip_word = '0;
    itr_flip_bit = '0;
    itr_flip_code = '0;
    for (int q = 0; q < QUEUES; q++) pushes[q] = 0;

    // Latest complete superframe whose flip window is open
    sf = -1;
    for (int i = 0; i < sf_list.size(); i++) begin
      if (sf_list[i].complete && e > sf_list[i].last_edge + 8 &&
          e + FLIP_STOP < sf_list[i].first_edge + D)
        sf = i;
    end
    if (sf < 0 || flip_rate == 0) begin
      for (int i = 0; i < NF; i++) last_flip_valid[i] = 0;
      return;
    end
    itr_flip_base = sf_list[sf].base[5:0];

    first_word  = 0;
    first_queue = -1;
    for (int lane = 0; lane < NF; lane++) begin
      if (rnd_below(1000) >= flip_rate) begin
        last_flip_valid[lane] = 0;
        continue;
      end
      word = rnd_below(SF_WORDS);
      if (rnd_below(100) < repeat_rate) begin
        if (lane > 0 && itr_flip_valid[lane-1] && rnd_below(2) == 0)
          word = itr_flip_word[(lane-1)*11+:11];
        else if (last_flip_valid[lane]) word = last_flip_word[lane];
      end

      // Every lane into the queue of the first one
      if (one_queue && first_queue >= 0) begin
        word = PAIR_WORDS * (first_queue / 2) + 2 * rnd_below(PAIR_WORDS / 2) + first_queue % 2;
        if (word >= SF_WORDS) word = first_word;
      end
      queue = 2 * (word / PAIR_WORDS) + (word % 2);
      if (first_queue < 0) begin
        first_word  = word;
        first_queue = queue;
      end

      // Room left by the level and the pushes of the cycle before
      level = dat_fq_level[queue*5+:5];
      if (level_prev[queue] + pushes_prev[queue] + pushes[queue] >= FQ_DEPTH) begin
        last_flip_valid[lane] = 0;
        continue;
      end
      bit_index = rnd_below(256);
      code = rnd_below(2);
      seq = sf_list[sf].first_seq + word;
      if (!ref_word.exists(seq)) begin
        fail($sformatf("flip target seq %0d no longer held", seq));
        continue;
      end
      itr_flip_valid[lane] = 1;
      itr_flip_word[lane*11+:11] = word[10:0];
      itr_flip_bit[lane*8+:8] = bit_index[7:0];
      itr_flip_code[lane] = code;
      done_expect[queue].push_back('{code, ref_word[seq][bit_index],
                                   e + SX_FLIP_LAT + SX_FLIP_CYCLES * (level + pushes[queue])});
      ref_word[seq][bit_index] = ~ref_word[seq][bit_index];
      pushes[queue]++;
      flips_issued++;
      last_flip_valid[lane] = 1;
      last_flip_word[lane]  = word[10:0];
    end
  endfunction

  // Pushes of the flips set for the next edge
  function automatic void note_pushes();
    int unsigned word;
    int unsigned queue;
    for (int q = 0; q < QUEUES; q++) begin
      level_prev[q]  = dat_fq_level[q*5+:5];
      pushes_prev[q] = 0;
      if (level_prev[q] > level_max) level_max = level_prev[q];
    end
    for (int lane = 0; lane < NF; lane++) begin
      if (itr_flip_valid[lane]) begin
        word  = itr_flip_word[lane*11+:11];
        queue = 2 * (word / PAIR_WORDS) + (word % 2);
        pushes_prev[queue]++;
      end
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (pushes_prev[q] > 5) wide_pushes++;
    end
  endfunction

  // ===========================================================================
  // Output checks, after each edge
  // ===========================================================================

  function automatic void check_outputs();
    in_rec_t rec;
    int unsigned src;

    // Stream delay and data
    rec = '{1'b0, 1'b0, 0};
    if (edge_count + 1 > D) begin
      src = edge_count + 1 - D;
      if (in_hist.exists(src)) begin
        rec = in_hist[src];
        in_hist.delete(src);
      end
    end
    if (sys_rx_valid !== rec.valid || sys_rx_sof !== rec.sof) begin
      fail($sformatf(
           "sys_rx valid/sof %b%b, expected %b%b", sys_rx_valid, sys_rx_sof, rec.valid, rec.sof));
    end else if (rec.valid) begin
      if (sys_rx_data !== ref_word[rec.seq])
        fail($sformatf("sys_rx_data of seq %0d differs", rec.seq));
      else words_checked++;
      ref_word.delete(rec.seq);
    end

    // Superframe base
    if (dat_sf_start) begin
      if (base_expect.size() == 0) fail("dat_sf_start without a superframe");
      else begin
        if (dat_sf_base != base_expect[0])
          fail($sformatf("dat_sf_base %0d, expected %0d", dat_sf_base, base_expect[0]));
        else starts_checked++;
        void'(base_expect.pop_front());
      end
    end

    // Flip reports
    for (int q = 0; q < QUEUES; q++) begin
      if (dat_done_valid[q]) begin
        if (done_expect[q].size() == 0) fail($sformatf("queue %0d reports an extra flip", q));
        else begin
          if (dat_done_code[q] !== done_expect[q][0].code || dat_done_old[q] !== done_expect[q][0].old)
            fail($sformatf(
                 "queue %0d report code/old %b%b, expected %b%b",
                 q,
                 dat_done_code[q],
                 dat_done_old[q],
                 done_expect[q][0].code,
                 done_expect[q][0].old
                 ));
          else if (edge_count > done_expect[q][0].due)
            fail($sformatf(
                 "queue %0d flip landed at %0d, due %0d", q, edge_count, done_expect[q][0].due));
          else flips_checked++;
          void'(done_expect[q].pop_front());
        end
      end
    end
  endfunction

  // ===========================================================================
  // Command sequencer
  // ===========================================================================

  typedef enum int {
    CMD_RESET,
    CMD_WORDS,
    CMD_WORDS_SF,
    CMD_IDLE,
    CMD_PATTERN,
    CMD_FLIPS,
    CMD_STOP_MID,
    CMD_ONE_QUEUE,
    CMD_LEFTOVERS,
    CMD_END
  } cmd_kind_t;

  typedef struct {
    cmd_kind_t   kind;
    int unsigned count;
    int unsigned arg;
  } cmd_t;

  cmd_t        cmd_list       [$];
  int unsigned cmd_sent;
  int unsigned cmd_reset_wait;
  bit          cmd_started;
  event        test_done;

  function automatic void push(cmd_kind_t kind, int unsigned count = 0, int unsigned arg = 0);
    cmd_list.push_back('{kind, count, arg});
  endfunction

  function automatic void drive_idle();
    aln_rx_valid = 0;
    aln_rx_sfs = 0;
    aln_rx_sof = 0;
    aln_rx_data = '0;
    itr_flip_valid = '0;
    itr_flip_base = '0;
    itr_flip_word = '0;
    itr_flip_bit = '0;
    itr_flip_code = '0;
  endfunction

  function automatic void check_leftovers();
    for (int q = 0; q < QUEUES; q++)
    if (done_expect[q].size() != 0)
      fail($sformatf("queue %0d: %0d flips never reported", q, done_expect[q].size()));
    if (base_expect.size() != 0) fail("superframe start not reported");
  endfunction

  // Edge counter since the last reset release
  always @(posedge clk) begin
    if (rst_n && cmd_started) edge_count++;
    if (rst_n && u_dut.dat_bk_buffer_req_q1 != '0) writes_deferred++;
  end

  // Outputs of the last edge are checked, then inputs for the next edge set
  always @(negedge clk) begin
    bit stepped;
    if (rst_n && cmd_started && edge_count != 0) check_outputs();
    stepped = 0;
    while (!stepped && cmd_list.size() != 0) begin
      case (cmd_list[0].kind)
        CMD_RESET: begin
          if (cmd_reset_wait == 0) begin
            rst_n = 0;
            drive_idle();
            cmd_reset_wait = 1;
            stepped = 1;
          end else if (cmd_reset_wait < 3) begin
            cmd_reset_wait++;
            stepped = 1;
          end else begin
            rst_n = 1;
            cmd_reset_wait = 0;
            cmd_started = 1;
            ref_clear();
            flips_issued = flips_checked;
            gen_sf_left  = 0;
            void'(cmd_list.pop_front());
          end
        end
        CMD_WORDS, CMD_WORDS_SF: begin
          if (cmd_sent < cmd_list[0].count || (gen_sf_left != 0 && !gen_stop_mid)) begin
            if (pattern_valid()) begin
              drive_word(1, cmd_list[0].kind == CMD_WORDS_SF && cmd_sent == 0);
              cmd_sent++;
            end else begin
              drive_word(0, 0);
            end
            gen_phase++;
            drive_flips();
            stepped = 1;
          end else begin
            cmd_sent = 0;
            void'(cmd_list.pop_front());
          end
        end
        CMD_IDLE: begin
          if (cmd_sent < cmd_list[0].count) begin
            drive_word(0, 0);
            drive_flips();
            cmd_sent++;
            stepped = 1;
          end else begin
            cmd_sent = 0;
            void'(cmd_list.pop_front());
          end
        end
        CMD_PATTERN: begin
          gen_pattern = cmd_list[0].arg;
          void'(cmd_list.pop_front());
        end
        CMD_FLIPS: begin
          flip_rate   = cmd_list[0].count;
          repeat_rate = cmd_list[0].arg;
          void'(cmd_list.pop_front());
        end
        CMD_STOP_MID: begin
          gen_stop_mid = cmd_list[0].arg != 0;
          void'(cmd_list.pop_front());
        end
        CMD_ONE_QUEUE: begin
          one_queue = cmd_list[0].arg != 0;
          void'(cmd_list.pop_front());
        end
        CMD_LEFTOVERS: begin
          check_leftovers();
          void'(cmd_list.pop_front());
        end
        default: begin
          drive_idle();
          void'(cmd_list.pop_front());
          ->test_done;
          stepped = 1;
        end
      endcase
    end
    note_pushes();
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  int unsigned tests_passed;
  int unsigned tests_failed;

  function automatic void begin_test(string name, int unsigned seed);
    $display("test %s (seed %0d)", name, seed);
    rnd_state = seed;
    errors = 0;
    words_checked = 0;
    flips_issued = 0;
    flips_checked = 0;
    starts_checked = 0;
    writes_deferred = 0;
    checker_base = sx_dat_chk_pkg::failures;
    gen_pattern = PAT_FULL;
    gen_phase = 0;
    gen_sf_left = 0;
    gen_stop_mid = 0;
    flip_rate = 0;
    repeat_rate = 0;
    one_queue = 0;
    wide_pushes = 0;
    level_max = 0;
    push(CMD_RESET);
  endfunction

  function automatic void push_drain();
    push(CMD_IDLE, D + 40);
    push(CMD_LEFTOVERS);
  endfunction

  function automatic void end_test(string name, int unsigned min_words, int unsigned min_flips,
                                   int unsigned min_starts);
    if (words_checked < min_words) fail($sformatf("only %0d words checked", words_checked));
    if (flips_checked < min_flips || flips_checked != flips_issued)
      fail($sformatf("%0d of %0d flips checked", flips_checked, flips_issued));
    if (starts_checked < min_starts)
      fail($sformatf("only %0d superframe starts checked", starts_checked));
    if (sx_dat_chk_pkg::failures != checker_base)
      fail($sformatf("%0d assertion failures", sx_dat_chk_pkg::failures - checker_base));
    $display("  %0d words, %0d flips, %0d superframes, %0d deferred writes, %0d errors",
             words_checked, flips_checked, starts_checked, writes_deferred, errors);
    if (errors == 0) begin
      tests_passed++;
      $display("  PASS %s", name);
    end else begin
      tests_failed++;
      $display("  FAIL %s", name);
    end
  endfunction

  initial begin
    string name;
    rst_n = 1;
    drive_idle();
    tests_passed = 0;
    tests_failed = 0;
    cmd_sent = 0;
    cmd_reset_wait = 0;
    cmd_started = 0;

    for (int test = 0; test < 9; test++) begin
      case (test)

        // Stream delay with the three valid patterns
        0, 1, 2: begin
          name = test == 0 ? "delay_full" : test == 1 ? "delay_9of11" : "delay_4of5";
          begin_test(name, 32'h5EED_0001 + test);
          push(CMD_PATTERN, 0, test == 0 ? PAT_FULL : test == 1 ? PAT_9OF11 : PAT_4OF5);
          push(CMD_WORDS, 3000);
          push_drain();
        end

        // Words 0 to 31, silence until word 0 is read out, then a burst.
        // The restart is swept across the edges where the first new word
        // meets the read of word 0, 1 or 2. Every block is 256 words long to
        // keep word 0 of the next block on a pair boundary.
        3: begin
          name = "gap_restart";
          begin_test(name, 32'h5EED_0004);
          for (int offset = -6; offset <= -2; offset++) begin
            push(CMD_WORDS, 32);
            push(CMD_IDLE, D - 32 + offset);
            push(CMD_WORDS, 224);
            push(CMD_IDLE, 300 - offset);
          end
          push_drain();
        end

        4: begin
          name = "sf_back_to_back";
          begin_test(name, 32'h5EED_0005);
          push(CMD_PATTERN, 0, PAT_9OF11);
          push(CMD_FLIPS, 30, 0);
          push(CMD_WORDS, 77);
          repeat (4) push(CMD_WORDS_SF, SF_WORDS);
          push(CMD_PATTERN, 0, PAT_FULL);
          repeat (2) push(CMD_WORDS_SF, SF_WORDS);
          push_drain();
        end

        5: begin
          name = "sf_separated";
          begin_test(name, 32'h5EED_0006);
          push(CMD_PATTERN, 0, PAT_4OF5);
          push(CMD_FLIPS, 30, 0);
          push(CMD_WORDS, 5);
          for (int i = 0; i < 4; i++) begin
            push(CMD_WORDS_SF, SF_WORDS);
            push(CMD_WORDS, 1 + rnd_below(300));
          end
          push(CMD_WORDS_SF, SF_WORDS);
          push(CMD_WORDS, 127);
          push(CMD_WORDS_SF, SF_WORDS);
          push(CMD_WORDS, 128);
          push_drain();
        end

        6: begin
          name = "flip_repeat";
          begin_test(name, 32'h5EED_0007);
          push(CMD_FLIPS, 120, 60);
          push(CMD_WORDS, 200);
          repeat (3) push(CMD_WORDS_SF, SF_WORDS);
          push_drain();
        end

        // Every lane into one flip queue, so that a queue takes as many
        // flips in one cycle as its room allows
        7: begin
          name = "flip_one_queue";
          begin_test(name, 32'h5EED_0009);
          push(CMD_FLIPS, 1000, 0);
          push(CMD_ONE_QUEUE, 0, 1);
          push(CMD_WORDS, 200);
          repeat (2) push(CMD_WORDS_SF, SF_WORDS);
          push(CMD_ONE_QUEUE, 0, 0);
          push_drain();
        end

        // Reset with a superframe open and flips in flight, then a word on
        // the first edge after release
        default: begin
          name = "reset_mid";
          begin_test(name, 32'h5EED_0008);
          push(CMD_PATTERN, 0, PAT_9OF11);
          push(CMD_FLIPS, 60, 0);
          push(CMD_WORDS, 300);
          push(CMD_WORDS_SF, SF_WORDS);
          push(CMD_STOP_MID, 0, 1);
          push(CMD_WORDS_SF, 1500);
          push(CMD_STOP_MID, 0, 0);
          push(CMD_RESET);
          push(CMD_PATTERN, 0, PAT_FULL);
          push(CMD_WORDS, 200);
          push(CMD_PATTERN, 0, PAT_9OF11);
          push(CMD_WORDS_SF, SF_WORDS);
          push(CMD_WORDS, 50);
          push_drain();
        end
      endcase
      push(CMD_END);
      @(test_done);
      case (test)
        0, 1, 2: end_test(name, 3000, 0, 0);
        3: begin
          if (writes_deferred < 50) fail($sformatf("only %0d deferred writes", writes_deferred));
          end_test(name, 5 * 256, 0, 0);
        end
        4: end_test(name, 6 * SF_WORDS, 1000, 6);
        5: end_test(name, 6 * SF_WORDS, 1000, 6);
        6: end_test(name, 3 * SF_WORDS, 3000, 3);
        7: begin
          if (wide_pushes == 0) fail("no cycle pushed more than five flips into one queue");
          if (level_max != FQ_DEPTH)
            fail($sformatf("highest flip queue level %0d, depth %0d", level_max, FQ_DEPTH));
          $display("  %0d queue pushes of more than five flips, highest level %0d of %0d",
                   wide_pushes, level_max, FQ_DEPTH);
          end_test(name, 2 * SF_WORDS, 3000, 2);
        end
        default: end_test(name, SF_WORDS + 250, 100, 1);
      endcase
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "sx_dat tests failed");
    $finish;
  end

endmodule
