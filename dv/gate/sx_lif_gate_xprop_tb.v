// =============================================================================
// sx_lif_gate_xprop_tb.v : sx_lif_top leaves every reset known, from X
// =============================================================================

`timescale 1ns / 1ps

module sx_lif_gate_xprop_tb;

  localparam LANES = 4;
  localparam LANE_W = 64;
  localparam WORD_W = 256;

  localparam real CORE_HALF = 0.9375;
  localparam real LANE_HALF = 1.1445;
  localparam real SAMPLE_LEAD = 0.1;

  localparam RESET_EDGES = 4;
  localparam SYNC_EDGES = 2;
  localparam SETTLE_EDGES = 12;
  localparam RUN_EDGES = 40;

  // Registers
  localparam ADDR_ID = 12'h000;
  localparam ADDR_CTRL = 12'h004;
  localparam ADDR_UNMAPPED = 12'h018;

  localparam [31:0] ID_VALUE = 32'h5358_4C49;
  localparam [31:0] CTRL_RESET = 32'h0000_0003;

  // Phases, for the messages
  localparam PHASE_FROM_X = 0;
  localparam PHASE_LANE_RELEASE = 1;
  localparam PHASE_LANE_PULSE = 2;
  localparam PHASE_TX_PULSE = 3;
  localparam PHASE_CORE_PULSE = 4;

  reg                       clk;
  reg                       rst_n;
  reg  [         LANES-1:0] rx_lane_clk;
  reg  [         LANES-1:0] rx_lane_rst_n;
  reg  [  LANES*LANE_W-1:0] rx_lane_data;
  reg  [        WORD_W-1:0] tx_data;
  reg                       tx_valid;
  reg                       tx_lane_clk;
  reg                       tx_lane_rst_n;
  reg                       psel;
  reg                       penable;
  reg                       pwrite;
  reg  [              11:0] paddr;
  reg  [              31:0] pwdata;

  wire [        WORD_W-1:0] rx_data;
  wire                      rx_valid;
  wire                      rx_sof;
  wire                      tx_req;
  wire [        WORD_W-1:0] tx_lane_data;
  wire [              31:0] prdata;
  wire                      pready;
  wire                      pslverr;

  integer                   edge_count;
  integer                   errors;
  integer                   checks;
  integer                   phase;
  integer                   lane;
  reg                       core_in_reset;
  reg                       tx_in_reset;
  reg                       apb_completing;
  reg  [              31:0] tx_word_count;

  sx_lif_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_lane_clk  (rx_lane_clk),
      .rx_lane_rst_n(rx_lane_rst_n),
      .rx_lane_data (rx_lane_data),
      .rx_data      (rx_data),
      .rx_valid     (rx_valid),
      .rx_sof       (rx_sof),
      .tx_data      (tx_data),
      .tx_valid     (tx_valid),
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

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  // The lane clocks start at different phases, so that no lane edge lines up
  // with a core edge or with another lane.
  initial clk = 1'b0;
  always #(CORE_HALF) clk = ~clk;

  genvar clock_lane;
  generate
    for (clock_lane = 0; clock_lane < LANES; clock_lane = clock_lane + 1) begin : g_lane_clock
      initial begin
        rx_lane_clk[clock_lane] = 1'b0;
        #(0.31 * (clock_lane + 1));
        forever #(LANE_HALF) rx_lane_clk[clock_lane] = ~rx_lane_clk[clock_lane];
      end

      // Known words that change on every lane edge
      always @(posedge rx_lane_clk[clock_lane]) begin
        rx_lane_data[clock_lane*LANE_W+:LANE_W] <= rx_lane_data[clock_lane*LANE_W+:LANE_W] +
            64'h9E37_79B9_7F4A_7C15;
      end
    end
  endgenerate

  initial begin
    tx_lane_clk = 1'b0;
    #0.53;
    forever #(LANE_HALF) tx_lane_clk = ~tx_lane_clk;
  end

  initial edge_count = 0;
  always @(posedge clk) edge_count <= edge_count + 1;

  // Source on the contract: tx_valid is tx_req one cycle late, with a count
  // as the word
  always @(posedge clk) begin
    tx_valid <= (tx_req === 1'b1);
    if (tx_req === 1'b1) begin
      tx_word_count <= tx_word_count + 1;
      tx_data       <= {8{tx_word_count}};
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task fail;
    input [8*48-1:0] what;
    begin
      errors = errors + 1;
      $display("FAIL edge %0d phase %0d: %0s (rx_valid %b rx_sof %b tx_req %b pready %b pslverr %b)",
               edge_count, phase, what, rx_valid, rx_sof, tx_req, pready, pslverr);
    end
  endtask

  // Core outputs as the next rising edge samples them
  task check_controls;
    begin
      checks = checks + 1;
      if (^{rx_valid, rx_sof, tx_req, pready, pslverr} === 1'bx) begin
        fail("control output unknown");
      end else begin
        if (core_in_reset && pready) begin
          fail("pready high during core reset");
        end
        if (!apb_completing && pready) begin
          fail("pready high outside a completion");
        end
        if ((core_in_reset || tx_in_reset) && tx_req) begin
          fail("tx_req high during a reset");
        end
        if (rx_valid && ^rx_data === 1'bx) begin
          fail("rx_data unknown while rx_valid");
        end
      end
    end
  endtask

  // The transmit lanes carry the fill pattern in reset and known words after
  always @(posedge tx_lane_clk) begin
    if (edge_count > 0) begin
      checks = checks + 1;
      if (^tx_lane_data === 1'bx) begin
        fail("tx_lane_data unknown");
      end
    end
  end

  task step;
    begin
      #(CORE_HALF - SAMPLE_LEAD);
      check_controls;
      @(posedge clk);
      @(negedge clk);
    end
  endtask

  task steps;
    input integer count;
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) step;
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // Setup, then the wait state, then the completion, which is checked here
  task apb_read;
    input [11:0] address;
    input [31:0] expected;
    input expect_error;
    begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = address;
      step;
      penable = 1'b1;
      step;

      apb_completing = 1'b1;
      #(CORE_HALF - SAMPLE_LEAD);
      check_controls;
      checks = checks + 1;
      if (pready !== 1'b1 || pslverr !== expect_error) begin
        fail("APB response");
      end
      if (!expect_error && prdata !== expected) begin
        $display("FAIL edge %0d phase %0d: read of %h returned %h, expected %h", edge_count, phase,
                 address, prdata, expected);
        errors = errors + 1;
      end
      @(posedge clk);
      @(negedge clk);
      apb_completing = 1'b0;

      psel    = 1'b0;
      penable = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset steps
  // ---------------------------------------------------------------------------
  // A reset is sampled high at the next edge E0 and ends at E0 + 2, so the
  // reset rules hold at E0 and E0 + 1. The lane side of the transmit FIFO
  // leaves reset later than the core side, on the slower clock.
  task release_core;
    begin
      rst_n = 1'b1;
      steps(SYNC_EDGES);
      core_in_reset = 1'b0;
    end
  endtask

  task release_tx;
    begin
      tx_lane_rst_n = 1'b1;
      steps(SYNC_EDGES);
      tx_in_reset = 1'b0;
    end
  endtask

  task pulse_rx_lane;
    input integer index;
    begin
      rx_lane_rst_n[index] = 1'b0;
      steps(RESET_EDGES);
      rx_lane_rst_n[index] = 1'b1;
      steps(SETTLE_EDGES);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors         = 0;
    checks         = 0;
    phase          = PHASE_FROM_X;
    core_in_reset  = 1'b1;
    tx_in_reset    = 1'b1;
    apb_completing = 1'b0;
    tx_word_count  = 32'd0;

    rst_n          = 1'b0;
    rx_lane_rst_n  = {LANES{1'b0}};
    tx_lane_rst_n  = 1'b0;
    rx_lane_data   = {LANES{64'h0123_4567_89AB_CDEF}};
    tx_data        = {WORD_W{1'b0}};
    tx_valid       = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = 12'd0;
    pwdata         = 32'd0;

    // Core reset from X, the lane resets still held
    @(negedge clk);
    steps(RESET_EDGES);
    release_core;
    apb_read(ADDR_ID, ID_VALUE, 1'b0);
    apb_read(ADDR_CTRL, CTRL_RESET, 1'b0);
    apb_read(ADDR_UNMAPPED, 32'd0, 1'b1);

    // Each lane reset released in turn
    phase = PHASE_LANE_RELEASE;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      rx_lane_rst_n[lane] = 1'b1;
      steps(SETTLE_EDGES);
    end
    release_tx;
    steps(RUN_EDGES);

    // Each reset again, alone, in running state
    phase = PHASE_LANE_PULSE;
    for (lane = 0; lane < LANES; lane = lane + 1) pulse_rx_lane(lane);

    // The core side takes tx_lane_rst_n through sx_sync, so tx_req may
    // still rise until the write side enters reset at edge 2 or 3.
    phase = PHASE_TX_PULSE;
    tx_lane_rst_n = 1'b0;
    steps(SYNC_EDGES + 1);
    tx_in_reset = 1'b1;
    steps(RESET_EDGES);
    release_tx;
    steps(RUN_EDGES);

    phase = PHASE_CORE_PULSE;
    core_in_reset = 1'b1;
    tx_in_reset   = 1'b1;
    rst_n         = 1'b0;
    steps(RESET_EDGES);
    release_core;
    tx_in_reset = 1'b0;
    apb_read(ADDR_ID, ID_VALUE, 1'b0);
    apb_read(ADDR_CTRL, CTRL_RESET, 1'b0);
    steps(RUN_EDGES);

    if (errors == 0) begin
      $display("PASS sx_lif_top leaves every reset known from X, %0d checks over %0d edges",
               checks, edge_count);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL %0d of %0d checks", errors, checks);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $finish;
  end

endmodule
