// =============================================================================
// sx_rxc_inv_chk.sv : syndrome invariant and exactly-once corrections
// =============================================================================

package sx_rxc_inv_chk_pkg;

  import "DPI-C" function int sx_m_contrib(input int code, input int column);
  import "DPI-C" function int sx_m_slope_row(input int row, input int column);

  // ===========================================================================
  // Code geometry
  // ===========================================================================

  // Bit of a superframe word to (row, column) of the horizontal array
  function automatic void locate(input int word, input int bit_index, output int row,
                                 output int column);
    int half;
    int offset;
    int otu_row;
    int position;
    int info;
    int field;

    half     = 2 * word + ((bit_index >= 128) ? 0 : 1);
    offset   = (bit_index >= 128) ? 255 - bit_index : 127 - bit_index;
    otu_row  = half / 255;
    position = half % 255;
    if (position < 239) begin
      info   = 239 * otu_row + position;
      column = 1019 - info / 4;
      row    = 128 * (info % 4) + offset;
    end else begin
      field  = position - 239;
      column = 63 - 4 * otu_row - field / 4;
      row    = 128 * (field % 4) + offset;
    end
  endfunction

  // Flip queue of a superframe word, one per macro
  function automatic int queue_of(input int word);
    return 2 * (word / 128) + (word % 2);
  endfunction

endpackage

