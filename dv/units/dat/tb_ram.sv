// =============================================================================
// tb_ram.sv : RAM wrapper and delay line tests
// =============================================================================

// =============================================================================
// Single-port case
// =============================================================================

module tb_ram_sp_case #(
    parameter int          DEPTH  = 64,
    parameter int          WIDTH  = 256,
    parameter int          ADDR_W = 6,
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int CYCLES = 3000;

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;
  logic [ WIDTH-1:0] ram_rdata;

  sx_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  int unsigned             rnd_state;
  logic        [WIDTH-1:0] ref_mem      [DEPTH];
  bit                      ref_written  [DEPTH];
  bit                      expect_valid;
  logic        [WIDTH-1:0] expect_word;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  initial begin
    int unsigned addr;
    logic [WIDTH+31:0] fill;
    done = 0;
    errors = 0;
    checks = 0;
    ram_en = 0;
    ram_we = 0;
    ram_addr = '0;
    ram_wdata = '0;
    rnd_state = SEED;
    expect_valid = 0;
    for (int i = 0; i < DEPTH; i++) ref_written[i] = 0;
    wait (start);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_valid) begin
        if (ram_rdata !== expect_word) begin
          if (errors < 5) $display("ERROR sp %0dx%0d: read data differs", DEPTH, WIDTH);
          errors++;
        end
        checks++;
      end
      expect_valid = 0;
      addr = rnd() % DEPTH;
      ram_addr = addr[ADDR_W-1:0];
      for (int w = 0; w < WIDTH; w += 32) fill[w+:32] = rnd();
      ram_wdata = fill[WIDTH-1:0];
      ram_en = (rnd() % 4) != 0;
      ram_we = (rnd() % 2) == 0 || (cycle < DEPTH / 2);
      if (ram_en && ram_we) begin
        ref_mem[addr] = ram_wdata;
        ref_written[addr] = 1;
      end else if (ram_en && ref_written[addr]) begin
        expect_valid = 1;
        expect_word  = ref_mem[addr];
      end
    end
    @(negedge clk);
    ram_en = 0;
    done   = 1;
  end

endmodule

// =============================================================================
// Two-port case
// =============================================================================

module tb_ram_2p_case #(
    parameter int          DEPTH  = 32,
    parameter int          WIDTH  = 32,
    parameter int          ADDR_W = 5,
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int CYCLES = 3000;

  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wr_data;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic [ WIDTH-1:0] ram_rd_data;

  sx_ram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .ram_rd_en  (ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data)
  );

  int unsigned             rnd_state;
  logic        [WIDTH-1:0] ref_mem      [DEPTH];
  bit                      ref_written  [DEPTH];
  bit                      expect_valid;
  logic        [WIDTH-1:0] expect_word;
  int unsigned             same_cycle;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  initial begin
    int unsigned wr_addr;
    logic [WIDTH+31:0] fill;
    int unsigned rd_addr;
    done = 0;
    errors = 0;
    checks = 0;
    same_cycle = 0;
    ram_wr_en = 0;
    ram_rd_en = 0;
    ram_wr_addr = '0;
    ram_rd_addr = '0;
    ram_wr_data = '0;
    rnd_state = SEED;
    expect_valid = 0;
    for (int i = 0; i < DEPTH; i++) ref_written[i] = 0;
    wait (start);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_valid) begin
        if (ram_rd_data !== expect_word) begin
          if (errors < 5) $display("ERROR 2p %0dx%0d: read data differs", DEPTH, WIDTH);
          errors++;
        end
        checks++;
      end
      expect_valid = 0;
      wr_addr = rnd() % DEPTH;
      rd_addr = (rnd() % 8 == 0) ? wr_addr : rnd() % DEPTH;
      ram_wr_addr = wr_addr[ADDR_W-1:0];
      ram_rd_addr = rd_addr[ADDR_W-1:0];
      for (int w = 0; w < WIDTH; w += 32) fill[w+:32] = rnd();
      ram_wr_data = fill[WIDTH-1:0];
      ram_wr_en   = (rnd() % 3) != 0;
      ram_rd_en   = (rnd() % 3) != 0;

      // A read of the word being written returns the old word
      if (ram_rd_en && ref_written[rd_addr]) begin
        expect_valid = 1;
        expect_word  = ref_mem[rd_addr];
        if (ram_wr_en && wr_addr == rd_addr) same_cycle++;
      end
      if (ram_wr_en) begin
        ref_mem[wr_addr] = ram_wr_data;
        ref_written[wr_addr] = 1;
      end
    end
    @(negedge clk);
    ram_wr_en = 0;
    ram_rd_en = 0;
    if (same_cycle == 0) begin
      $display("ERROR 2p %0dx%0d: no same-address read and write", DEPTH, WIDTH);
      errors++;
    end
    done = 1;
  end

endmodule

// =============================================================================
// Delay line case
// =============================================================================

