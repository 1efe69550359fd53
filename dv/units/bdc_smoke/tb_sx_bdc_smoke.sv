// =============================================================================
// tb_sx_bdc_smoke.sv : sx_bdc smoke testbench
// =============================================================================

module tb_sx_bdc_smoke;

  `include "sx_geom.vh"
  `include "sx_params.vh"

  import "DPI-C" function void sx_tb_exit(input int code);

  // verilog_format: off
  localparam        TAG_W        = 16;
  localparam        MAX_VECTORS  = 65536;
  localparam        MAX_EDGES    = 2 * MAX_VECTORS;
  localparam        RESET_EDGES  = 6;
  localparam        REPORT_LIMIT = 10;
  localparam [15:0] GAP_SEED     = 16'hace1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------

  logic [ 3:0] vec_category[MAX_VECTORS];
  logic        vec_code    [MAX_VECTORS];
  logic [31:0] vec_syn     [MAX_VECTORS];
  logic        vec_fail    [MAX_VECTORS];
  logic [ 1:0] vec_cnt     [MAX_VECTORS];
  logic [29:0] vec_pos     [MAX_VECTORS];
  logic [95:0] vec_own     [MAX_VECTORS];
  logic [95:0] vec_cross   [MAX_VECTORS];
  int          vec_total;

  initial begin
    string path;
    int    fd;
    int    fields;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("no +vectors= file given");
      $display("0 passed, 1 failed");
      sx_tb_exit(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("cannot open %s", path);
      $display("0 passed, 1 failed");
      sx_tb_exit(1);
    end
    vec_total = 0;
    while (!$feof(
        fd
    ) && vec_total < MAX_VECTORS) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h\n",
          vec_category[vec_total],
          vec_code[vec_total],
          vec_syn[vec_total],
          vec_fail[vec_total],
          vec_cnt[vec_total],
          vec_pos[vec_total],
          vec_own[vec_total],
          vec_cross[vec_total]
      );
      if (fields == 8) begin
        vec_total++;
      end else if (fields > 0) begin
        $display("unparsed line after vector %0d in %s", vec_total, path);
        $display("0 passed, 1 failed");
        sx_tb_exit(1);
      end
    end
    $fclose(fd);
    if (vec_total == 0) begin
      $display("no vectors in %s", path);
      $display("0 passed, 1 failed");
      sx_tb_exit(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic             clk;
  logic             rst_n;
  logic             bdc_in_valid;
  logic             bdc_in_code;
  logic [     31:0] bdc_in_syn;
  logic [TAG_W-1:0] bdc_in_tag;
  logic             bdc_out_valid;
  logic [TAG_W-1:0] bdc_out_tag;
  logic             bdc_out_code;
  logic             bdc_out_fail;
  logic [      1:0] bdc_out_cnt;
  logic [     29:0] bdc_out_pos;
  logic [     95:0] bdc_out_own;
  logic [     95:0] bdc_out_cross;

  sx_bdc #(
      .TAG_W(TAG_W)
  ) u_sx_bdc (
      .clk          (clk),
      .rst_n        (rst_n),
      .bdc_in_valid (bdc_in_valid),
      .bdc_in_code  (bdc_in_code),
      .bdc_in_syn   (bdc_in_syn),
      .bdc_in_tag   (bdc_in_tag),
      .bdc_out_valid(bdc_out_valid),
      .bdc_out_tag  (bdc_out_tag),
      .bdc_out_code (bdc_out_code),
      .bdc_out_fail (bdc_out_fail),
      .bdc_out_cnt  (bdc_out_cnt),
      .bdc_out_pos  (bdc_out_pos),
      .bdc_out_own  (bdc_out_own),
      .bdc_out_cross(bdc_out_cross)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus and scoreboard
  // ---------------------------------------------------------------------------

  // Vector sampled at each edge, or -1 when in_valid was low or reset held
  int          sampled     [MAX_EDGES];
  int          edge_count;
  int          next_vector;
  int          passed;
  int          failed;
  int          spurious;
  int          reported;
  int          drained;
  int          expected;
  logic [15:0] gap_lfsr;

  task automatic report(input string what, input int index);
    if (reported < REPORT_LIMIT) begin
      $display("edge %0d vector %0d (category %0d, code %0d, syn %08h): %s", edge_count, index,
               (index >= 0) ? vec_category[index] : 4'd0, (index >= 0) ? vec_code[index] : 1'b0,
               (index >= 0) ? vec_syn[index] : 32'd0, what);
      if (index >= 0) begin
        $display("  got  fail %0d cnt %0d pos %08h own %024h cross %024h", bdc_out_fail,
                 bdc_out_cnt, bdc_out_pos, bdc_out_own, bdc_out_cross);
        $display("  want fail %0d cnt %0d pos %08h own %024h cross %024h", vec_fail[index],
                 vec_cnt[index], vec_pos[index], vec_own[index], vec_cross[index]);
      end
    end
    reported++;
  endtask

  initial begin
    rst_n        = 1'b0;
    bdc_in_valid = 1'b0;
    bdc_in_code  = 1'b0;
    bdc_in_syn   = '0;
    bdc_in_tag   = '0;
    edge_count   = 0;
    next_vector  = 0;
    passed       = 0;
    failed       = 0;
    spurious     = 0;
    reported     = 0;
    drained      = 0;
    gap_lfsr     = GAP_SEED;
    for (int i = 0; i < MAX_EDGES; i++) begin
      sampled[i] = -1;
    end
  end

  always @(posedge clk) begin
    edge_count++;

    // Result check for the word sampled SX_BDC_LAT edges ago
    expected = (edge_count > SX_BDC_LAT) ? sampled[edge_count-SX_BDC_LAT] : -1;
    if (expected < 0 && bdc_out_valid !== 1'b0) begin
      spurious++;
      report("out_valid without a word", -1);
    end else if (expected >= 0 && bdc_out_valid !== 1'b1) begin
      failed++;
      report("out_valid missing", expected);
    end else if (expected >= 0) begin
      if (bdc_out_tag === expected[TAG_W-1:0] && bdc_out_code === vec_code[expected] &&
          bdc_out_fail === vec_fail[expected] && bdc_out_cnt === vec_cnt[expected] &&
          bdc_out_pos === vec_pos[expected] && bdc_out_own === vec_own[expected] &&
          bdc_out_cross === vec_cross[expected]) begin
        passed++;
      end else begin
        failed++;
        report("result mismatch", expected);
      end
    end

    // Reset held for the first edges, with junk words that must not appear
    if (edge_count == RESET_EDGES) begin
      rst_n <= 1'b1;
    end

    // Next word, sampled at the following edge
    gap_lfsr <= {gap_lfsr[14:0], gap_lfsr[15] ^ gap_lfsr[13] ^ gap_lfsr[12] ^ gap_lfsr[10]};
    if (edge_count < RESET_EDGES) begin
      bdc_in_valid <= 1'b1;
      bdc_in_code  <= gap_lfsr[0];
      bdc_in_syn   <= {gap_lfsr, gap_lfsr};
      bdc_in_tag   <= gap_lfsr;
    end else if (next_vector < vec_total && gap_lfsr[2:0] != 3'd0) begin
      bdc_in_valid <= 1'b1;
      bdc_in_code  <= vec_code[next_vector];
      bdc_in_syn   <= vec_syn[next_vector];
      bdc_in_tag   <= next_vector[TAG_W-1:0];
      sampled[edge_count+1] = next_vector;
      next_vector++;
    end else begin
      bdc_in_valid <= 1'b0;
      bdc_in_code  <= gap_lfsr[0];
      bdc_in_syn   <= {gap_lfsr, gap_lfsr};
      bdc_in_tag   <= gap_lfsr;
    end

    // Drain and finish
    if (next_vector == vec_total && vec_total > 0) begin
      drained++;
    end
    if (drained == SX_BDC_LAT + 4 || edge_count == MAX_EDGES - 1) begin
      if (passed + failed < vec_total) begin
        $display("%0d vectors never came out", vec_total - passed - failed);
        failed = vec_total - passed;
      end
      if (u_sx_bdc.u_sx_bdc_chk.chk_errors != 0) begin
        $display("%0d checker assertions failed", u_sx_bdc.u_sx_bdc_chk.chk_errors);
        failed += u_sx_bdc.u_sx_bdc_chk.chk_errors;
      end
      if (spurious != 0) begin
        $display("%0d results without a word", spurious);
        failed += spurious;
      end
      $display("%0d passed, %0d failed", passed, failed);
      sx_tb_exit((failed == 0) ? 0 : 1);
    end
  end

endmodule
