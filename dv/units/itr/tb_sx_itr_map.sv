// =============================================================================
// tb_sx_itr_map.sv : exhaustive check of the correction map
// =============================================================================

module tb_sx_itr_map #(
    parameter ROWS = 512
);

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        map_in_valid;
  logic        map_in_code;
  logic [ 8:0] map_in_row;
  logic [ 9:0] map_in_col;
  logic [31:0] map_in_delta;
  wire         map_out_valid;
  wire         map_out_code;
  wire  [ 8:0] map_out_cross_row;
  wire  [31:0] map_out_delta;
  wire  [10:0] map_out_word;
  wire  [ 7:0] map_out_bit;
  wire  [ 4:0] map_out_queue;

  sx_itr_map #(
      .ROWS(ROWS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .map_in_valid     (map_in_valid),
      .map_in_code      (map_in_code),
      .map_in_row       (map_in_row),
      .map_in_col       (map_in_col),
      .map_in_delta     (map_in_delta),
      .map_out_valid    (map_out_valid),
      .map_out_code     (map_out_code),
      .map_out_cross_row(map_out_cross_row),
      .map_out_delta    (map_out_delta),
      .map_out_word     (map_out_word),
      .map_out_bit      (map_out_bit),
      .map_out_queue    (map_out_queue)
  );

  // ===========================================================================
  // Expected values from the code definition, with plain division
  // ===========================================================================

  // With fewer rows, the sub-blocks wrap modulo ROWS / 32 and bit k of a field
  // in transmission order is row k mod ROWS of column k / ROWS
  localparam SBLKS = ROWS / 32;

  function automatic int mod(int a, int m);
    return ((a % m) + m) % m;
  endfunction

  function automatic int slope_row(int i, int j);
    return 32 * mod(i / 32 - j / 64, SBLKS) + mod(i - j - 1, 32);
  endfunction

  function automatic int hor_row(int r, int j);
    return 32 * mod(r / 32 + j / 64, SBLKS) + mod(r % 32 + j + 1, 32);
  endfunction

  typedef struct {
    int cross_row;
    int word;
    int bitpos;
  } expect_t;

  function automatic expect_t expected(int code, int row, int col);
    expect_t e;
    int i, k, n, r, f, h;
    i = (code == 0) ? row : hor_row(row, col);
    e.cross_row = (code == 0) ? slope_row(i, col) : i;
    if (col >= 64) begin
      k = ROWS * (1019 - col) + i;
      n = k / 128;
      r = n / 239;
      h = 255 * r + (n - 239 * r);
    end else begin
      k = ROWS * (63 - col) + i;
      r = k / 128 / 16;
      f = k / 128 % 16;
      h = 255 * r + 239 + f;
    end
    e.word   = h / 2;
    e.bitpos = 255 - 128 * (h % 2) - (k % 128);
    return e;
  endfunction

  // ===========================================================================
  // Sweep
  // ===========================================================================

  localparam TOTAL = 2 * ROWS * 1020;

  int passed = 0;
  int failed = 0;
  expect_t pending[$];

  initial begin
    map_in_valid = 1'b0;
    map_in_code  = 1'b0;
    map_in_row   = 9'd0;
    map_in_col   = 10'd0;
    map_in_delta = 32'd0;
    #3 rst_n = 1'b1;
  end

  always #1 clk = ~clk;

  int index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (index < TOTAL) begin
        int code, row, col;
        code = index / (ROWS * 1020);
        row  = (index / 1020) % ROWS;
        col  = index % 1020;
        map_in_valid <= 1'b1;
        map_in_code  <= code[0];
        map_in_row   <= row[8:0];
        map_in_col   <= col[9:0];
        map_in_delta <= index;
        pending.push_back(expected(code, row, col));
        index <= index + 1;
      end else begin
        map_in_valid <= 1'b0;
      end
      if (map_out_valid) begin
        expect_t e;
        e = pending.pop_front();
        if (map_out_cross_row == e.cross_row && map_out_word == e.word &&
            map_out_bit == e.bitpos &&
            map_out_queue == 2 * (e.word >> 7) + (e.word & 1)) begin
          passed++;
        end else begin
          if (failed < 10) begin
            $display("FAIL delta %0d: cross %0d/%0d word %0d/%0d bit %0d/%0d", map_out_delta,
                     map_out_cross_row, e.cross_row, map_out_word, e.word, map_out_bit, e.bitpos);
          end
          failed++;
        end
      end
      if (index == TOTAL && pending.size() == 0) begin
        $display("map: %0d mappings checked", passed + failed);
        $display("%0d passed, %0d failed", failed == 0 ? 1 : 0, failed == 0 ? 0 : 1);
        if (failed != 0) $fatal(1, "map mismatches");
        $finish;
      end
    end
  end

endmodule
