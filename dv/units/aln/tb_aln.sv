// =============================================================================
// tb_aln.sv : frame aligner and transmit framer testbench
// =============================================================================

module tb_aln;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int WordBytes = 32;
  localparam int FrameWords = 510;
  localparam int FrameBytes = FrameWords * WordBytes;
  localparam int SfWords = 2040;
  localparam int MaxFrames = 64;
  localparam logic [47:0] Fas = 48'hF6F6F6282828;
  localparam int LofDefault = 2569;

  localparam longint SeedOffsets = 64'h414C_4E4F_4646_5345;
  localparam longint SeedOof = 64'h414C_4E4F_4F46_0001;
  localparam longint SeedLof = 64'h414C_4E4C_4F46_0002;
  localparam longint SeedMfas = 64'h414C_4E4D_4641_0003;
  localparam longint SeedSlip = 64'h414C_4E53_4C49_0004;
  localparam longint SeedFakeIf = 64'h414C_4E46_4946_0005;
  localparam longint SeedFakeOof = 64'h414C_4E46_4F4F_0006;
  localparam longint SeedBer = 64'h414C_4E42_4552_0007;
  localparam longint SeedGaps = 64'h414C_4E47_4150_0008;
  localparam longint SeedReset = 64'h414C_4E52_5354_0009;
  localparam longint SeedTx = 64'h414C_4E54_5800_000A;

  typedef enum int {
    VALID_ALWAYS,
    VALID_9_OF_11,
    VALID_4_OF_5,
    VALID_2040_510,
    VALID_RANDOM
  } valid_mode_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUTs
  // ---------------------------------------------------------------------------

  logic         clk = 1'b0;
  logic         rst_n;
  logic         line_rx_valid;
  logic [255:0] line_rx_data;
  logic [ 15:0] csr_lof_frames;
  wire          aln_rx_valid;
  wire  [255:0] aln_rx_data;
  wire          aln_rx_sof;
  wire          aln_rx_sfs;
  wire          aln_rx_sf_end;
  wire          aln_rx_sf_ok;
  wire          aln_rx_oof;
  wire          aln_rx_lof;
  wire          aln_rx_mfas_lock;
  wire          aln_rx_slip;
  wire          aln_rx_lom;

  logic         sys_tx_valid;
  logic [255:0] sys_tx_data;
  logic         sys_tx_sof;
  wire          aln_tx_valid;
  wire  [255:0] aln_tx_data;
  wire          aln_tx_sof;
  wire          aln_tx_sfs;
  wire          aln_tx_framed;
  wire          aln_tx_sof_err;

  always #5 clk = ~clk;

  sx_aln_rx u_aln_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_rx_valid   (line_rx_valid),
      .line_rx_data    (line_rx_data),
      .csr_lof_frames  (csr_lof_frames),
      .aln_rx_valid    (aln_rx_valid),
      .aln_rx_data     (aln_rx_data),
      .aln_rx_sof      (aln_rx_sof),
      .aln_rx_sfs      (aln_rx_sfs),
      .aln_rx_sf_end   (aln_rx_sf_end),
      .aln_rx_sf_ok    (aln_rx_sf_ok),
      .aln_rx_oof      (aln_rx_oof),
      .aln_rx_lof      (aln_rx_lof),
      .aln_rx_mfas_lock(aln_rx_mfas_lock),
      .aln_rx_slip     (aln_rx_slip),
      .aln_rx_lom      (aln_rx_lom)
  );

  sx_aln_tx u_aln_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .sys_tx_valid  (sys_tx_valid),
      .sys_tx_data   (sys_tx_data),
      .sys_tx_sof    (sys_tx_sof),
      .aln_tx_valid  (aln_tx_valid),
      .aln_tx_data   (aln_tx_data),
      .aln_tx_sof    (aln_tx_sof),
      .aln_tx_sfs    (aln_tx_sfs),
      .aln_tx_framed (aln_tx_framed),
      .aln_tx_sof_err(aln_tx_sof_err)
  );

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------

  longint unsigned rng_state;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic int rng_below(int limit);
    return int'((rng_next() >> 20) % longint'(limit));
  endfunction

  function automatic real rng_unit();
    return real'((rng_next() >> 11) + 1) / 9007199254740993.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [255:0] data;
    bit sof;
    bit sfs;
    bit sf_end;
    bit sf_ok;
    bit oof;
    bit lof;
    bit lock;
    bit slip;
    bit lom;
  } rx_expect_t;

  class RxModel;
    bit oof;
    int offset;
    bit [31:0] history[FrameWords];
    int words;
    int pos;
    int bad_run;
    bit lof;
    int persist;
    bit lock;
    bit seen;
    int mfas;
    int miss;
    bit sf_active;
    int sf_count;
    bit sf_good;
    logic [255:0] prev;

    function void reset();
      oof = 1;
      offset = 0;
      foreach (history[i]) history[i] = '0;
      words = 0;
      pos = 0;
      bad_run = 0;
      lof = 0;
      persist = 0;
      lock = 0;
      seen = 0;
      mfas = 0;
      miss = 0;
      sf_active = 0;
      sf_count = 0;
      sf_good = 0;
      prev = '0;
    endfunction

    function rx_expect_t step(logic [255:0] cur, int lof_frames);
      rx_expect_t e;
      logic [7:0] pair[64];
      bit hits[32];
      int errors = 0;
      bit due, check, bad, acquire, start, oof_set, oof_next;
      bit [31:0] found, confirmed;
      int acquire_offset = 0;
      int use_offset;
      int mfas_rx;

      for (int i = 0; i < 32; i++) begin
        pair[i] = prev[255-8*i-:8];
        pair[32+i] = cur[255-8*i-:8];
      end
      for (int o = 0; o < 32; o++) begin
        hits[o] = 1;
        for (int j = 0; j < 6; j++) if (pair[o+j] != Fas[47-8*j-:8]) hits[o] = 0;
      end
      for (int j = 0; j < 6; j++) errors += $countones(pair[offset+j] ^ Fas[47-8*j-:8]);

      // search over the word slots of one frame period
      found = '0;
      if (oof) for (int o = 0; o < 32; o++) found[o] = hits[o];
      confirmed = found & history[words%FrameWords];
      history[words%FrameWords] = found;
      words++;
      acquire = (confirmed != 0);
      for (int o = 31; o >= 0; o--) if (confirmed[o]) acquire_offset = o;

      // frame state
      due = (pos == FrameWords - 1);
      check = !oof && due;
      bad = check && errors >= 6;
      oof_set = bad && bad_run == 4;
      start = check || acquire;
      use_offset = acquire ? acquire_offset : offset;
      oof_next = acquire ? 0 : (oof || oof_set);
      e.slip = bad;

      if (start) pos = 0;
      else if (!oof) pos++;
      if (acquire || oof_set) bad_run = 0;
      else if (check) bad_run = bad ? bad_run + 1 : 0;

      // loss of frame, counted in words of the present state
      if (oof_next != oof) persist = 1;
      else persist++;
      if (persist / FrameWords >= lof_frames) lof = oof_next;
      oof = oof_next;
      offset = use_offset;

      // multiframe
      e.lom = 0;
      if (start) begin
        mfas_rx = pair[use_offset+6];
        if (lock) begin
          if (mfas_rx == ((mfas + 1) & 255)) begin
            miss = 0;
            mfas = (mfas + 1) & 255;
          end else if (miss == 4) begin
            e.lom = 1;
            lock  = 0;
            miss  = 0;
            mfas  = mfas_rx;
          end else begin
            miss++;
            mfas = (mfas + 1) & 255;
          end
        end else begin
          lock = seen && (mfas_rx == ((mfas + 1) & 255));
          mfas = mfas_rx;
          miss = 0;
        end
        seen = 1;
        if (oof_set) begin
          e.lom = e.lom || lock;
          lock  = 0;
          seen  = 0;
          miss  = 0;
        end
      end

      // superframe
      e.sf_end = sf_active && sf_count == SfWords;
      e.sfs = start && !oof && lock && (mfas % 4 == 0) && !(sf_active && !e.sf_end);
      e.sof = e.sfs || (sf_active && !e.sf_end && sf_count % FrameWords == 0);
      e.sf_ok = e.sf_end && sf_good && !oof && lock && !bad;
      if (e.sfs) begin
        sf_active = 1;
        sf_count  = 1;
        sf_good   = 1;
      end else if (e.sf_end) begin
        sf_active = 0;
        sf_count  = 0;
      end else if (sf_active) begin
        sf_count++;
        sf_good = sf_good && !oof && lock && !bad;
      end

      for (int i = 0; i < 32; i++) e.data[255-8*i-:8] = pair[use_offset+i];
      e.oof  = oof;
      e.lof  = lof;
      e.lock = lock;
      prev   = cur;
      return e;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream builder
  // ---------------------------------------------------------------------------

  logic [7:0] stream[$];
  int frame_byte[MaxFrames];
  int plan_frames;
  int plan_lead;
  int plan_mfas_start;
  int plan_fas_flips[MaxFrames];
  bit plan_fas_kill[MaxFrames];
  bit plan_mfas_bad[MaxFrames];
  int plan_slip[MaxFrames];
  int plan_fake[MaxFrames];
  int plan_lead_fake;
  int plan_fake_at[$];
  real plan_ber;

  task automatic plan_clear(int frames, int lead, int mfas_start);
    plan_frames = frames;
    plan_lead = lead;
    plan_mfas_start = mfas_start;
    plan_lead_fake = -1;
    plan_fake_at.delete();
    plan_ber = 0.0;
    for (int f = 0; f < MaxFrames; f++) begin
      plan_fas_flips[f] = 0;
      plan_fas_kill[f] = 0;
      plan_mfas_bad[f] = 0;
      plan_slip[f] = 0;
      plan_fake[f] = -1;
    end
  endtask

  task automatic flip_bit(int byte_index, int bit_index);
    logic [7:0] value = stream[byte_index];
    value[bit_index]   = ~value[bit_index];
    stream[byte_index] = value;
  endtask

  task automatic put_fas(int at);
    for (int j = 0; j < 6; j++) stream[at+j] = Fas[47-8*j-:8];
  endtask

  // Slips add or remove one byte at the middle of the frame.
  task automatic build_stream();
    stream.delete();
    for (int i = 0; i < plan_lead; i++) stream.push_back(8'(rng_next()));
    if (plan_lead_fake >= 0) put_fas(plan_lead_fake);
    for (int f = 0; f < plan_frames; f++) begin
      int start = stream.size();
      frame_byte[f] = start;
      for (int i = 0; i < FrameBytes; i++) stream.push_back(8'(rng_next()));
      put_fas(start);
      stream[start+6] = 8'(plan_mfas_start + f);
      if (plan_mfas_bad[f]) stream[start+6] = stream[start+6] ^ 8'hA5;
      if (plan_fas_kill[f]) for (int j = 0; j < 6; j++) stream[start+j] = ~stream[start+j];
      for (int n = 0; n < plan_fas_flips[f]; n++) flip_bit(start + n % 6, n / 6 + 2 * (n % 3));
      if (plan_fake[f] >= 0) put_fas(start + plan_fake[f]);
      if (plan_slip[f] > 0) stream.insert(start + FrameBytes / 2, 8'h5A);
      if (plan_slip[f] < 0) stream.delete(start + FrameBytes / 2);
    end
    foreach (plan_fake_at[i]) put_fas(plan_fake_at[i]);
    if (plan_ber > 0.0) begin
      longint bits = longint'(stream.size() - plan_lead) * 8;
      longint at = 0;
      forever begin
        at += 1 + longint'($ln(rng_unit()) / $ln(1.0 - plan_ber));
        if (at >= bits) break;
        flip_bit(plan_lead + int'(at / 8), 7 - int'(at % 8));
      end
    end
    while (stream.size() % WordBytes != 0) stream.push_back(8'(rng_next()));
  endtask

  // word index at which the FAS of frame f is found
  function automatic int fas_word(int f);
    return frame_byte[f] / WordBytes + 1;
  endfunction

  function automatic int fas_word_at(int byte_index);
    return byte_index / WordBytes + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Receive driver and monitor
  // ---------------------------------------------------------------------------

  RxModel rx_model = new();
  rx_expect_t rx_queue[$];
  rx_expect_t rx_trace[];
  int rx_words;
  int errors = 0;
  int rx_compared = 0;
  bit [1:0] rx_valid_history = '0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("%0t ERROR %s", $time, what);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_history <= '0;
    end else begin
      check(aln_rx_valid == rx_valid_history[1], "aln_rx_valid is not line_rx_valid delayed by 2");
      rx_valid_history <= {rx_valid_history[0], line_rx_valid};
      if (aln_rx_valid) begin
        rx_expect_t e;
        e = '{default: 0};
        if (rx_queue.size() == 0) begin
          check(0, "output word with no input word");
        end else begin
          e = rx_queue.pop_front();
          rx_compared++;
          check(aln_rx_data == e.data, $sformatf("data word %0d", rx_compared));
          check(
              {aln_rx_sof, aln_rx_sfs, aln_rx_sf_end, aln_rx_sf_ok, aln_rx_slip, aln_rx_lom} ==
                {e.sof, e.sfs, e.sf_end, e.sf_ok, e.slip, e.lom},
              $sformatf(
              "marks word %0d: dut %b%b%b%b%b%b model %b%b%b%b%b%b",
              rx_compared,
              aln_rx_sof,
              aln_rx_sfs,
              aln_rx_sf_end,
              aln_rx_sf_ok,
              aln_rx_slip,
              aln_rx_lom,
              e.sof,
              e.sfs,
              e.sf_end,
              e.sf_ok,
              e.slip,
              e.lom
              ));
          check({aln_rx_oof, aln_rx_lof, aln_rx_mfas_lock} == {e.oof, e.lof, e.lock}, $sformatf(
                "levels word %0d: dut %b%b%b model %b%b%b",
                rx_compared,
                aln_rx_oof,
                aln_rx_lof,
                aln_rx_mfas_lock,
                e.oof,
                e.lof,
                e.lock
                ));
        end
      end else begin
        check(!(aln_rx_sof || aln_rx_sfs || aln_rx_sf_end || aln_rx_slip || aln_rx_lom),
              "mark without valid");
      end
    end
  end

  function automatic bit valid_at(valid_mode_e mode, int cycle);
    case (mode)
      VALID_ALWAYS:   return 1;
      VALID_9_OF_11:  return (cycle % 11) < 9;
      VALID_4_OF_5:   return (cycle % 5) < 4;
      VALID_2040_510: return (cycle % 2550) < 2040;
      default:        return rng_below(100) < 85;
    endcase
  endfunction

  // Feeds every stream word. A reset can be applied before word reset_word.
  task automatic run_rx(valid_mode_e mode, int lof_frames, int reset_word = -1);
    int cycle = 0;
    int k = 0;
    rx_words = stream.size() / WordBytes;
    rx_trace = new[rx_words];
    csr_lof_frames = 16'(lof_frames);
    while (k < rx_words) begin
      @(posedge clk);
      if (rst_n && line_rx_valid) begin
        rx_expect_t e = rx_model.step(line_rx_data, lof_frames);
        rx_trace[k-1] = e;
        rx_queue.push_back(e);
      end
      if (k == reset_word) begin
        #2 rst_n = 0;
        rx_queue.delete();
        rx_model.reset();
        line_rx_valid = 0;
        repeat (4) begin
          @(posedge clk);
          check(
              !aln_rx_valid && !aln_rx_sof && !aln_rx_sfs && !aln_rx_sf_end && !aln_rx_slip &&
                    !aln_rx_lom && !aln_rx_lof && !aln_rx_mfas_lock,
              "outputs in reset");
        end
        rst_n <= 1;
        reset_word = -1;
      end
      if (valid_at(mode, cycle)) begin
        logic [255:0] word;
        for (int i = 0; i < WordBytes; i++) word[255-8*i-:8] = stream[k*WordBytes+i];
        line_rx_valid <= 1;
        line_rx_data  <= word;
        k++;
      end else begin
        line_rx_valid <= 0;
        line_rx_data  <= {8{rng_next() [31:0]}};
      end
      cycle++;
    end
    @(posedge clk);
    if (rst_n && line_rx_valid) begin
      rx_expect_t e = rx_model.step(line_rx_data, lof_frames);
      rx_trace[k-1] = e;
      rx_queue.push_back(e);
    end
    line_rx_valid <= 0;
    repeat (4) @(posedge clk);
    check(rx_queue.size() == 0, "words left in flight");
  endtask

  task automatic reset_all();
    rst_n = 0;
    line_rx_valid = 0;
    sys_tx_valid = 0;
    sys_tx_sof = 0;
    rx_queue.delete();
    rx_model.reset();
    repeat (3) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Trace queries
  // ---------------------------------------------------------------------------

  function automatic int first_change_oof(int from, bit level);
    for (int k = from; k < rx_words; k++) if (rx_trace[k].oof == level) return k;
    return -1;
  endfunction

  function automatic int count_slips(int from, int to);
    int n = 0;
    for (int k = from; k < to && k < rx_words; k++) n += rx_trace[k].slip;
    return n;
  endfunction

  function automatic bit starts_with_fas(int k);
    return rx_trace[k].data[255:208] == Fas;
  endfunction

  // Counts aligned words from 'first' to 'last' that differ from the stream
  // bytes starting at 'at'.
  function automatic int data_mismatches(int first, int last, int at);
    int n = 0;
    for (int k = first; k <= last; k++) begin
      logic [255:0] word;
      for (int i = 0; i < WordBytes; i++) word[255-8*i-:8] = stream[at+WordBytes*(k-first)+i];
      n += (rx_trace[k].data != word);
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic test_offset(int offset);
    int e = errors;
    int w1, w2, w6;
    rng_state = SeedOffsets + longint'(offset);
    reset_all();
    plan_clear(8, 64 + offset, 254);
    build_stream();
    run_rx(valid_mode_e'(offset % 5), LofDefault);
    w1 = fas_word(1);
    w2 = fas_word(2);
    w6 = fas_word(6);
    check(frame_byte[1] % WordBytes == offset, "stream offset");
    check(rx_trace[w1-1].oof && !rx_trace[w1].oof, $sformatf("acquisition at word %0d", w1));
    check(first_change_oof(0, 0) == w1, "acquisition before the second FAS");
    check(starts_with_fas(w1) && rx_trace[w1].data[207:200] == 8'hFF, "first aligned word");
    check(data_mismatches(w1, rx_words - 2, frame_byte[1]) == 0, "realigned data");
    check(rx_trace[w2].sfs && rx_trace[w2].lock && rx_trace[w2].data[207:200] == 8'h00, "sfs");
    check(rx_trace[w6].sf_end && rx_trace[w6].sf_ok && starts_with_fas(w6), "sf_end");
    for (int f = 3; f < 6; f++) check(rx_trace[fas_word(f)].sof, "sof in superframe");
    check(!rx_trace[w1].sof, "sof outside superframe");
    finish_test($sformatf("fas_offset_%0d", offset), e);
  endtask

  task automatic test_oof();
    int e = errors;
    rng_state = SeedOof;
    reset_all();
    plan_clear(30, 200, 0);
    for (int f = 8; f < 12; f++) plan_fas_flips[f] = 6;
    for (int f = 15; f < 20; f++) plan_fas_flips[f] = 6 + f % 3;
    plan_fas_flips[13] = 5;
    build_stream();
    run_rx(VALID_9_OF_11, LofDefault);
    check(first_change_oof(fas_word(1), 1) == fas_word(19), "OOF at the fifth bad FAS");
    check(count_slips(0, rx_words) == 9, "slip count");
    check(rx_trace[fas_word(19)].lom && !rx_trace[fas_word(19)].lock, "lock dropped with OOF");
    check(first_change_oof(fas_word(19), 0) == fas_word(21), "reacquisition");
    check(rx_trace[fas_word(8)].sf_end && !rx_trace[fas_word(8)].sf_ok, "flush at bad FAS");
    check(rx_trace[fas_word(24)].sfs, "superframe after relock");
    check(rx_trace[fas_word(28)].sf_end && rx_trace[fas_word(28)].sf_ok, "decode after relock");
    finish_test("oof_after_5_bad_fas", e);
  endtask

  task automatic test_lof();
    int e = errors;
    int w_oof, w_acq;
    rng_state = SeedLof;
    reset_all();
    plan_clear(32, 96, 0);
    for (int f = 6; f < 21; f++) plan_fas_kill[f] = 1;
    build_stream();
    run_rx(VALID_4_OF_5, 3);
    w_oof = fas_word(10);
    w_acq = fas_word(22);
    check(first_change_oof(fas_word(1), 1) == w_oof, "OOF");
    check(!rx_trace[w_oof+1528].lof && rx_trace[w_oof+1529].lof, "LOF after 3 frames of OOF");
    check(first_change_oof(w_oof, 0) == w_acq, "reacquisition");
    check(rx_trace[w_acq+1528].lof && !rx_trace[w_acq+1529].lof, "LOF cleared after 3 frames");
    finish_test("lof", e);
  endtask

  task automatic test_mfas();
    int e = errors;
    int lom_count = 0;
    rng_state = SeedMfas;
    reset_all();
    plan_clear(28, 32 * 7 + 5, 8'h40);
    for (int f = 6; f < 10; f++) plan_mfas_bad[f] = 1;
    for (int f = 14; f < 19; f++) plan_mfas_bad[f] = 1;
    build_stream();
    run_rx(VALID_RANDOM, LofDefault);
    for (int k = 0; k < rx_words; k++) lom_count += rx_trace[k].lom;
    check(!rx_trace[fas_word(1)].lock && rx_trace[fas_word(2)].lock, "lock on second frame");
    check(rx_trace[fas_word(8)].sfs && rx_trace[fas_word(9)].lock, "flywheel over 4 misses");
    check(rx_trace[fas_word(12)].sf_end && rx_trace[fas_word(12)].sf_ok, "superframe with misses");
    check(lom_count == 1 && rx_trace[fas_word(18)].lom, "one LOM at the fifth miss");
    check(rx_trace[fas_word(17)].lock && !rx_trace[fas_word(18)].lock, "lock lost");
    check(!rx_trace[fas_word(19)].lock && rx_trace[fas_word(20)].lock, "relock");
    check(rx_trace[fas_word(20)].sf_end && !rx_trace[fas_word(20)].sf_ok, "flush on LOM");
    check(rx_trace[fas_word(20)].sfs, "superframe on relock");
    check(rx_trace[fas_word(24)].sf_end && rx_trace[fas_word(24)].sf_ok, "decode after relock");
    finish_test("mfas_lock_flywheel_loss", e);
  endtask

  // one-byte slip in frame 'frame' of the superframe that starts at frame 8
  task automatic test_slip(int frame);
    int e = errors;
    int f_slip = 8 + frame;
    int w_oof, w_acq, new_offset;
    rng_state = SeedSlip + longint'(frame);
    reset_all();
    plan_clear(28, 32 * 3 + 30, 0);
    plan_slip[f_slip] = (frame % 2 == 0) ? 1 : -1;
    build_stream();
    run_rx(VALID_9_OF_11, LofDefault);
    w_oof = fas_word(f_slip + 5);
    w_acq = fas_word(f_slip + 7);
    new_offset = frame_byte[f_slip+7] % WordBytes;
    check(rx_trace[fas_word(8)].sf_end && rx_trace[fas_word(8)].sf_ok, "superframe before slip");
    check(rx_trace[fas_word(12)].sf_end && !rx_trace[fas_word(12)].sf_ok,
          "flush of slipped superframe");
    check(rx_trace[fas_word(f_slip+1)].slip, "slip at the next FAS");
    check(count_slips(0, fas_word(f_slip + 1)) == 0, "slip before the slip");
    check(first_change_oof(fas_word(1), 1) == w_oof, "OOF after the slip");
    check(first_change_oof(w_oof, 0) == w_acq, "reacquisition");
    check(starts_with_fas(w_acq) && new_offset == (frame % 2 == 0 ? 31 : 29), "new offset");
    check(data_mismatches(w_acq, rx_words - 2, frame_byte[f_slip+7]) == 0, "realigned data");
    finish_test($sformatf("slip_frame_%0d", frame), e);
  endtask

  task automatic test_fake_in_frame();
    int e = errors;
    int ends = 0;
    rng_state = SeedFakeIf;
    reset_all();
    plan_clear(22, 32 * 2 + 9, 0);
    for (int f = 2; f < 22; f++)
      plan_fake[f] = 32 * (1 + rng_below(500)) + (f % 2 == 0 ? 0 : rng_below(32));
    build_stream();
    run_rx(VALID_ALWAYS, LofDefault);
    check(first_change_oof(fas_word(1), 1) == -1, "OOF in frame");
    check(count_slips(0, rx_words) == 0, "slip in frame");
    for (int k = 0; k < rx_words; k++) begin
      if (rx_trace[k].sf_end) begin
        ends++;
        check(rx_trace[k].sf_ok, "flush in frame");
      end
    end
    check(ends == 4, "superframe count");
    finish_test("fake_fas_in_frame", e);
  endtask

  // Single emulations are ignored. An emulation repeated one frame period
  // apart wins the search, and the FAS checks then move the aligner back.
  task automatic test_fake_out_of_frame();
    int e = errors;
    int fake = 100;
    int w_false, w_true;
    rng_state = SeedFakeOof;
    reset_all();
    plan_clear(8, 32 * 14 + 3, 0);
    plan_lead_fake = fake;
    plan_fake[1]   = 32 * 40 + 17;
    build_stream();
    run_rx(VALID_9_OF_11, LofDefault);
    check(first_change_oof(0, 0) == fas_word(1), "acquisition despite single emulations");
    check(starts_with_fas(fas_word(1)), "aligned to the true FAS");
    check(rx_trace[fas_word(4)].sfs, "superframe");

    reset_all();
    plan_clear(16, 32 * 14 + 3, 0);
    plan_lead_fake = fake;
    plan_fake[0]   = fake + FrameBytes - plan_lead;
    build_stream();
    run_rx(VALID_4_OF_5, LofDefault);
    w_false = fas_word_at(fake + FrameBytes);
    w_true  = first_change_oof(w_false + 5 * FrameWords, 0);
    check(first_change_oof(0, 0) == w_false, "acquisition on the repeated emulation");
    check(first_change_oof(w_false, 1) == w_false + 5 * FrameWords, "OOF after 5 checks");
    check(w_true > 0 && starts_with_fas(w_true), "acquisition on the true FAS");
    check(w_true == fas_word((w_false + 5 * FrameWords - fas_word(0)) / FrameWords + 2),
          "true FAS two frames after OOF");
    for (int k = 0; k < w_true; k++) check(!rx_trace[k].sfs, "superframe while falsely aligned");

    // two emulations confirmed in one word, the lower offset wins
    reset_all();
    plan_clear(10, 32 * 14 + 3, 0);
    plan_fake_at = '{32 * 5 + 20, 32 * 5 + 28, 32 * 5 + 20 + FrameBytes, 32 * 5 + 28 + FrameBytes};
    build_stream();
    run_rx(VALID_ALWAYS, LofDefault);
    w_false = fas_word_at(32 * 5 + 20 + FrameBytes);
    check(first_change_oof(0, 0) == w_false, "acquisition on two emulations");
    check(rx_trace[w_false].data[255:208] == Fas && rx_trace[w_false].data[191:144] == Fas,
          "lower offset chosen");
    finish_test("fake_fas_out_of_frame", e);
  endtask

  task automatic test_ber();
    int e = errors;
    int ends = 0;
    int w_acq;
    rng_state = SeedBer;
    reset_all();
    plan_clear(18, 32 * 5 + 21, 0);
    plan_ber = 1.0e-3;
    build_stream();
    run_rx(VALID_9_OF_11, LofDefault);
    w_acq = first_change_oof(0, 0);
    check(w_acq > 0 && w_acq <= fas_word(3), "acquisition");
    check(first_change_oof(w_acq, 1) == -1, "OOF at 1e-3");
    check(count_slips(0, rx_words) == 0, "slip at 1e-3");
    for (int k = 0; k < rx_words; k++) begin
      if (rx_trace[k].sf_end) begin
        ends++;
        check(rx_trace[k].sf_ok, "flush at 1e-3");
      end
    end
    check(ends >= 3, "superframe count");
    finish_test("ber_1e-3_no_flush", e);
  endtask

  task automatic test_sf_end_timing();
    int e = errors;
    int ends = 0;
    rng_state = SeedGaps;
    reset_all();
    plan_clear(22, 32 * 9 + 11, 2);
    build_stream();
    run_rx(VALID_2040_510, LofDefault);
    for (int k = 0; k < rx_words; k++) begin
      bit expect_end = (k == fas_word(
          6
      ) || k == fas_word(
          10
      ) || k == fas_word(
          14
      ) || k == fas_word(
          18
      ));
      check(rx_trace[k].sf_end == expect_end, $sformatf("sf_end at word %0d", k));
      ends += rx_trace[k].sf_end;
      if (rx_trace[k].sf_end) check(rx_trace[k].sfs, "sf_end with the next sfs");
    end
    check(ends == 4, "superframe count");
    finish_test("sf_end_timing", e);
  endtask

  task automatic test_reset_traffic();
    int e = errors;
    int w_reset;
    rng_state = SeedReset;
    reset_all();
    plan_clear(16, 32 * 4 + 7, 0);
    build_stream();
    w_reset = fas_word(6) + 100;
    run_rx(VALID_9_OF_11, LofDefault, w_reset);
    check(rx_trace[fas_word(7)].oof && !rx_trace[fas_word(8)].oof, "reacquisition after reset");
    check(rx_trace[fas_word(12)].sfs, "superframe after reset");
    finish_test("reset_in_traffic", e);
  endtask

  // ---------------------------------------------------------------------------
  // Transmit framer
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [255:0] data;
    bit sof;
    bit sfs;
    bit sof_err;
  } tx_expect_t;

  tx_expect_t tx_queue[$];
  int tx_sfs_seen;
  int tx_sof_err_seen;
  int tx_fas_seen;

  always @(posedge clk) begin
    if (rst_n && aln_tx_valid) begin
      if (tx_queue.size() == 0) begin
        check(0, "tx word with no input word");
      end else begin
        tx_expect_t t;
        t = tx_queue.pop_front();
        check(aln_tx_data == t.data, "tx data");
        check({aln_tx_sof, aln_tx_sfs, aln_tx_sof_err} == {t.sof, t.sfs, t.sof_err}, "tx marks");
        tx_sfs_seen += aln_tx_sfs;
        tx_sof_err_seen += aln_tx_sof_err;
        tx_fas_seen += (aln_tx_data[255:208] == Fas);
      end
    end
  end

  // Drives words of a frame sequence with sof on the given word indices.
  task automatic run_tx(int words, int first_sof, int bad_sof[$]);
    bit framed = 0;
    int pos = 0;
    int mfas = 0;
    int k = 0;
    while (k < words) begin
      @(posedge clk);
      if (rng_below(100) < 80) begin
        tx_expect_t t;
        logic [255:0] data = {8{rng_next() [31:0]}};
        bit sof = (k == first_sof) || (k > first_sof && (k - first_sof) % FrameWords == 0) ||
            (bad_sof.size() > 0 && bad_sof[0] == k);
        bit start;
        if (bad_sof.size() > 0 && bad_sof[0] == k) void'(bad_sof.pop_front());
        start = framed ? (pos == FrameWords - 1) : sof;
        t.sof_err = framed && sof && !start;
        if (start) begin
          mfas = framed ? (mfas + 1) % 256 : 0;
          pos = 0;
          framed = 1;
        end else if (framed) begin
          pos++;
        end
        t.data = start ? {Fas, 8'(mfas), data[199:0]} : data;
        t.sof  = start;
        t.sfs  = start && (mfas % 4 == 0);
        tx_queue.push_back(t);
        sys_tx_valid <= 1;
        sys_tx_data  <= data;
        sys_tx_sof   <= sof;
        k++;
      end else begin
        sys_tx_valid <= 0;
        sys_tx_sof   <= rng_below(2) == 0;
        sys_tx_data  <= '0;
      end
    end
    @(posedge clk);
    sys_tx_valid <= 0;
    sys_tx_sof   <= 0;
    repeat (3) @(posedge clk);
    check(tx_queue.size() == 0, "tx words left in flight");
  endtask

  task automatic test_tx_insertion();
    int e = errors;
    int none[$];
    rng_state = SeedTx;
    reset_all();
    tx_sfs_seen = 0;
    tx_fas_seen = 0;
    tx_sof_err_seen = 0;
    check(!aln_tx_framed, "framed before sof");
    run_tx(77 + 9 * FrameWords, 77, none);
    check(aln_tx_framed, "framed");
    check(tx_sfs_seen == 3 && tx_fas_seen == 9 && tx_sof_err_seen == 0, "tx frame counts");
    finish_test("tx_fas_mfas_insertion", e);
  endtask

  task automatic test_tx_misplaced();
    int e = errors;
    int bad[$] = '{40, 300, 77 + FrameWords + 1, 77 + 3 * FrameWords - 1};
    rng_state = SeedTx + 1;
    reset_all();
    tx_sof_err_seen = 0;
    tx_fas_seen = 0;
    run_tx(77 + 5 * FrameWords, 20, bad);
    check(tx_sof_err_seen == 4 && tx_fas_seen == 6, "misplaced sof flagged and ignored");
    finish_test("tx_misplaced_sof", e);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    rst_n = 0;
    line_rx_valid = 0;
    line_rx_data = '0;
    csr_lof_frames = 16'(LofDefault);
    sys_tx_valid = 0;
    sys_tx_data = '0;
    sys_tx_sof = 0;
    for (int o = 0; o < WordBytes; o++) test_offset(o);
    test_oof();
    test_lof();
    test_mfas();
    for (int f = 0; f < 4; f++) test_slip(f);
    test_fake_in_frame();
    test_fake_out_of_frame();
    test_ber();
    test_sf_end_timing();
    test_reset_traffic();
    test_tx_insertion();
    test_tx_misplaced();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "aligner tests failed");
    $finish;
  end

endmodule
