// =============================================================================
// sx_bdc_tb.sv : unit testbench of the BCH word decoder
// =============================================================================

module sx_bdc_tb;

  import sx_model_pkg::*;

  `include "sx_geom.vh"
  `include "sx_field.vh"
  `include "sx_params.vh"

  parameter int TAG_W = 12;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int SLOTS = 3;
  localparam int POS_W = SX_COL_W;
  localparam int HIST_DEPTH = 64;
  localparam int RESET_CYCLES = 5;

  localparam longint SEED_STIMULUS = 64'h5358_4244_4300_0001;
  localparam longint SEED_GAPS = 64'h5358_4244_4300_0002;

  localparam int DOUBLE_WORDS = 1000;
  localparam int TRIPLE_WORDS = 1000;
  localparam int HEAVY_WORDS = 500;
  localparam int SHORT_WORDS = 200;
  localparam int RESIDUE_WORDS = 300;
  localparam int RANDOM_WORDS = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic bdc_in_valid;
  logic bdc_in_code;
  logic [SX_SYN_W-1:0] bdc_in_syn;
  logic [TAG_W-1:0] bdc_in_tag;

  logic bdc_out_valid;
  logic [TAG_W-1:0] bdc_out_tag;
  logic bdc_out_code;
  logic bdc_out_fail;
  logic [1:0] bdc_out_cnt;
  logic [SLOTS*POS_W-1:0] bdc_out_pos;
  logic [SLOTS*SX_SYN_W-1:0] bdc_out_own;
  logic [SLOTS*SX_SYN_W-1:0] bdc_out_cross;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  sx_bdc #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .bdc_in_valid(bdc_in_valid),
      .bdc_in_code(bdc_in_code),
      .bdc_in_syn(bdc_in_syn),
      .bdc_in_tag(bdc_in_tag),
      .bdc_out_valid(bdc_out_valid),
      .bdc_out_tag(bdc_out_tag),
      .bdc_out_code(bdc_out_code),
      .bdc_out_fail(bdc_out_fail),
      .bdc_out_cnt(bdc_out_cnt),
      .bdc_out_pos(bdc_out_pos),
      .bdc_out_own(bdc_out_own),
      .bdc_out_cross(bdc_out_cross)
  );

  // ---------------------------------------------------------------------------
  // Stimulus words
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic code;
    logic [SX_SYN_W-1:0] syn;
    int group;
  } stim_t;

  typedef enum int {
    GROUP_SINGLE,
    GROUP_DOUBLE,
    GROUP_TRIPLE,
    GROUP_HEAVY,
    GROUP_SHORT,
    GROUP_RESIDUE,
    GROUP_ZERO,
    GROUP_RANDOM,
    GROUP_COUNT
  } group_t;

  stim_t stim_q[$];
  bit [255:0] pool;
  int pool_left;

  function automatic int unsigned draw();
    int sof;
    if (pool_left == 0) begin
      sx_m_src_word(pool, sof);
      pool_left = 8;
    end
    pool_left--;
    return pool[32*pool_left+:32];
  endfunction

  function automatic int draw_below(int limit);
    return int'(draw() % limit);
  endfunction

  // Distinct columns 0 to 1019, then the syndrome word of that pattern
  function automatic logic [31:0] pattern_syn(bit code, int weight);
    int columns[$];
    bit seen[SX_COLS];
    logic [31:0] syn;
    syn = '0;
    while (columns.size() < weight) begin
      int column;
      column = draw_below(SX_CODE_LEN);
      if (!seen[column]) columns.push_back(column);
      seen[column] = 1'b1;
    end
    foreach (columns[k]) syn ^= sx_m_contrib(int'(code), columns[k]);
    return syn;
  endfunction

  // Contribution of position j, also for shortened positions 1020 to 1022
  function automatic logic [31:0] position_syn(bit code, int position);
    return sx_m_contrib(int'(code), code ? SX_CODE_LEN - 1 - position : position);
  endfunction

  function automatic void add(bit code, logic [31:0] syn, group_t group);
    stim_t item;
    item.code  = code;
    item.syn   = syn;
    item.group = group;
    stim_q.push_back(item);
  endfunction

  task automatic build_stimulus();
    for (int code = 0; code < 2; code++) begin
      bit c;
      c = code[0];

      // Single errors
      for (int column = 0; column < SX_CODE_LEN; column++) begin
        add(c, sx_m_contrib(code, column), GROUP_SINGLE);
      end

      // Double and triple errors
      for (int n = 0; n < DOUBLE_WORDS; n++) add(c, pattern_syn(c, 2), GROUP_DOUBLE);
      for (int n = 0; n < TRIPLE_WORDS; n++) add(c, pattern_syn(c, 3), GROUP_TRIPLE);

      // Four to eight errors
      for (int n = 0; n < HEAVY_WORDS; n++) add(c, pattern_syn(c, 4 + draw_below(5)), GROUP_HEAVY);

      // Locator roots in the shortened positions
      for (int n = 0; n < SHORT_WORDS; n++) begin
        logic [31:0] syn;
        int degree;
        int first;
        int second;
        degree = 1 + n % 3;
        syn = position_syn(c, SX_POS_SHORT_LO + draw_below(3));
        first = draw_below(SX_CODE_LEN);
        do second = draw_below(SX_CODE_LEN); while (second == first);
        if (degree > 1) syn ^= position_syn(c, first);
        if (degree > 2) syn ^= position_syn(c, second);
        if (n % 2 == 1) syn[SX_RES_LSB+:2] = 2'(draw_below(4));
        add(c, syn, GROUP_SHORT);
      end

      // Residue mismatch on correctable patterns
      for (int n = 0; n < RESIDUE_WORDS; n++) begin
        logic [31:0] syn;
        syn = pattern_syn(c, 1 + n % 3);
        syn[SX_RES_LSB+:2] ^= 2'(1 + draw_below(3));
        add(c, syn, GROUP_RESIDUE);
      end

      // Zero syndrome with and without residue
      for (int residue = 0; residue < 4; residue++) begin
        add(c, {2'(residue), {(SX_SYN_W - 2) {1'b0}}}, GROUP_ZERO);
      end

      // Random words
      for (int n = 0; n < RANDOM_WORDS; n++) add(c, draw(), GROUP_RANDOM);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  logic hist_valid[HIST_DEPTH];
  logic hist_code[HIST_DEPTH];
  logic [SX_SYN_W-1:0] hist_syn[HIST_DEPTH];
  logic [TAG_W-1:0] hist_tag[HIST_DEPTH];
  int hist_group[HIST_DEPTH];
  int stim_group;

  int cycle;
  int issued;
  int checked;
  int passed;
  int failed;
  int group_passed[GROUP_COUNT];
  int group_failed[GROUP_COUNT];
  int group_fails[GROUP_COUNT];
  int error_reports;

  function automatic void report(string message);
    if (error_reports < 20) $display("FAIL cycle %0d: %s", cycle, message);
    error_reports++;
  endfunction

  function automatic bit check_word(int slot);
    int fail;
    int pos[SLOTS];
    int count;
    bit ok;
    logic code;
    code = hist_code[slot];
    count = sx_m_decode_word(int'(code), int'(hist_syn[slot]), fail, pos[0], pos[1], pos[2]);
    ok = 1'b1;
    if (bdc_out_tag !== hist_tag[slot]) ok = 1'b0;
    if (bdc_out_code !== code) ok = 1'b0;
    if (bdc_out_fail !== fail[0]) ok = 1'b0;
    if (bdc_out_cnt !== 2'(count)) ok = 1'b0;
    for (int k = 0; k < count; k++) begin
      if (bdc_out_pos[k*POS_W+:POS_W] !== POS_W'(pos[k])) ok = 1'b0;
      if (bdc_out_own[k*SX_SYN_W+:SX_SYN_W] !== sx_m_contrib(int'(code), pos[k])) ok = 1'b0;
      if (bdc_out_cross[k*SX_SYN_W+:SX_SYN_W] !== sx_m_contrib(int'(!code), pos[k])) ok = 1'b0;
    end
    if (!ok)
      report($sformatf(
             "code %0d syn %08h tag %0h: got fail %b cnt %0d pos %h, model fail %0d cnt %0d pos %0d %0d %0d",
             code,
             hist_syn[slot],
             hist_tag[slot],
             bdc_out_fail,
             bdc_out_cnt,
             bdc_out_pos,
             fail,
             count,
             pos[0],
             pos[1],
             pos[2]
             ));
    if (fail != 0) group_fails[hist_group[slot]]++;
    return ok;
  endfunction

  always @(posedge clk) begin
    int slot;
    int past;
    slot = cycle % HIST_DEPTH;
    past = (cycle - SX_BDC_LAT + HIST_DEPTH) % HIST_DEPTH;

    // Outputs sampled at this edge
    if (!rst_n) begin
      if (cycle > 0 && bdc_out_valid !== 1'b0) begin
        report("bdc_out_valid high in reset");
        failed++;
      end
    end else if (cycle >= SX_BDC_LAT && hist_valid[past]) begin
      if (bdc_out_valid !== 1'b1) begin
        report($sformatf("missing result for tag %0h", hist_tag[past]));
        failed++;
        group_failed[hist_group[past]]++;
      end else if (check_word(past)) begin
        passed++;
        group_passed[hist_group[past]]++;
      end else begin
        failed++;
        group_failed[hist_group[past]]++;
      end
      checked++;
    end else if (bdc_out_valid !== 1'b0) begin
      report("bdc_out_valid without an input word");
      failed++;
    end

    // Inputs sampled at this edge
    hist_valid[slot] <= rst_n && bdc_in_valid === 1'b1;
    hist_code[slot] <= bdc_in_code;
    hist_syn[slot] <= bdc_in_syn;
    hist_tag[slot] <= bdc_in_tag;
    hist_group[slot] <= stim_group;
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    bdc_in_valid <= 1'b0;
    bdc_in_code  <= 1'(draw_below(2));
    bdc_in_syn   <= draw();
    bdc_in_tag   <= TAG_W'(draw());
  endtask

  task automatic drive_word(stim_t item);
    bdc_in_valid <= 1'b1;
    bdc_in_code  <= item.code;
    bdc_in_syn   <= item.syn;
    bdc_in_tag   <= TAG_W'(issued);
    stim_group   <= item.group;
    issued++;
  endtask

  task automatic run_pass(bit gapped);
    foreach (stim_q[n]) begin
      @(posedge clk);
      drive_word(stim_q[n]);
      if (gapped) begin
        int idle;
        idle = draw_below(8) == 0 ? 1 + draw_below(3) : 0;
        if (draw_below(200) == 0) idle = SX_BDC_LAT + draw_below(2 * SX_BDC_LAT);
        repeat (idle) begin
          @(posedge clk);
          drive_idle();
        end
      end
    end
    @(posedge clk);
    drive_idle();
  endtask

  initial begin
    string names[GROUP_COUNT];
    names = '{
        "single",
        "double",
        "triple",
        "4 to 8 errors",
        "shortened roots",
        "residue mismatch",
        "zero syndrome",
        "random words"
    };

    sx_m_init(4);
    sx_m_src_seed(SEED_STIMULUS);
    pool_left = 0;
    build_stimulus();

    // Reset with random inputs
    cycle = 0;
    issued = 0;
    checked = 0;
    passed = 0;
    failed = 0;
    error_reports = 0;
    for (int g = 0; g < GROUP_COUNT; g++) begin
      group_passed[g] = 0;
      group_failed[g] = 0;
      group_fails[g]  = 0;
    end
    rst_n = 1'b0;
    bdc_in_valid = 1'b0;
    bdc_in_code = 1'b0;
    bdc_in_syn = '0;
    bdc_in_tag = '0;
    stim_group = 0;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      bdc_in_valid <= 1'(draw_below(2));
      bdc_in_syn   <= draw();
    end
    @(posedge clk);
    rst_n <= 1'b1;
    drive_idle();
    repeat (2) @(posedge clk);

    // Back to back, then gapped
    run_pass(1'b0);
    sx_m_src_seed(SEED_GAPS);
    pool_left = 0;
    repeat (SX_BDC_LAT + 4) @(posedge clk);
    run_pass(1'b1);
    repeat (SX_BDC_LAT + 4) begin
      @(posedge clk);
      drive_idle();
    end

    // Summary
    for (int g = 0; g < GROUP_COUNT; g++) begin
      $display("%s: %0d passed, %0d failed, %0d decoder fails", names[g], group_passed[g],
               group_failed[g], group_fails[g]);
    end
    if (checked != issued) begin
      $display("FAIL %0d words issued, %0d results checked", issued, checked);
      failed++;
    end
    if (error_reports > 0) $display("%0d mismatches reported", error_reports);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
