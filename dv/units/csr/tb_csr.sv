// =============================================================================
// tb_csr.sv : register block testbench with reference register model
// =============================================================================

module tb_csr;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int Iterations = 3;
  localparam int DecEngines = 8;
  localparam int Counters = 11;
  localparam int AlarmBits = 10;
  localparam longint SeedTraffic = 64'h5358_4353_5254_5241;
  localparam longint SeedReset = 64'h5358_4353_5253_4554;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrLofFrames = 12'h00C;
  localparam logic [11:0] AddrStatus = 12'h010;
  localparam logic [11:0] AddrAlarm = 12'h014;
  localparam logic [11:0] AddrCntBase = 12'h020;

  localparam int CntHOnes = 0;
  localparam int CntHZeros = 1;
  localparam int CntSOnes = 2;
  localparam int CntSZeros = 3;
  localparam int CntHUncorr = 4;
  localparam int CntSUncorr = 5;
  localparam int CntDropped = 6;
  localparam int CntSkipped = 7;
  localparam int CntFlushed = 8;
  localparam int CntDecoded = 9;
  localparam int CntTxLate = 10;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------

  logic        clk = 1'b0;
  logic        rst_n_async;
  wire         rst_sync_n;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         csr_tx_fec_en;
  wire         csr_rx_bypass;
  wire  [15:0] csr_lof_frames;

  logic        aln_rx_oof;
  logic        aln_rx_lof;
  logic        aln_rx_mfas_lock;
  logic        aln_rx_slip;
  logic        aln_rx_lom;
  logic        aln_tx_framed;
  logic        aln_tx_sof_err;
  logic        enc_tx_late;
  logic [ 4:0] itr_drop_cnt;
  logic        itr_skip;
  logic        itr_scan_valid;
  logic [ 9:0] itr_uncorr_h;
  logic [ 9:0] itr_uncorr_s;
  logic        itr_decoded;
  logic        itr_flushed;
  logic [31:0] dat_done_valid;
  logic [31:0] dat_done_code;
  logic [31:0] dat_done_old;

  always #5 clk = ~clk;

  sx_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n_async),
      .rst_sync_n(rst_sync_n)
  );

  sx_csr #(
      .ITERATIONS (Iterations),
      .DEC_ENGINES(DecEngines)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .csr_tx_fec_en   (csr_tx_fec_en),
      .csr_rx_bypass   (csr_rx_bypass),
      .csr_lof_frames  (csr_lof_frames),
      .aln_rx_oof      (aln_rx_oof),
      .aln_rx_lof      (aln_rx_lof),
      .aln_rx_mfas_lock(aln_rx_mfas_lock),
      .aln_rx_slip     (aln_rx_slip),
      .aln_rx_lom      (aln_rx_lom),
      .aln_tx_framed   (aln_tx_framed),
      .aln_tx_sof_err  (aln_tx_sof_err),
      .enc_tx_late     (enc_tx_late),
      .itr_drop_cnt    (itr_drop_cnt),
      .itr_skip        (itr_skip),
      .itr_scan_valid  (itr_scan_valid),
      .itr_uncorr_h    (itr_uncorr_h),
      .itr_uncorr_s    (itr_uncorr_s),
      .itr_decoded     (itr_decoded),
      .itr_flushed     (itr_flushed),
      .dat_done_valid  (dat_done_valid),
      .dat_done_code   (dat_done_code),
      .dat_done_old    (dat_done_old)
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

  function automatic logic [31:0] rng_word();
    return rng_next() >> 16;
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  // Events sampled at an edge are added at the following edge, and a counter
  // read returns the value before the addition of that edge.
  longint unsigned model_cnt[Counters];
  longint unsigned model_pending[Counters];
  bit              model_moved[Counters];
  logic [1:0] model_ctrl;
  logic [15:0] model_lof;
  logic [AlarmBits-1:0] model_alarm;
  logic                 model_oof_prev;
  logic                 model_lof_prev;
  logic                 model_ready;
  int errors = 0;

  function automatic int popcount32(logic [31:0] value);
    int n = 0;
    for (int i = 0; i < 32; i++) n += value[i];
    return n;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < Counters; i++) begin
      model_cnt[i] = 0;
      model_pending[i] = 0;
      model_moved[i] = 0;
    end
    model_ctrl  = 2'b01;
    model_lof   = 16'h0A09;
    model_alarm = '0;
    model_oof_prev = 1'b1;
    model_lof_prev = 1'b0;
    model_ready = 1'b0;
  endtask

  function automatic bit addr_mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 0;
    if (addr <= AddrAlarm) return 1;
    if (addr >= AddrCntBase && addr <= AddrCntBase + 12'(4 * (Counters - 1))) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    if (!addr_mapped(addr)) return 32'd0;
    case (addr)
      AddrId:        return 32'h53584643;
      AddrConfig:    return 32'(DecEngines * 16 + Iterations);
      AddrCtrl:      return {30'd0, model_ctrl};
      AddrLofFrames: return {16'd0, model_lof};
      AddrStatus:    return {28'd0, aln_tx_framed, aln_rx_mfas_lock, aln_rx_lof, aln_rx_oof};
      AddrAlarm:     return 32'(model_alarm);
      default:       return model_cnt[(addr-AddrCntBase)>>2][31:0];
    endcase
  endfunction

  function automatic logic [AlarmBits-1:0] alarm_sources();
    return {
      enc_tx_late,
      itr_scan_valid && (itr_uncorr_h != 0 || itr_uncorr_s != 0),
      itr_skip,
      itr_drop_cnt != 0,
      aln_tx_sof_err,
      itr_flushed,
      aln_rx_slip,
      aln_rx_lom,
      aln_rx_lof && !model_lof_prev,
      aln_rx_oof && !model_oof_prev
    };
  endfunction

  // A transfer completes at the second edge of its access phase, the edge
  // at which pready is high.
  task automatic model_edge();
    bit access = model_ready && rst_sync_n;
    bit write = access && pwrite && addr_mapped(paddr);
    longint unsigned events[Counters];
    logic [31:0] h = dat_done_valid & ~dat_done_code;
    logic [31:0] s = dat_done_valid & dat_done_code;

    if (!rst_sync_n) begin
      model_reset();
      return;
    end

    events[CntHOnes]   = popcount32(h & dat_done_old);
    events[CntHZeros]  = popcount32(h & ~dat_done_old);
    events[CntSOnes]   = popcount32(s & dat_done_old);
    events[CntSZeros]  = popcount32(s & ~dat_done_old);
    events[CntHUncorr] = itr_scan_valid ? itr_uncorr_h : 0;
    events[CntSUncorr] = itr_scan_valid ? itr_uncorr_s : 0;
    events[CntDropped] = itr_drop_cnt;
    events[CntSkipped] = itr_skip;
    events[CntFlushed] = itr_flushed;
    events[CntDecoded] = itr_decoded;
    events[CntTxLate]  = enc_tx_late;

    for (int i = 0; i < Counters; i++) begin
      if (write && paddr == AddrCntBase + 12'(4 * i)) begin
        model_cnt[i] = model_pending[i];
      end else begin
        model_cnt[i] = model_cnt[i] + model_pending[i];
        if (model_cnt[i] > 64'hFFFF_FFFF) model_cnt[i] = 64'hFFFF_FFFF;
      end
      model_pending[i] = events[i];
      if (model_cnt[i] != 0) model_moved[i] = 1;
    end

    if (write && paddr == AddrAlarm) model_alarm = model_alarm & ~pwdata[AlarmBits-1:0];
    model_alarm = model_alarm | alarm_sources();
    model_oof_prev = aln_rx_oof;
    model_lof_prev = aln_rx_lof;
    if (write && paddr == AddrCtrl) model_ctrl = pwdata[1:0];
    if (write && paddr == AddrLofFrames) model_lof = pwdata[15:0];
    model_ready = psel && penable && !model_ready;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------

  logic [31:0] last_prdata;
  logic        last_pslverr;
  logic        last_pready;
  bit          traffic_on = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("%0t ERROR %s", $time, what);
    end
  endtask

  task automatic randomize_events();
    logic [31:0] r = rng_word();
    dat_done_valid = rng_word() & rng_word();
    dat_done_code  = rng_word();
    dat_done_old   = rng_word();
    itr_drop_cnt   = (r[3:0] == 0) ? r[8:4] : 5'd0;
    itr_skip       = (r[12:9] == 0);
    itr_scan_valid = (r[16:13] == 0);
    itr_uncorr_h   = r[26:17];
    itr_uncorr_s   = {r[31:27], r[4:0]};
    itr_decoded    = (r[7:5] == 0);
    itr_flushed    = (r[10:8] == 0);
    aln_rx_slip    = (r[20:18] == 0);
    aln_rx_lom     = (r[23:21] == 0);
    aln_tx_sof_err = (r[27:25] == 0);
    enc_tx_late    = (r[30:28] == 0);
  endtask

  task automatic clear_events();
    dat_done_valid = '0;
    dat_done_code  = '0;
    dat_done_old   = '0;
    itr_drop_cnt   = '0;
    itr_skip       = 1'b0;
    itr_scan_valid = 1'b0;
    itr_uncorr_h   = '0;
    itr_uncorr_s   = '0;
    itr_decoded    = 1'b0;
    itr_flushed    = 1'b0;
    aln_rx_slip    = 1'b0;
    aln_rx_lom     = 1'b0;
    aln_tx_sof_err = 1'b0;
    enc_tx_late    = 1'b0;
  endtask

  // Outputs are checked against the model at every rising edge, before the
  // edge updates either. Inputs change at the falling edge. In reset they
  // are checked from its second edge, because flops that start at random
  // values are cleared by the first edge when the reset has no falling edge.
  bit in_reset_q = 0;

  always @(posedge clk) begin
    last_prdata  = prdata;
    last_pslverr = pslverr;
    last_pready  = pready;
    if (!rst_sync_n) begin
      if (in_reset_q) begin
        check(prdata == 0 && !pready && !pslverr, "APB outputs not low in reset");
        check(csr_tx_fec_en && !csr_rx_bypass && csr_lof_frames == 16'h0A09,
              "control not at its reset value in reset");
      end
      in_reset_q = 1;
    end else begin
      in_reset_q = 0;
      check(pready == model_ready, $sformatf("pready %0d expected %0d", pready, model_ready));
      check(prdata == ((model_ready && !pwrite) ? model_read(paddr) : 32'd0), $sformatf(
            "prdata %08x addr %03x expected %08x", prdata, paddr, model_read(paddr)));
      check(pslverr == (model_ready && !addr_mapped(paddr)), "pslverr");
      check(csr_tx_fec_en == model_ctrl[0] && csr_rx_bypass == model_ctrl[1], "CTRL outputs");
      check(csr_lof_frames == model_lof, "LOF_FRAMES output");
    end
    model_edge();
  end

  task automatic cycle();
    @(negedge clk);
    if (traffic_on) randomize_events();
  endtask

  task automatic idle(int cycles);
    psel = 0;
    penable = 0;
    repeat (cycles) cycle();
  endtask

  // Transfer steps: setup, first access edge (pready low), completion
  task automatic apb_setup(logic write, logic [11:0] addr, logic [31:0] data);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    cycle();
  endtask

  task automatic apb_wait();
    penable = 1;
    cycle();
    check(!last_pready, "pready high in the first cycle of the access phase");
  endtask

  task automatic apb_complete();
    cycle();
    check(last_pready, "pready low in the second cycle of the access phase");
    psel = 0;
    penable = 0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    apb_setup(1'b1, addr, data);
    apb_wait();
    apb_complete();
    pwdata = rng_word();
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    apb_setup(1'b0, addr, 32'd0);
    apb_wait();
    apb_complete();
    data = last_prdata;
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === value, $sformatf("%s: read %03x = %08x, expected %08x", what, addr, data, value
          ));
  endtask

  task automatic apply_reset();
    rst_n_async = 0;
    clear_events();
    aln_rx_oof = 0;
    aln_rx_lof = 0;
    aln_rx_mfas_lock = 0;
    aln_tx_framed = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    repeat (3) cycle();
    rst_n_async = 1;
    repeat (2) cycle();
  endtask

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

  task automatic test_reset_values();
    int e = errors;
    apply_reset();
    expect_read(AddrId, 32'h53584643, "ID");
    expect_read(AddrConfig, 32'h0000_0083, "CONFIG");
    expect_read(AddrCtrl, 32'h0000_0001, "CTRL");
    expect_read(AddrLofFrames, 32'h0000_0A09, "LOF_FRAMES");
    expect_read(AddrStatus, 32'h0000_0000, "STATUS");
    expect_read(AddrAlarm, 32'h0000_0000, "ALARM");
    for (int i = 0; i < Counters; i++) expect_read(AddrCntBase + 12'(4 * i), 0, "counter");
    check(csr_tx_fec_en && !csr_rx_bypass && csr_lof_frames == 16'h0A09, "reset outputs");
    finish_test("reset_values", e);
  endtask

  task automatic test_read_write();
    int e = errors;
    apb_write(AddrCtrl, 32'hFFFF_FFFF);
    expect_read(AddrCtrl, 32'h3, "CTRL all ones");
    check(csr_tx_fec_en && csr_rx_bypass, "CTRL outputs all ones");
    apb_write(AddrCtrl, 32'h2);
    expect_read(AddrCtrl, 32'h2, "CTRL bypass");
    check(!csr_tx_fec_en && csr_rx_bypass, "CTRL outputs bypass");
    apb_write(AddrLofFrames, 32'h1234_5678);
    expect_read(AddrLofFrames, 32'h5678, "LOF_FRAMES");
    check(csr_lof_frames == 16'h5678, "LOF_FRAMES output");
    apb_write(AddrId, 32'h0);
    apb_write(AddrConfig, 32'h0);
    apb_write(AddrStatus, 32'hF);
    check(!last_pslverr, "read-only write flagged");
    expect_read(AddrId, 32'h53584643, "ID after write");
    expect_read(AddrConfig, 32'h83, "CONFIG after write");
    expect_read(AddrStatus, 32'h0, "STATUS after write");
    apb_write(AddrCtrl, 32'h1);
    apb_write(AddrLofFrames, 32'h0A09);
    finish_test("read_write", e);
  endtask

  task automatic test_unmapped();
    int e = errors;
    logic [11:0] addresses[7] = '{12'h018, 12'h01C, 12'h04C, 12'h100, 12'hFFC, 12'h00A, 12'h021};
    foreach (addresses[i]) begin
      expect_read(addresses[i], 32'h0, "unmapped read");
      check(last_pslverr, "unmapped read without pslverr");
      apb_write(addresses[i], 32'h0);
      check(last_pslverr, "unmapped write without pslverr");
    end
    expect_read(AddrCtrl, 32'h1, "CTRL after unaligned write");
    expect_read(AddrCntBase, 32'h0, "counter after unaligned write");
    finish_test("unmapped", e);
  endtask

  task automatic test_status();
    int e = errors;
    for (int i = 0; i < 16; i++) begin
      {aln_tx_framed, aln_rx_mfas_lock, aln_rx_lof, aln_rx_oof} = 4'(i);
      expect_read(AddrStatus, 32'(i), "STATUS");
    end
    {aln_tx_framed, aln_rx_mfas_lock, aln_rx_lof, aln_rx_oof} = 4'd0;
    apb_write(AddrAlarm, 32'h3FF);
    expect_read(AddrAlarm, 32'h0, "ALARM after clear");
    finish_test("status", e);
  endtask

  task automatic pulse_source(int bit_index);
    case (bit_index)
      0: aln_rx_oof = 1;
      1: aln_rx_lof = 1;
      2: aln_rx_lom = 1;
      3: aln_rx_slip = 1;
      4: itr_flushed = 1;
      5: aln_tx_sof_err = 1;
      6: itr_drop_cnt = 5'd1;
      7: itr_skip = 1;
      9: enc_tx_late = 1;
      default: begin
        itr_scan_valid = 1;
        itr_uncorr_s   = 10'd1;
      end
    endcase
  endtask

  task automatic test_alarms();
    int e = errors;
    for (int b = 0; b < AlarmBits; b++) begin
      pulse_source(b);
      cycle();
      clear_events();
      aln_rx_oof = 0;
      aln_rx_lof = 0;
      idle(2);
      expect_read(AddrAlarm, 32'(1 << b), $sformatf("ALARM bit %0d set", b));
      apb_write(AddrAlarm, ~(32'(1 << b)));
      expect_read(AddrAlarm, 32'(1 << b), "ALARM other bits cleared");
      apb_write(AddrAlarm, 32'(1 << b));
      expect_read(AddrAlarm, 32'h0, "ALARM bit cleared");
      check(model_alarm == 0, "model alarm");
    end

    // UNCORR needs a nonzero count with the scan strobe
    itr_scan_valid = 1;
    cycle();
    itr_scan_valid = 0;
    itr_uncorr_h   = 10'd5;
    cycle();
    clear_events();
    expect_read(AddrAlarm, 32'h0, "UNCORR without a count");

    // LOF raises its alarm on the rising edge only, so a clear sticks
    aln_rx_lof = 1;
    idle(2);
    apb_write(AddrAlarm, 32'h2);
    expect_read(AddrAlarm, 32'h0, "LOF alarm cleared while LOF is held");
    aln_rx_lof = 0;
    cycle();
    apb_write(AddrAlarm, 32'h2);
    expect_read(AddrAlarm, 32'h0, "LOF cleared");
    finish_test("alarms", e);
  endtask

  task automatic test_counters_random();
    int e = errors;
    logic [31:0] data;
    rng_state  = SeedTraffic;
    traffic_on = 1;
    for (int n = 0; n < 1500; n++) begin
      logic [31:0] r = rng_word();
      logic [11:0] addr = AddrCntBase + 12'(4 * (r[7:0] % Counters));
      if (r[9:8] == 0) apb_write(addr, r);
      else if (r[10]) apb_read(addr, data);
      else idle(1 + r[13:11]);
    end
    traffic_on = 0;
    clear_events();
    idle(3);
    for (int i = 0; i < Counters; i++) begin
      check(model_moved[i], $sformatf("counter %0d never moved", i));
      expect_read(AddrCntBase + 12'(4 * i), model_cnt[i][31:0], "counter after traffic");
    end
    for (int i = 0; i < Counters; i++) apb_write(AddrCntBase + 12'(4 * i), 32'h0);
    apb_write(AddrAlarm, 32'h3FF);
    finish_test("counters_random", e);
  endtask

  // A read whose completion edge applies a registered increment returns the
  // value before it.
  task automatic test_meet_read();
    int e = errors;
    logic [31:0] data;
    idle(2);
    expect_read(AddrCntBase + 12'h1C, 32'd0, "SKIPPED before");
    apb_setup(1'b0, AddrCntBase + 12'h1C, 32'd0);
    itr_skip = 1;
    apb_wait();
    itr_skip = 0;
    apb_complete();
    data = last_prdata;
    check(data == 32'd0, "read in the increment cycle saw the increment");
    expect_read(AddrCntBase + 12'h1C, 32'd1, "SKIPPED after");
    apb_write(AddrCntBase + 12'h1C, 32'h0);
    finish_test("meet_read_increment", e);
  endtask

  // A write whose completion edge applies a registered increment clears the
  // counter and keeps the increment.
  task automatic test_meet_write();
    int e = errors;
    dat_done_valid = 32'hFFFF_FFFF;
    dat_done_code  = 32'h0;
    dat_done_old   = 32'hFFFF_FFFF;
    idle(3);
    clear_events();
    idle(2);
    expect_read(AddrCntBase, 32'd96, "H_ONES before");
    apb_setup(1'b1, AddrCntBase, 32'h0);
    dat_done_valid = 32'h0000_00FF;
    dat_done_old = 32'h0000_00FF;
    apb_wait();
    clear_events();
    apb_complete();
    idle(1);
    expect_read(AddrCntBase, 32'd8, "H_ONES keeps the increment of the clear edge");

    // events in the cycle of the completion edge land after the clear
    apb_setup(1'b1, AddrCntBase, 32'h0);
    apb_wait();
    dat_done_valid = 32'h0000_000F;
    dat_done_old = 32'h0000_000F;
    apb_complete();
    clear_events();
    idle(1);
    expect_read(AddrCntBase, 32'd4, "H_ONES counts events of the clear cycle");
    apb_write(AddrCntBase, 32'h0);
    finish_test("meet_write_increment", e);
  endtask

  task automatic test_meet_alarm();
    int e = errors;
    idle(1);
    apb_setup(1'b1, AddrAlarm, 32'h3FF);
    aln_rx_slip = 1;
    apb_wait();
    aln_rx_slip = 1;
    apb_complete();
    aln_rx_slip = 0;
    expect_read(AddrAlarm, 32'h8, "SLIP set in the clear cycle stays set");
    apb_write(AddrAlarm, 32'h8);
    expect_read(AddrAlarm, 32'h0, "SLIP cleared");
    finish_test("meet_alarm_clear", e);
  endtask

  // A late superframe seen at edge E is in ALARM at E+1 and counted at E+2
  task automatic test_tx_late_timing();
    int e = errors;
    logic [31:0] data;
    idle(2);
    apb_setup(1'b0, AddrCntBase + 12'(4 * CntTxLate), 32'd0);
    enc_tx_late = 1;
    apb_wait();
    enc_tx_late = 0;
    apb_complete();
    data = last_prdata;
    check(data == 32'd0, "CNT_TX_LATE read one edge after the event saw it");
    expect_read(AddrCntBase + 12'(4 * CntTxLate), 32'd1, "CNT_TX_LATE after");

    apb_setup(1'b0, AddrAlarm, 32'd0);
    enc_tx_late = 1;
    apb_wait();
    enc_tx_late = 0;
    apb_complete();
    data = last_prdata;
    check(data == 32'h200, "TX_LATE alarm not set one edge after the event");
    apb_write(AddrAlarm, 32'h200);
    expect_read(AddrAlarm, 32'h0, "TX_LATE cleared");
    expect_read(AddrCntBase + 12'(4 * CntTxLate), 32'd2, "CNT_TX_LATE counts both");
    apb_write(AddrCntBase + 12'(4 * CntTxLate), 32'h0);
    finish_test("tx_late_timing", e);
  endtask

  // A consumer that captures CTRL at the completion edge of the write still
  // sees the old value.
  task automatic test_meet_ctrl();
    int   e = errors;
    logic seen_at_edge;
    idle(1);
    apb_setup(1'b1, AddrCtrl, 32'h2);
    apb_wait();
    check(csr_tx_fec_en && !csr_rx_bypass, "CTRL write applied at the first access edge");
    @(posedge clk) seen_at_edge = csr_tx_fec_en;
    @(negedge clk);
    check(last_pready, "pready low in the second cycle of the access phase");
    psel = 0;
    penable = 0;
    check(seen_at_edge == 1'b1, "CTRL write visible at its own edge");
    check(!csr_tx_fec_en && csr_rx_bypass, "CTRL write not applied after its edge");
    apb_write(AddrCtrl, 32'h1);
    finish_test("meet_ctrl_capture", e);
  endtask

  task automatic test_saturation();
    int e = errors;
    idle(3);
    force dut.u_cnt_h_zeros.cnt_value_q = 32'hFFFF_FFE0;
    force dut.u_cnt_skipped.cnt_value_q = 32'hFFFF_FFFE;
    cycle();
    release dut.u_cnt_h_zeros.cnt_value_q;
    release dut.u_cnt_skipped.cnt_value_q;
    model_cnt[CntHZeros]  = 64'hFFFF_FFE0;
    model_cnt[CntSkipped] = 64'hFFFF_FFFE;
    expect_read(AddrCntBase + 12'h04, 32'hFFFF_FFE0, "H_ZEROS preset");
    dat_done_valid = 32'hFFFF_FFFF;
    itr_skip = 1;
    idle(4);
    clear_events();
    idle(2);
    expect_read(AddrCntBase + 12'h04, 32'hFFFF_FFFF, "H_ZEROS saturated");
    expect_read(AddrCntBase + 12'h1C, 32'hFFFF_FFFF, "SKIPPED saturated");
    apb_write(AddrCntBase + 12'h04, 32'h0);
    apb_write(AddrCntBase + 12'h1C, 32'h0);
    expect_read(AddrCntBase + 12'h04, 32'h0, "H_ZEROS cleared");
    finish_test("saturation", e);
  endtask

  // Reset during traffic and an access in the first cycle after it ends.
  task automatic test_reset_traffic();
    int e = errors;
    rng_state  = SeedReset;
    traffic_on = 1;
    apb_write(AddrCtrl, 32'h2);
    apb_write(AddrLofFrames, 32'h7);
    idle(20);

    // assert in the wait state of a write, which the master then drops
    apb_setup(1'b1, AddrCtrl, 32'h3);
    penable = 1;
    #1 rst_n_async = 0;
    cycle();
    psel = 0;
    penable = 0;
    idle(3);
    traffic_on = 0;
    clear_events();
    rst_n_async = 1;
    cycle();
    check(!pready, "pready high one edge after release");

    // setup now, first access edge at the end of reset, completion after it
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = AddrCtrl;
    check(!pready, "pready high before the end of reset");
    cycle();
    apb_wait();
    apb_complete();
    check(last_prdata == 32'h1, "first access after reset");
    for (int i = 0; i < Counters; i++)
      expect_read(AddrCntBase + 12'(4 * i), 0, "counter after reset");
    expect_read(AddrLofFrames, 32'h0A09, "LOF_FRAMES after reset");

    // write in the first accepted cycle
    apply_reset();
    apb_setup(1'b1, AddrCtrl, 32'h0);
    apb_wait();
    apb_complete();
    expect_read(AddrCtrl, 32'h0, "write in the first cycle after reset");

    // a write held through reset completes one edge after the end of reset
    rst_n_async = 0;
    apb_setup(1'b1, AddrLofFrames, 32'h0123);
    penable = 1;
    repeat (3) begin
      cycle();
      check(!last_pready, "pready high in reset");
    end
    rst_n_async = 1;
    repeat (3) begin
      cycle();
      check(!last_pready, "held write completed before one edge after the end of reset");
    end
    cycle();
    check(last_pready, "held write not completed one edge after the end of reset");
    psel = 0;
    penable = 0;
    expect_read(AddrLofFrames, 32'h0123, "held write");
    check(csr_lof_frames == 16'h0123, "LOF_FRAMES output after the held write");
    apb_write(AddrLofFrames, 32'h0A09);
    finish_test("reset_traffic", e);
  endtask

  initial begin
    model_reset();
    rng_state = SeedTraffic;
    clear_events();
    apply_reset();
    test_reset_values();
    test_read_write();
    test_unmapped();
    test_status();
    test_alarms();
    test_counters_random();
    test_meet_read();
    test_meet_write();
    test_meet_alarm();
    test_meet_ctrl();
    test_tx_late_timing();
    test_saturation();
    test_reset_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "csr tests failed");
    $finish;
  end

endmodule