module tb_dly_case #(
    parameter int          DELAY = 50,
    parameter int unsigned SEED  = 1
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int WIDTH = 3;
  localparam int CYCLES = 3000;

  logic             rst_n;
  logic [WIDTH-1:0] dly_in;
  logic [WIDTH-1:0] dly_out;
  logic [WIDTH-1:0] history [$];

  sx_dat_dly #(
      .WIDTH(WIDTH),
      .DELAY(DELAY)
  ) u_dly (
      .clk    (clk),
      .rst_n  (rst_n),
      .dly_in (dly_in),
      .dly_out(dly_out)
  );

  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  // The output after edge n must equal the input sampled at edge n - DELAY + 1,
  // and zero before that input existed. A reset in the middle restarts it.
  initial begin
    logic [WIDTH-1:0] expect_value;
    done = 0;
    errors = 0;
    checks = 0;
    rst_n = 0;
    dly_in = '0;
    rnd_state = SEED;
    wait (start);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == 0 || cycle == CYCLES / 2) begin
        rst_n = 0;
        history.delete();
        for (int i = 0; i < DELAY; i++) history.push_back('0);
      end else begin
        rst_n = 1;
      end
      if (rst_n) begin
        expect_value = history.pop_front();
        if (dly_out !== expect_value) begin
          if (errors < 5) $display("ERROR dly %0d: output differs at cycle %0d", DELAY, cycle);
          errors++;
        end
        checks++;
      end
      dly_in = rnd();
      if (rst_n) history.push_back(dly_in);
    end
    done = 1;
  end

endmodule

// =============================================================================
// Top
// =============================================================================

module tb_ram;

  localparam int CASES = 15;

  logic                    clk;
  logic                    start;
  logic        [CASES-1:0] done;
  int unsigned             errors[CASES];
  int unsigned             checks[CASES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_ram_sp_case #(16, 40, 4, 32'hA11C_0001) u_sp_flops (
      clk,
      start,
      done[0],
      errors[0],
      checks[0]
  );
  tb_ram_sp_case #(64, 256, 6, 32'hA11C_0002) u_sp_64x256 (
      clk,
      start,
      done[1],
      errors[1],
      checks[1]
  );
  tb_ram_sp_case #(256, 256, 8, 32'hA11C_0003) u_sp_256x256 (
      clk,
      start,
      done[2],
      errors[2],
      checks[2]
  );
  tb_ram_2p_case #(32, 32, 5, 32'hA11C_0004) u_2p_32x32 (
      clk,
      start,
      done[3],
      errors[3],
      checks[3]
  );
  tb_ram_2p_case #(298, 48, 9, 32'hA11C_0005) u_2p_298x48 (
      clk,
      start,
      done[4],
      errors[4],
      checks[4]
  );
  tb_ram_2p_case #(32, 200, 5, 32'hA11C_0006) u_2p_32x200 (
      clk,
      start,
      done[5],
      errors[5],
      checks[5]
  );
  tb_ram_2p_case #(64, 100, 6, 32'hA11C_0007) u_2p_64x100 (
      clk,
      start,
      done[6],
      errors[6],
      checks[6]
  );
  tb_ram_2p_case #(200, 70, 8, 32'hA11C_0008) u_2p_200x70 (
      clk,
      start,
      done[7],
      errors[7],
      checks[7]
  );
  tb_ram_2p_case #(10, 500, 4, 32'hA11C_0009) u_2p_10x500 (
      clk,
      start,
      done[8],
      errors[8],
      checks[8]
  );
  tb_dly_case #(49, 32'hA11C_000A) u_dly_49 (
      clk,
      start,
      done[9],
      errors[9],
      checks[9]
  );
  tb_dly_case #(50, 32'hA11C_000B) u_dly_50 (
      clk,
      start,
      done[10],
      errors[10],
      checks[10]
  );
  tb_dly_case #(700, 32'hA11C_000C) u_dly_700 (
      clk,
      start,
      done[11],
      errors[11],
      checks[11]
  );

  // Both sides of the flop limit of sx_ram_2p
  tb_ram_2p_case #(32, 16, 5, 32'hA11C_000D) u_2p_32x16 (
      clk,
      start,
      done[12],
      errors[12],
      checks[12]
  );
  tb_ram_2p_case #(32, 17, 5, 32'hA11C_000E) u_2p_32x17 (
      clk,
      start,
      done[13],
      errors[13],
      checks[13]
  );
  tb_ram_2p_case #(31, 64, 5, 32'hA11C_000F) u_2p_31x64 (
      clk,
      start,
      done[14],
      errors[14],
      checks[14]
  );

  initial begin
    int unsigned passed;
    int unsigned failed;
    string names[CASES] = '{
        "sp_16x40_flops",
        "sp_64x256",
        "sp_256x256",
        "2p_32x32",
        "2p_298x48",
        "2p_32x200",
        "2p_64x100",
        "2p_200x70",
        "2p_10x500",
        "dly_49",
        "dly_50",
        "dly_700",
        "2p_32x16_flops",
        "2p_32x17",
        "2p_31x64_flops"
    };
    start = 0;
    repeat (2) @(negedge clk);
    start = 1;
    wait (&done);
    passed = 0;
    failed = 0;
    for (int i = 0; i < CASES; i++) begin
      if (errors[i] == 0 && checks[i] > 500) begin
        passed++;
        $display("PASS %s (%0d reads checked)", names[i], checks[i]);
      end else begin
        failed++;
        $display("FAIL %s (%0d reads checked, %0d errors)", names[i], checks[i], errors[i]);
      end
    end
    if (sx_dat_chk_pkg::failures != 0) begin
      failed++;
      $display("FAIL bound assertions (%0d failures)", sx_dat_chk_pkg::failures);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "RAM wrapper tests failed");
    $finish;
  end

endmodule