module sx_rxc_inv_chk #(
    parameter int NF = 12
) (
    input logic             clk,
    input logic             rst_n,
    input logic             ilv_sf_start,
    input logic             ilv_sf_set,
    input logic             dat_sf_start,
    input logic [      5:0] dat_sf_base,
    input logic             itr_set,
    input logic [     31:0] itr_wb_req,
    input logic [ 32*9-1:0] itr_wb_row,
    input logic [32*32-1:0] itr_wb_data,
    input logic [     31:0] itr_xu_req,
    input logic [ 32*9-1:0] itr_xu_row,
    input logic [32*32-1:0] itr_xu_delta,
    input logic [   NF-1:0] itr_flip_valid,
    input logic [      5:0] itr_flip_base,
    input logic [NF*11-1:0] itr_flip_word,
    input logic [ NF*8-1:0] itr_flip_bit,
    input logic [   NF-1:0] itr_flip_code,
    input logic [     31:0] dat_done_valid,
    input logic [      4:0] itr_drop_cnt,
    input logic             sched_busy,
    input logic             half_end,
    input logic [   NF-1:0] adm_valid,
    input logic [   NF-1:0] adm_refused
);

  import sx_rxc_inv_chk_pkg::*;

  localparam int LANES  = 32;
  localparam int BANKS  = 16;
  localparam int ROWS   = 512;
  localparam int QUEUES = 32;

  // Writes of a half land in the syndrome RAM by the third edge after its
  // last cycle, which is also the edge the next half first reads it.
  localparam int SETTLE = 3;

  typedef struct {
    bit        code;
    int        row;
    bit [31:0] delta;
  } update_t;

  // ===========================================================================
  // Contribution table
  // ===========================================================================

  bit [31:0] contrib[2][1024];

  initial begin
    for (int column = 0; column < 1024; column++) begin
      contrib[0][column] = 32'(sx_m_contrib(0, column));
      contrib[1][column] = 32'(sx_m_contrib(1, column));
    end
  end

  // ===========================================================================
  // Base pair of each set
  // ===========================================================================

  logic       open_pending;
  logic       open_set;
  logic [5:0] set_base    [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_pending <= 1'b0;
      open_set     <= 1'b0;
      set_base[0]  <= '0;
      set_base[1]  <= '0;
    end else begin
      open_pending <= ilv_sf_start;
      if (ilv_sf_start) open_set <= ilv_sf_set;
      if (open_pending && dat_sf_start) set_base[open_set] <= dat_sf_base;
    end
  end

  // ===========================================================================
  // Schedule start and half-iteration boundaries
  // ===========================================================================

  logic              busy_q;
  logic [SETTLE-1:0] start_q;
  logic [SETTLE-1:0] boundary_q;
  logic              capture_now;
  logic              compare_now;
  logic              running;
  logic              run_set;
  logic [       5:0] run_base;
  int unsigned       cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      start_q      <= '0;
      boundary_q   <= '0;
      running      <= 1'b0;
      run_set      <= 1'b0;
      run_base     <= '0;
      cycle        <= 0;
    end else begin
      cycle        <= cycle + 1;
      busy_q       <= sched_busy;
      start_q      <= {start_q[SETTLE-2:0], sched_busy && !busy_q};
      boundary_q   <= {boundary_q[SETTLE-2:0], half_end};
      if (sched_busy && !busy_q) begin
        running  <= 1'b1;
        run_set  <= itr_set;
        run_base <= set_base[itr_set];
      end else if (!sched_busy && busy_q) begin
        running <= 1'b0;
      end
    end
  end

  assign capture_now = start_q[SETTLE-1];
  assign compare_now = boundary_q[SETTLE-1];

  // ===========================================================================
  // Corrections at the data port
  // ===========================================================================

  // Shadow of every row is its captured word plus the sum of the
  // contributions of the bits flipped since, by linearity
  bit        [31:0] delta            [2][ROWS];
  bit               wb_due           [2][ROWS];
  int               wb_due_count;
  int               queue_due        [QUEUES];
  int               queue_due_total;
  update_t          cross_due        [BANKS][$];
  int               cross_due_total;
  bit               flipped          [int];

  logic             flip_foreign;
  logic             flip_twice;
  logic             flip_not_admitted;
  logic             landing_unexpected;
  logic             cross_unexpected;
  logic             wb_unexpected;
  logic             refused_applied;
  string            flip_note;
  string            admitted_note;
  string            cross_note;
  string            wb_note;

  // Activity, printed once per schedule so that a quiet run is visible
  int unsigned      seen_schedules = 0;
  int unsigned      seen_boundaries = 0;
  int unsigned      seen_flips = 0;
  int unsigned      seen_landings = 0;
  int unsigned      seen_cross = 0;
  int unsigned      seen_writebacks = 0;
  int unsigned      seen_refused = 0;

  logic             boundary_missing;
  string            boundary_note;

  function automatic void clear_due();
    foreach (wb_due[code, index]) wb_due[code][index] = 1'b0;
    foreach (queue_due[queue]) queue_due[queue] = 0;
    for (int index = 0; index < BANKS; index++) cross_due[index].delete();
    flipped.delete();
    wb_due_count    = 0;
    queue_due_total = 0;
    cross_due_total = 0;
  endfunction

  // Refused corrections are counted a cycle after they leave admission
  logic       [4:0] refused_count;
  logic       [4:0] refused_count_q;

  always_comb begin
    refused_count = '0;
    for (int lane = 0; lane < NF; lane++) refused_count += 5'(adm_refused[lane]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    int      word;
    int      bit_index;
    int      row;
    int      column;
    int      slope_row;
    int      own_code;
    int      own_row;
    int      bank;
    int      found;
    update_t update;

    if (!rst_n) begin
      foreach (delta[code, index]) delta[code][index] = '0;
      clear_due();
      boundary_missing   <= 1'b0;
      flip_foreign       <= 1'b0;
      flip_twice         <= 1'b0;
      flip_not_admitted  <= 1'b0;
      landing_unexpected <= 1'b0;
      cross_unexpected   <= 1'b0;
      wb_unexpected      <= 1'b0;
      refused_applied    <= 1'b0;
      refused_count_q    <= '0;
    end else begin
      if (capture_now) seen_schedules++;
      if (compare_now) seen_boundaries++;
      seen_refused += int'(refused_count);

      flip_foreign       <= 1'b0;
      flip_twice         <= 1'b0;
      flip_not_admitted  <= 1'b0;
      landing_unexpected <= 1'b0;
      cross_unexpected   <= 1'b0;
      wb_unexpected      <= 1'b0;
      refused_applied    <= (adm_refused & (adm_valid | itr_flip_valid)) != '0;
      refused_count_q    <= refused_count;

      // Next half-iteration. What is still due is reported once and dropped,
      // so that every boundary reports only its own misses.
      boundary_missing <= 1'b0;
      if (compare_now) begin
        if (queue_due_total != 0 || cross_due_total != 0 || wb_due_count != 0) begin
          boundary_missing <= 1'b1;
          boundary_note = $sformatf("%0d flips, %0d cross updates and %0d write-backs",
                                    queue_due_total, cross_due_total, wb_due_count);
        end
        clear_due();
      end

      // New schedule
      if (capture_now) begin
        foreach (delta[code, index]) delta[code][index] = '0;
        clear_due();
      end

      // Flips asked of the data buffer
      if (itr_flip_valid != '0 || adm_valid != '0) begin
        if (itr_flip_valid != adm_valid) begin
          flip_not_admitted <= 1'b1;
          admitted_note = $sformatf("flip lanes %b, admitted lanes %b", itr_flip_valid, adm_valid);
        end
        for (int lane = 0; lane < NF; lane++) begin
          if (!itr_flip_valid[lane]) continue;
          word      = int'(itr_flip_word[11*lane+:11]);
          bit_index = int'(itr_flip_bit[8*lane+:8]);
          if (!running || itr_flip_base != run_base || word >= 2040) begin
            flip_foreign <= 1'b1;
            flip_note = $sformatf("lane %0d base %0d word %0d, schedule base %0d", lane,
                                  itr_flip_base, word, run_base);
            continue;
          end
          if (flipped.exists(word * 256 + bit_index)) begin
            flip_twice <= 1'b1;
            flip_note = $sformatf("word %0d bit %0d flipped twice in one half-iteration", word,
                                  bit_index);
          end
          flipped[word*256+bit_index] = 1'b1;

          locate(word, bit_index, row, column);
          slope_row = sx_m_slope_row(row, column);
          delta[0][row] ^= contrib[0][column];
          delta[1][slope_row] ^= contrib[1][column];

          own_code = int'(itr_flip_code[lane]);
          own_row  = own_code ? slope_row : row;
          if (!wb_due[own_code][own_row]) begin
            wb_due[own_code][own_row] = 1'b1;
            wb_due_count++;
          end

          update.code  = !own_code;
          update.row   = own_code ? row : slope_row;
          update.delta = contrib[!own_code][column];
          cross_due[update.row%BANKS].push_back(update);
          cross_due_total++;

          queue_due[queue_of(word)]++;
          queue_due_total++;
          seen_flips++;
        end
      end

      // Landings reported by the data buffer
      if (dat_done_valid != '0) begin
        for (int queue = 0; queue < QUEUES; queue++) begin
          if (!dat_done_valid[queue]) continue;
          if (queue_due[queue] == 0) begin
            landing_unexpected <= 1'b1;
          end else begin
            queue_due[queue]--;
            queue_due_total--;
            seen_landings++;
          end
        end
      end

      // Cross updates at the syndrome port
      if (itr_xu_req != '0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (!itr_xu_req[lane]) continue;
          bank  = lane % BANKS;
          found = -1;
          for (int entry = 0; entry < cross_due[bank].size(); entry++) begin
            if (found < 0 && cross_due[bank][entry].code == (lane >= BANKS) &&
                cross_due[bank][entry].row == int'(itr_xu_row[9*lane+:9]) &&
                cross_due[bank][entry].delta == itr_xu_delta[32*lane+:32])
              found = entry;
          end
          if (found < 0) begin
            cross_unexpected <= 1'b1;
            cross_note = $sformatf("code %0d row %0d delta %08h", lane >= BANKS,
                                   itr_xu_row[9*lane+:9], itr_xu_delta[32*lane+:32]);
          end else begin
            cross_due[bank].delete(found);
            cross_due_total--;
            seen_cross++;
          end
        end
      end

      // Own write-backs at the syndrome port
      if (itr_wb_req != '0) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (!itr_wb_req[lane]) continue;
          own_code = lane / BANKS;
          own_row  = int'(itr_wb_row[9*lane+:9]);
          if (!wb_due[own_code][own_row]) begin
            wb_unexpected <= 1'b1;
            wb_note = $sformatf("code %0d row %0d", own_code, own_row);
          end else begin
            wb_due[own_code][own_row] = 1'b0;
            wb_due_count--;
            seen_writebacks++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stored words against the shadow
  // ===========================================================================

  // Flips are applied with blocking writes at the edge the lanes read the
  // shadow. This is safe because no flip is admitted in the SETTLE cycles
  // after a boundary, and a row written back is touched only by its own
  // corrections, which were all admitted the cycle before.
  logic [LANES-1:0] lane_bad;
  logic [LANES-1:0] lane_wb_bad;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int CODE = lane / BANKS;
    localparam int BANK = lane % BANKS;

    bit   [31:0] start_word[ROWS/BANKS];
    logic [31:0] bad_expect;
    logic [31:0] bad_actual;
    int          bad_row;
    int          bad_count;

    function automatic logic [31:0] stored(input logic set, input int address);
      // Read straight from the register file model, because the check must
      // see what the next half-iteration will read and not the port. Bits 32
      // to 45 of the macro word are padding.
      if (set) begin
        return u_syn.g_lane[lane].u_lane.g_set[1].u_ram.g_tiles.g_row[0].g_col[0].g_32x46.u_macro
            .mem_array[address][31:0];
      end
      return u_syn.g_lane[lane].u_lane.g_set[0].u_ram.g_tiles.g_row[0].g_col[0].g_32x46.u_macro
          .mem_array[address][31:0];
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      logic [31:0] expect_word;
      logic [31:0] actual_word;
      int          row;
      int          count;

      if (!rst_n) begin
        lane_bad[lane]    <= 1'b0;
        lane_wb_bad[lane] <= 1'b0;
        bad_count         <= 0;
      end else begin
        lane_bad[lane]    <= 1'b0;
        lane_wb_bad[lane] <= 1'b0;

        // Schedule start
        if (capture_now) begin
          for (int address = 0; address < ROWS / BANKS; address++)
            start_word[address] = stored(run_set, address);
        end

        // Boundary
        if (compare_now) begin
          count = 0;
          for (int address = 0; address < ROWS / BANKS; address++) begin
            row         = BANKS * address + BANK;
            expect_word = start_word[address] ^ delta[CODE][row];
            actual_word = stored(run_set, address);
            if (actual_word != expect_word) begin
              if (count == 0) begin
                bad_row    <= row;
                bad_expect <= expect_word;
                bad_actual <= actual_word;
              end
              count++;
            end
          end
          lane_bad[lane] <= count != 0;
          bad_count      <= count;
        end

        // Own write-back
        if (itr_wb_req[lane] && running) begin
          row         = int'(itr_wb_row[9*lane+:9]);
          expect_word = start_word[row/BANKS] ^ delta[CODE][row];
          if (itr_wb_data[32*lane+:32] != expect_word) begin
            lane_wb_bad[lane] <= 1'b1;
            bad_row           <= row;
            bad_expect        <= expect_word;
            bad_actual        <= itr_wb_data[32*lane+:32];
          end
        end
      end
    end

    a_syndrome_invariant :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_bad[lane])
    else $error("syndrome invariant: cycle %0d set %0d code %0d, %0d rows differ, first row %0d expected %08h stored %08h",
                cycle, run_set, CODE, bad_count, bad_row, bad_expect, bad_actual);

    a_own_contribution :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_wb_bad[lane])
    else $error("exactly once: cycle %0d code %0d row %0d written back %08h, shadow %08h", cycle,
                CODE, bad_row, bad_actual, bad_expect);
  end

  // ===========================================================================
  // Exactly once
  // ===========================================================================

  a_flip_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) !flip_not_admitted)
  else $error("exactly once: %s", admitted_note);

  a_flip_own_superframe :
  assert property (@(posedge clk) disable iff (!rst_n) !flip_foreign)
  else $error("exactly once: flip outside the scheduled superframe, %s", flip_note);

  a_flip_once :
  assert property (@(posedge clk) disable iff (!rst_n) !flip_twice)
  else $error("exactly once: %s", flip_note);

  a_landing_once :
  assert property (@(posedge clk) disable iff (!rst_n) !landing_unexpected)
  else $error("exactly once: a flip landed that was not admitted or landed before");

  a_cross_once :
  assert property (@(posedge clk) disable iff (!rst_n) !cross_unexpected)
  else $error("exactly once: cross update without an admitted correction, %s", cross_note);

  a_own_once :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_unexpected)
  else $error("exactly once: write-back without an admitted correction, %s", wb_note);

  // Everything admitted in a half-iteration has been applied by its end
  a_boundary_applied :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary_missing)
  else $error("exactly once: at the boundary %s are missing", boundary_note);

  a_refused_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) !refused_applied)
  else $error("exactly once: a refused correction was admitted or flipped");

  a_refused_counted :
  assert property (@(posedge clk) disable iff (!rst_n) itr_drop_cnt == refused_count_q)
  else $error("exactly once: %0d refusals counted, %0d refused", itr_drop_cnt, refused_count_q);

  // One line per schedule, because the benches leave without running final
  // blocks
  int unsigned last_boundaries = 0;
  int unsigned last_flips = 0;
  int unsigned last_cross = 0;
  int unsigned last_writebacks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && !sched_busy && busy_q) begin
      $display("RXC_INV_CHK schedule %0d set %0d: %0d boundaries compared, %0d flips, %0d cross updates, %0d write-backs, %0d landings and %0d refusals so far",
               seen_schedules, run_set, seen_boundaries - last_boundaries,
               seen_flips - last_flips, seen_cross - last_cross,
               seen_writebacks - last_writebacks, seen_landings, seen_refused);
      last_boundaries <= seen_boundaries;
      last_flips      <= seen_flips;
      last_cross      <= seen_cross;
      last_writebacks <= seen_writebacks;
    end
  end

endmodule

bind sx_rxc sx_rxc_inv_chk #(
    .NF(NF)
) u_sx_rxc_inv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ilv_sf_start  (ilv_sf_start),
    .ilv_sf_set    (ilv_sf_set),
    .dat_sf_start  (dat_sf_start),
    .dat_sf_base   (dat_sf_base),
    .itr_set       (itr_set),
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
    .dat_done_valid(dat_done_valid),
    .itr_drop_cnt  (itr_drop_cnt),
    .sched_busy    (u_itr.sched_busy),
    .half_end      (u_itr.u_sched.half_end),
    .adm_valid     (u_itr.adm_valid),
    .adm_refused   (u_itr.u_adm.refuse_ad)
);
