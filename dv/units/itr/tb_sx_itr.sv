// =============================================================================
// tb_sx_itr.sv : sx_itr testbench with syndrome RAM and flip sink
// =============================================================================

module tb_sx_itr #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4,
    parameter ROWS        = 512
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam NF        = 3 * DEC_ENGINES;
  localparam MAX_SF    = 64;
  localparam MAX_CYC   = 200000;
  localparam ENG_INDEX = (DEC_ENGINES < 1) ? 0 : (DEC_ENGINES > 8) ? 7 : DEC_ENGINES - 1;
  localparam FQ_DEPTH  = int'(SX_FQ_DEPTH_TABLE[8*ENG_INDEX+:8]);
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and signals
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = ~clk;

  logic             aln_rx_valid;
  logic             aln_rx_sfs;
  logic             ilv_sf_start;
  logic             ilv_sf_set;
  logic [      5:0] dat_sf_base;
  logic             aln_rx_sf_end;
  logic             aln_rx_sf_ok;
  logic             csr_rx_bypass;
  logic             syn_done;
  logic             syn_done_set;
  wire              itr_set;
  wire  [     31:0] itr_rd_req;
  wire  [ 32*9-1:0] itr_rd_row;
  logic [32*32-1:0] syn_rd_data;
  wire  [     31:0] itr_wb_req;
  wire  [ 32*9-1:0] itr_wb_row;
  wire  [32*32-1:0] itr_wb_data;
  wire  [     31:0] itr_xu_req;
  wire  [ 32*9-1:0] itr_xu_row;
  wire  [32*32-1:0] itr_xu_delta;
  wire  [   NF-1:0] itr_flip_valid;
  wire  [      5:0] itr_flip_base;
  wire  [NF*11-1:0] itr_flip_word;
  wire  [ NF*8-1:0] itr_flip_bit;
  wire  [   NF-1:0] itr_flip_code;
  logic [ 32*5-1:0] dat_fq_level;
  wire  [      4:0] itr_drop_cnt;
  wire              itr_skip;
  wire              itr_scan_valid;
  wire  [      9:0] itr_uncorr_h;
  wire  [      9:0] itr_uncorr_s;
  wire              itr_decoded;
  wire              itr_flushed;

  sx_itr #(
      .ITERATIONS (ITERATIONS),
      .DEC_ENGINES(DEC_ENGINES),
      .ROWS       (ROWS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .aln_rx_valid  (aln_rx_valid),
      .aln_rx_sfs    (aln_rx_sfs),
      .ilv_sf_start  (ilv_sf_start),
      .ilv_sf_set    (ilv_sf_set),
      .dat_sf_base   (dat_sf_base),
      .aln_rx_sf_end (aln_rx_sf_end),
      .aln_rx_sf_ok  (aln_rx_sf_ok),
      .csr_rx_bypass (csr_rx_bypass),
      .syn_done      (syn_done),
      .syn_done_set  (syn_done_set),
      .itr_set       (itr_set),
      .itr_rd_req    (itr_rd_req),
      .itr_rd_row    (itr_rd_row),
      .syn_rd_data   (syn_rd_data),
      .itr_wb_req    (itr_wb_req),
      .itr_wb_row    (itr_wb_row),
      .itr_wb_data   (itr_wb_data),
      .itr_xu_req    (itr_xu_req),
      .itr_xu_row    (itr_xu_row),
      .itr_xu_delta  (itr_xu_delta),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_base (itr_flip_base),
      .itr_flip_word (itr_flip_word),
      .itr_flip_bit  (itr_flip_bit),
      .itr_flip_code (itr_flip_code),
      .dat_fq_level  (dat_fq_level),
      .itr_drop_cnt  (itr_drop_cnt),
      .itr_skip      (itr_skip),
      .itr_scan_valid(itr_scan_valid),
      .itr_uncorr_h  (itr_uncorr_h),
      .itr_uncorr_s  (itr_uncorr_s),
      .itr_decoded   (itr_decoded),
      .itr_flushed   (itr_flushed)
  );

  // ===========================================================================
  // Case files
  // ===========================================================================

  string        case_dir;
  int           out_fd;
  int           n_sf;
  int           end_cyc;
  int           ev_set     [MAX_SF];
  int           ev_base    [MAX_SF];
  int           ev_bypass  [MAX_SF];
  int           ev_ok      [MAX_SF];
  int           ev_start   [MAX_SF];
  int           ev_last    [MAX_SF];
  int           ev_end     [MAX_SF];
  int           ev_done    [MAX_SF];
  int           owner      [     2];
  int           base_owner [    64];
  int           errors = 0;

  logic  [31:0] syn_file   [  1024];
  logic  [31:0] mem        [     2] [2][512];

  task automatic error(string msg);
    $fdisplay(out_fd, "ERR %0d %s", cyc, msg);
    errors++;
  endtask

  initial begin
    int fd;
    int code;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    fd = $fopen({case_dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "no events file");
    code = $fscanf(fd, "%d %d\n", n_sf, end_cyc);
    for (int k = 0; k < n_sf; k++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d\n",
          ev_set[k],
          ev_base[k],
          ev_bypass[k],
          ev_ok[k],
          ev_start[k],
          ev_last[k],
          ev_end[k],
          ev_done[k]
      );
      if (code != 8) $fatal(1, "bad events line %0d", k);
    end
    $fclose(fd);
    out_fd   = $fopen({case_dir, "/out.txt"}, "w");
    owner[0] = -1;
    owner[1] = -1;
    for (int b = 0; b < 64; b++) base_owner[b] = -1;
    for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++) for (int r = 0; r < 512; r++) mem[s][c][r] = 32'hDEAD_0000 | r;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  // ===========================================================================
  // Superframe events
  // ===========================================================================

  // Words 0 to 2038 follow the aligned superframe start back to back, word
  // 2039 comes at its own cycle and the decision with the next valid word.
  // Every event is sampled by the design in the cycle named in the file.
  always @(posedge clk) begin
    cyc           <= cyc + 1;
    aln_rx_valid  <= 1'b0;
    aln_rx_sfs    <= 1'b0;
    ilv_sf_start  <= 1'b0;
    aln_rx_sf_end <= 1'b0;
    syn_done      <= 1'b0;
    for (int k = 0; k < n_sf; k++) begin
      if ((cyc + 1 >= ev_start[k] - 1 && cyc + 1 <= ev_start[k] + SX_SF_WORDS - 3) ||
          ev_last[k] == cyc + 1 || ev_end[k] == cyc + 1) begin
        aln_rx_valid <= 1'b1;
      end
      if (ev_start[k] - 1 == cyc + 1) aln_rx_sfs <= 1'b1;
      if (ev_start[k] == cyc + 1) begin
        ilv_sf_start  <= 1'b1;
        ilv_sf_set    <= ev_set[k][0];
        dat_sf_base   <= ev_base[k][5:0];
        csr_rx_bypass <= ev_bypass[k][0];
        base_owner[ev_base[k]] = k;
      end
      if (ev_end[k] == cyc + 1) begin
        aln_rx_sf_end <= 1'b1;
        aln_rx_sf_ok  <= ev_ok[k][0];
      end
      if (ev_done[k] == cyc + 1) begin
        syn_done     <= 1'b1;
        syn_done_set <= ev_set[k][0];
        $readmemh($sformatf("%s/syn_%0d.hex", case_dir, k), syn_file);
        for (int r = 0; r < ROWS; r++) begin
          mem[ev_set[k]][0][r] = syn_file[r];
          mem[ev_set[k]][1][r] = syn_file[ROWS+r];
        end
        owner[ev_set[k]] = k;
      end
    end
    if (cyc >= end_cyc) begin
      finish_run();
    end
  end

  initial begin
    aln_rx_valid  = 1'b0;
    aln_rx_sfs    = 1'b0;
    ilv_sf_start  = 1'b0;
    ilv_sf_set    = 1'b0;
    dat_sf_base   = 6'd0;
    aln_rx_sf_end = 1'b0;
    aln_rx_sf_ok  = 1'b0;
    csr_rx_bypass = 1'b0;
    syn_done      = 1'b0;
    syn_done_set  = 1'b0;
  end

  // ===========================================================================
  // Syndrome RAM model
  // ===========================================================================

  // Reads see writes of earlier cycles, cross updates land three cycles late
  logic [31:0] rd_d1     [32];
  logic [31:0] rd_d2     [32];
  logic [31:0] xu_req_p  [ 2];
  logic [ 8:0] xu_row_p  [ 2] [32];
  logic [31:0] xu_delta_p[ 2] [32];
  logic        xu_set_p  [ 2];

  always @(posedge clk) begin
    for (int l = 0; l < 32; l++) begin
      if (itr_rd_req[l]) begin
        rd_d1[l] <= mem[itr_set][l/16][itr_rd_row[9*l+:9]];
      end else begin
        rd_d1[l] <= 32'hBAD0_0000 | l;
      end
      rd_d2[l] <= rd_d1[l];
      if (itr_rd_req[l] && itr_xu_req[l]) error($sformatf("rd and xu on lane %0d", l));
      if (itr_wb_req[l] && itr_xu_req[l]) error($sformatf("wb and xu on lane %0d", l));
    end
    for (int l = 0; l < 32; l++) begin
      if (itr_wb_req[l]) mem[itr_set][l/16][itr_wb_row[9*l+:9]] = itr_wb_data[32*l+:32];
    end
    for (int l = 0; l < 32; l++) begin
      if (xu_req_p[1][l]) mem[xu_set_p[1]][l/16][xu_row_p[1][l]] ^= xu_delta_p[1][l];
    end
    xu_req_p[1]   <= xu_req_p[0];
    xu_set_p[1]   <= xu_set_p[0];
    xu_row_p[1]   <= xu_row_p[0];
    xu_delta_p[1] <= xu_delta_p[0];
    xu_req_p[0]   <= rst_n ? itr_xu_req : 32'd0;
    xu_set_p[0]   <= itr_set;
    for (int l = 0; l < 32; l++) begin
      xu_row_p[0][l]   <= itr_xu_row[9*l+:9];
      xu_delta_p[0][l] <= itr_xu_delta[32*l+:32];
    end
  end

  always_comb begin
    for (int l = 0; l < 32; l++) syn_rd_data[32*l+:32] = rd_d2[l];
  end

  // ===========================================================================
  // Flip sink
  // ===========================================================================

  typedef struct {
    int word;
    int bitpos;
    int code;
    int base;
    int bound;
  } flip_t;

  flip_t fq[32][$];
  int    fq_timer[32];
  int    fq_rank[32];
  int    fq_level_prev[32];
  int    fq_pushes_prev[32];
  int    fq_max_level = 0;
  int    flips_pushed = 0;
  int    flips_landed = 0;

  initial begin
    for (int m = 0; m < 32; m++) begin
      fq_timer[m]       = 0;
      fq_level_prev[m]  = 0;
      fq_pushes_prev[m] = 0;
    end
    dat_fq_level = '0;
  end

  always @(posedge clk) begin
    for (int m = 0; m < 32; m++) begin
      if (fq_timer[m] > 0) begin
        fq_timer[m]--;
      end else if (fq[m].size() > 0) begin
        flip_t f;
        f = fq[m].pop_front();
        if (cyc + SX_FLIP_LAT - SX_FLIP_CYCLES > f.bound) error("flip landed late");
        $fdisplay(out_fd, "FLIP %0d %0d %0d %0d", base_owner[f.base], f.word, f.bitpos, f.code);
        flips_landed++;
        fq_timer[m] = SX_FLIP_CYCLES - 1;
      end
      fq_rank[m] = 0;
    end
    for (int i = 0; i < NF; i++) begin
      if (rst_n && itr_flip_valid[i]) begin
        flip_t f;
        int m;
        f.word   = itr_flip_word[11*i+:11];
        f.bitpos = itr_flip_bit[8*i+:8];
        f.code   = itr_flip_code[i];
        f.base   = itr_flip_base;
        m        = 2 * (f.word >> 7) + (f.word & 1);
        f.bound  = cyc + SX_FLIP_LAT + SX_FLIP_CYCLES * (dat_fq_level[5*m+:5] + fq_rank[m]);
        if (f.word >= SX_SF_WORDS) error("flip word out of range");
        if (fq_level_prev[m] + fq_pushes_prev[m] + fq_rank[m] >= FQ_DEPTH)
          error($sformatf("queue %0d pushed past the room left the cycle before", m));
        fq_rank[m]++;
        fq[m].push_back(f);
        flips_pushed++;
        if (fq[m].size() > FQ_DEPTH) error($sformatf("flip queue %0d overfilled", m));
      end
    end
    for (int m = 0; m < 32; m++) begin
      fq_level_prev[m]  = dat_fq_level[5*m+:5];
      fq_pushes_prev[m] = fq_rank[m];
      dat_fq_level[5*m+:5] <= 5'(fq[m].size());
      if (fq[m].size() > fq_max_level) fq_max_level = fq[m].size();
    end
  end

  // ===========================================================================
  // Event log
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (itr_drop_cnt != 0) $fdisplay(out_fd, "DROP %0d %0d", owner[itr_set], itr_drop_cnt);
      if (itr_skip) $fdisplay(out_fd, "SKIP %0d", owner[itr_set]);
      if (itr_flushed) $fdisplay(out_fd, "FLUSH %0d", cyc);
      if (itr_scan_valid)
        $fdisplay(out_fd, "SCAN %0d %0d %0d", owner[itr_set], itr_uncorr_h, itr_uncorr_s);
      if (itr_decoded) begin
        $fdisplay(out_fd, "DEC %0d %0d", owner[itr_set], cyc);
        for (int c = 0; c < 2; c++)
        for (int r = 0; r < ROWS; r++)
        $fdisplay(out_fd, "SYN %0d %0d %08x", owner[itr_set], ROWS * c + r, mem[itr_set][c][r]);
      end
    end
  end

  // Cycles in which a bank FIFO fills every write slot
  int slots_full[SX_BANKS];

  for (genvar bank = 0; bank < SX_BANKS; bank++) begin : g_slots
    initial slots_full[bank] = 0;

    always @(posedge clk) begin
      if (rst_n && dut.g_xq[bank].u_xq.slot_used == 5'(dut.g_xq[bank].u_xq.PUSH_MAX))
        slots_full[bank]++;
    end
  end

  task automatic finish_run();
    int slots_full_total;
    for (int m = 0; m < 32; m++) begin
      if (fq[m].size() != 0) error("flips still queued at the end");
    end
    slots_full_total = 0;
    for (int bank = 0; bank < SX_BANKS; bank++) slots_full_total += slots_full[bank];
    $fdisplay(out_fd, "STAT %0d %0d %0d %0d", flips_pushed, flips_landed, fq_max_level, errors);
    $fdisplay(out_fd, "SLOTS %0d", slots_full_total);
    // Offers at each admission limit and the least time left at any offer
    $fdisplay(out_fd, "LIMIT %0d %0d %0d %0d %0d %0d %0d",
              dut.u_sx_itr_chk.least_left,
              dut.u_adm.u_sx_itr_adm_chk.edge_admitted[0],
              dut.u_adm.u_sx_itr_adm_chk.edge_refused[0],
              dut.u_adm.u_sx_itr_adm_chk.edge_admitted[1],
              dut.u_adm.u_sx_itr_adm_chk.edge_refused[1],
              dut.u_adm.u_sx_itr_adm_chk.edge_admitted[2],
              dut.u_adm.u_sx_itr_adm_chk.edge_refused[2]);
    $fclose(out_fd);
    $finish;
  endtask

endmodule
