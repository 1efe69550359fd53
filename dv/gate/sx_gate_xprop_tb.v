// =============================================================================
// sx_gate_xprop_tb.v : sx_top leaves reset known, from X
// =============================================================================

`timescale 1ns / 1ps

module sx_gate_xprop_tb;

  localparam real HALF_PERIOD = 0.9375;
  localparam RESET_EDGES = 4;
  localparam SYNC_EDGES = 2;
  localparam RUN_EDGES = 40;

  // Registers
  localparam ADDR_ID = 12'h000;
  localparam ADDR_CONFIG = 12'h004;
  localparam ADDR_CTRL = 12'h008;
  localparam ADDR_LOF_FRAMES = 12'h00C;
  localparam ADDR_STATUS = 12'h010;
  localparam ADDR_ALARM = 12'h014;
  localparam ADDR_UNMAPPED = 12'h018;
  localparam ADDR_CNT_DECODED = 12'h044;

  localparam ID_VALUE = 32'h5358_4643;
  localparam CONFIG_VALUE = 32'h0000_0044;
  localparam CTRL_RESET = 32'h0000_0001;
  localparam CTRL_WRITTEN = 32'h0000_0002;
  localparam LOF_FRAMES_RESET = 32'h0000_0A09;

  reg          clk;
  reg          rst_n;
  reg  [255:0] line_rx_data;
  reg          line_rx_valid;
  reg  [255:0] sys_tx_data;
  reg          sys_tx_valid;
  reg          sys_tx_sof;
  reg          psel;
  reg          penable;
  reg          pwrite;
  reg  [ 11:0] paddr;
  reg  [ 31:0] pwdata;

  wire [255:0] sys_rx_data;
  wire         sys_rx_valid;
  wire         sys_rx_sof;
  wire [255:0] line_tx_data;
  wire         line_tx_valid;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;

  integer      edge_count;
  integer      release_edge;
  integer      errors;
  integer      checks;

  sx_top u_top (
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
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial edge_count = 0;
  always @(posedge clk) edge_count <= edge_count + 1;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task fail;
    input [8*48-1:0] what;
    begin
      errors = errors + 1;
      $display("FAIL edge %0d: %0s (valid %b %b sof %b pready %b pslverr %b prdata %h)", edge_count,
               what, sys_rx_valid, line_tx_valid, sys_rx_sof, pready, pslverr, prdata);
    end
  endtask

  // Outputs as the next rising edge samples them
  task check_controls;
    input in_reset;
    begin
      checks = checks + 1;
      if (^{sys_rx_valid, sys_rx_sof, line_tx_valid, pready, pslverr} === 1'bx) begin
        fail("control output unknown");
      end else begin
        if (sys_rx_valid || sys_rx_sof || line_tx_valid) begin
          fail("valid or sof high before D");
        end
        if (in_reset && pready) begin
          fail("pready high during reset");
        end
        if (!in_reset && pready) begin
          fail("pready high outside a completion");
        end
        if (in_reset && prdata !== 32'd0) begin
          fail("prdata not zero during reset");
        end
      end
    end
  endtask

  // Checks and steps to the sampling edge
  task step;
    input in_reset;
    begin
      #(HALF_PERIOD - 0.1);
      check_controls(in_reset);
      @(posedge clk);
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // Setup, then the first cycle of the access phase with pready low. The
  // caller checks the second, in which the transfer completes.
  task apb_start;
    input write;
    input [11:0] address;
    input [31:0] data;
    begin
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = write;
      paddr   = address;
      pwdata  = data;
      step(1'b0);
      penable = 1'b1;
      step(1'b0);
    end
  endtask

  task apb_access;
    input write;
    input [11:0] address;
    input [31:0] data;
    input [31:0] expected;
    input expect_error;
    begin
      apb_start(write, address, data);
      #(HALF_PERIOD - 0.1);
      checks = checks + 1;
      if (pready !== 1'b1 || pslverr !== expect_error) begin
        fail("APB response");
      end
      if (!write && !expect_error && prdata !== expected) begin
        $display("FAIL edge %0d: read of %h returned %h, expected %h", edge_count, address, prdata,
                 expected);
        errors = errors + 1;
      end
      if (!write && ^prdata === 1'bx) begin
        fail("prdata unknown on a read");
      end
      @(posedge clk);
      @(negedge clk);

      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    checks = 0;

    rst_n         = 1'b0;
    line_rx_data  = 256'd0;
    line_rx_valid = 1'b0;
    sys_tx_data   = 256'd0;
    sys_tx_valid  = 1'b0;
    sys_tx_sof    = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = 12'd0;
    pwdata        = 32'd0;

    // Reset from X
    @(negedge clk);
    repeat (RESET_EDGES) step(1'b1);

    // rst_n is sampled high at E0, and the end of reset is E0 + 2.
    rst_n = 1'b1;
    release_edge = edge_count + 1;
    repeat (SYNC_EDGES) step(1'b1);

    // One word on both inputs and an ID read, all at the end of reset
    line_rx_valid = 1'b1;
    line_rx_data  = {8{32'hA5C3_0F96}};
    sys_tx_valid  = 1'b1;
    sys_tx_sof    = 1'b1;
    sys_tx_data   = {8{32'h3C5A_96F0}};
    if (edge_count + 1 != release_edge + SYNC_EDGES) begin
      fail("sequence out of step");
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = ADDR_ID;
    step(1'b0);

    line_rx_valid = 1'b0;
    sys_tx_valid  = 1'b0;
    sys_tx_sof    = 1'b0;
    penable       = 1'b1;
    step(1'b0);
    #(HALF_PERIOD - 0.1);
    checks = checks + 1;
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== ID_VALUE) begin
      fail("ID read at the end of reset");
    end
    @(posedge clk);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // Reset values, one write and the error response
    apb_access(1'b0, ADDR_CONFIG, 32'd0, CONFIG_VALUE, 1'b0);
    apb_access(1'b0, ADDR_CTRL, 32'd0, CTRL_RESET, 1'b0);
    apb_access(1'b1, ADDR_CTRL, CTRL_WRITTEN, 32'd0, 1'b0);
    apb_access(1'b0, ADDR_CTRL, 32'd0, CTRL_WRITTEN, 1'b0);
    apb_access(1'b0, ADDR_LOF_FRAMES, 32'd0, LOF_FRAMES_RESET, 1'b0);
    apb_access(1'b0, ADDR_ALARM, 32'd0, 32'd0, 1'b0);
    apb_access(1'b0, ADDR_CNT_DECODED, 32'd0, 32'd0, 1'b0);
    apb_access(1'b0, ADDR_UNMAPPED, 32'd0, 32'd0, 1'b1);

    // STATUS holds OOF and no LOF or lock this early
    apb_start(1'b0, ADDR_STATUS, 32'd0);
    #(HALF_PERIOD - 0.1);
    checks = checks + 1;
    if (pready !== 1'b1 || pslverr !== 1'b0 || ^prdata === 1'bx || prdata[2:0] !== 3'b001) begin
      fail("STATUS read");
    end
    @(posedge clk);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    while (edge_count < release_edge + RUN_EDGES) step(1'b0);

    if (errors == 0) begin
      $display("PASS sx_top leaves reset known from X, %0d checks over %0d edges", checks,
               edge_count);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL %0d of %0d checks", errors, checks);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $finish;
  end

endmodule
