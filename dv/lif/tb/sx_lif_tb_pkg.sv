// =============================================================================
// sx_lif_tb_pkg.sv : line interface bench classes
// =============================================================================

package sx_lif_tb_pkg;

  import sx_tb_pkg::*;
  import sx_lif_model_pkg::*;

  `include "sx_lif_params.vh"

  // ---------------------------------------------------------------------------
  // Clocks, registers and alarms
  // ---------------------------------------------------------------------------
  localparam real CORE_PERIOD  = 1875.0;
  localparam real LANE_NOMINAL = 2289.6;
  localparam real FRAME_TIME   = 510.0 * LANE_NOMINAL;
  localparam int  RATE_ONE     = 65536;
  localparam int  MARKER_BITS  = SX_LIF_FAS_BITS + 8;

  // STATUS poll period, APB access and register path, in clk cycles
  localparam int  POLL_CYCLES  = 16;
  localparam int  RELOCK_SLACK = 48;

  // Phases of the reset tests across one clk period
  localparam int  RESET_PHASES = 12;

  localparam bit [11:0] A_ID          = 12'h000;
  localparam bit [11:0] A_CTRL        = 12'h004;
  localparam bit [11:0] A_STATUS      = 12'h008;
  localparam bit [11:0] A_LANE_MAP    = 12'h00C;
  localparam bit [11:0] A_SKEW        = 12'h010;
  localparam bit [11:0] A_ALARM       = 12'h014;
  localparam bit [11:0] A_ALIGN_LOSS  = 12'h020;
  localparam bit [11:0] A_BAD_MARKER  = 12'h030;
  localparam bit [11:0] A_SLIP        = 12'h040;
  localparam bit [11:0] A_UNDERFLOW   = 12'h050;
  localparam bit [11:0] A_OVERFLOW    = 12'h054;
  localparam bit [11:0] A_UNMAPPED    = 12'h018;

  localparam bit [31:0] LIF_ID_VALUE      = 32'h5358_4C49;
  localparam bit [31:0] LIF_CTRL_RESET    = 32'h0000_0003;

  localparam int ST_ALIGNED    = 0;
  localparam int ST_RX_DATA    = 1;
  localparam int ST_TX_LOCKED  = 2;
  localparam int ST_TX_RUNNING = 3;
  localparam int ST_LOCKED     = 4;
  localparam int ST_ACTIVE     = 8;

  localparam int AL_LANE_LOSS     = 0;
  localparam int AL_LANE_INACTIVE = 4;
  localparam int AL_LANE_SLIP     = 8;
  localparam int AL_RXQ_OVF       = 12;
  localparam int AL_ALIGN_LOSS    = 16;
  localparam int AL_DSK_OVF       = 17;
  localparam int AL_DUP_LANE      = 18;
  localparam int AL_FC_ERR        = 19;
  localparam int AL_TX_LOCK_LOSS  = 20;
  localparam int AL_TX_UNDERFLOW  = 21;
  localparam int AL_TX_OVERFLOW   = 22;

  localparam int CNT_ALIGN_LOSS = 0;
  localparam int CNT_BAD0       = 1;
  localparam int CNT_SLIP0      = 5;
  localparam int CNT_UNDERFLOW  = 9;
  localparam int CNT_OVERFLOW   = 10;
  localparam int LIF_CNT_COUNT      = 11;

  localparam int EXP_EXACT      = 0;
  localparam int EXP_AT_LEAST   = 1;
  localparam int EXP_ANY        = 2;

  function automatic bit [11:0] counter_addr(int index);
    if (index == CNT_ALIGN_LOSS) return A_ALIGN_LOSS;
    if (index < CNT_SLIP0) return A_BAD_MARKER + 12'(4 * (index - CNT_BAD0));
    if (index < CNT_UNDERFLOW) return A_SLIP + 12'(4 * (index - CNT_SLIP0));
    if (index == CNT_UNDERFLOW) return A_UNDERFLOW;
    return A_OVERFLOW;
  endfunction

  function automatic string counter_label(int index);
    if (index == CNT_ALIGN_LOSS) return "CNT_ALIGN_LOSS";
    if (index < CNT_SLIP0) return $sformatf("CNT_BAD_MARKER%0d", index - CNT_BAD0);
    if (index < CNT_UNDERFLOW) return $sformatf("CNT_SLIP%0d", index - CNT_SLIP0);
    if (index == CNT_UNDERFLOW) return "CNT_TX_UNDERFLOW";
    return "CNT_TX_OVERFLOW";
  endfunction

  // Lane order number n (0 to 23) as a permutation, lane i carrying digit i
  function automatic void permutation(int number, output int map[4]);
    int pool[$];
    int rest;
    pool = '{0, 1, 2, 3};
    rest = number;
    for (int lane = 0; lane < 4; lane++) begin
      int base;
      int pick;
      base = 1;
      for (int f = 2; f <= 3 - lane; f++) base *= f;
      pick = rest / base;
      rest = rest % base;
      map[lane] = pool[pick];
      pool.delete(pick);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB master with wait states
  // ---------------------------------------------------------------------------
  class lif_apb_op;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    string     tag;
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    longint    done_cycle;
  endclass

  class lif_apb;
    lif_apb_op queue[$];
    lif_apb_op current;
    lif_apb_op by_tag[string];
    int        phase;
    int        wait_cycles;

    function lif_apb_op write(bit [11:0] addr, bit [31:0] data, string tag = "");
      lif_apb_op op;
      op       = new();
      op.write = 1'b1;
      op.addr  = addr;
      op.wdata = data;
      op.tag   = tag;
      queue.push_back(op);
      if (tag != "") by_tag[tag] = op;
      return op;
    endfunction

    function lif_apb_op read(bit [11:0] addr, string tag = "");
      lif_apb_op op;
      op       = new();
      op.write = 1'b0;
      op.addr  = addr;
      op.tag   = tag;
      queue.push_back(op);
      if (tag != "") by_tag[tag] = op;
      return op;
    endfunction

    function bit idle();
      return phase == 0 && queue.size() == 0;
    endfunction

    // Access phase sampled at this edge
    function lif_apb_op sample(longint cycle, bit ready, bit [31:0] rdata, bit slverr);
      lif_apb_op op;
      if (phase != 2) return null;
      if (!ready) begin
        wait_cycles++;
        return null;
      end
      op            = current;
      op.rdata      = rdata;
      op.slverr     = slverr;
      op.done       = 1'b1;
      op.done_cycle = cycle;
      phase         = 0;
      return op;
    endfunction

    function void drive(bit allowed, output bit sel, output bit enable, output bit wr,
                        output bit [11:0] addr, output bit [31:0] wdata);
      if (phase == 0 && queue.size() != 0 && allowed) begin
        current = queue.pop_front();
        phase   = 1;
      end else if (phase == 1) begin
        phase = 2;
      end
      sel    = phase != 0;
      enable = phase == 2;
      wr     = phase != 0 ? current.write : 1'b0;
      addr   = phase != 0 ? current.addr : '0;
      wdata  = phase != 0 ? current.wdata : '0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Receive checker
  // ---------------------------------------------------------------------------
  // Fill words at the accumulator rate until aligned data starts with word 0
  // of a frame after at least SX_LIF_FILL_WORDS fill words, then every word in
  // order against the model until the next loss of alignment.
  class lif_rx_check;
    sx_tally tally;
    int      stream;
    string   name;

    bit      data_mode;
    longint  fill_words;
    longint  frame;
    int      word;
    longint  data_words;
    longint  compared;
    longint  skipped;
    longint  losses;
    longint  starts;
    longint  unexpected_losses;
    int      allowed_losses;
    longint  dont_care_from;
    longint  descr_window_until;
    bit      descr_before;
    bit      stop_pending;

    real     loss_time[$];
    real     start_time[$];
    longint  start_frame[$];

    longint  last_valid_cycle;
    longint  longest_gap;
    longint  fill_cycles;
    bit      fill_ring[2048];
    int      fill_ring_count;
    int      fill_skip;
    longint  fill_bad_windows;

    longint  last_frame;
    int      last_word;
    bit      last_data;
    bit      last_dont_care;

    real     latency_max;
    real     latency_min;
    real     literal_max;
    longint  latency_words;
    bit      measure_latency;

    function new(sx_tally shared, int stream_index, string label);
      tally              = shared;
      stream             = stream_index;
      name               = label;
      dont_care_from     = -1;
      descr_window_until = -1;
      latency_min        = 1.0e30;
      latency_max        = 0.0;
      literal_max        = 0.0;
      measure_latency    = 1'b1;
      restart();
    endfunction

    function void restart();
      data_mode       = 1'b0;
      fill_words      = 0;
      fill_cycles     = 0;
      fill_ring_count = 0;
      fill_skip       = 32;
      foreach (fill_ring[index]) fill_ring[index] = 1'b0;
    endfunction

    // Allow one more loss of alignment; words past a logical lane word are
    // not compared, because the lanes no longer carry them in place
    function void disturb(longint from_lane_word);
      allowed_losses++;
      if (from_lane_word >= 0 && (dont_care_from < 0 || from_lane_word < dont_care_from))
        dont_care_from = from_lane_word;
    endfunction

    function void descr_change(longint until_cycle, bit old_value);
      descr_window_until = until_cycle;
      descr_before       = old_value;
      allowed_losses++;
    endfunction

    // Any 1,024 cycles of fill hold the floor or the ceiling of 1,024 times
    // the accumulator rate. Windows start 32 cycles into the fill and end 16
    // cycles back, so that the switches from and to aligned data are left out.
    function void fill_rate(longint cycle, bit valid);
      int low;
      int high;
      if (fill_skip > 0) begin
        fill_skip--;
        return;
      end
      fill_ring[int'(fill_cycles % 2048)] = valid;
      fill_cycles++;
      if (fill_cycles > 16) fill_ring_count += fill_ring[int'((fill_cycles - 17) % 2048)];
      if (fill_cycles > 1040) fill_ring_count -= fill_ring[int'((fill_cycles - 1041) % 2048)];
      if (fill_cycles < 1040) return;
      low  = (1024 * SX_LIF_RATE_INC) / RATE_ONE;
      high = low + 1;
      if (fill_ring_count < low || fill_ring_count > high) begin
        fill_bad_windows++;
        if (fill_bad_windows == 1) begin
          string pattern;
          pattern = "";
          for (longint back = 1040; back >= 1; back--)
            pattern = {pattern, fill_ring[int'((fill_cycles - back) % 2048)] ? "1" : "0"};
          $display("fill valid pattern, oldest first: %s", pattern);
        end
        tally.check({name, " fill rate"}, 1'b0,
                    $sformatf("cycle %0d: %0d words in 1,024 cycles, accumulator gives %0d or %0d",
                              cycle - 16, fill_ring_count, low, high));
      end else tally.pass({name, " fill rate"});
    endfunction

    // Latency of word w of frame f, from the latest lane's last word of
    // lockstep read 2(w / 2) + 1 to this edge
    function void latency(longint f, int w, int mfas, real now);
      longint lane_word;
      real    latest;
      real    own;
      real    when;
      int     lane;
      lane_word = lif_c_frame_base(f);
      if (lane_word < 0) return;
      lane_word = lane_word + 2 * (w / 2) + 1;
      latest    = -1.0;
      own       = -1.0;
      for (int logical = 0; logical < 4; logical++) begin
        when = lif_c_word_time(logical, lane_word);
        if (when < 0.0) return;
        if (when > latest) latest = when;
      end
      for (int block = 2 * w; block < 2 * w + 2; block++) begin
        lane = (block + mfas) % 4;
        when = lif_c_word_time(lane, lane_word);
        if (when > own) own = when;
      end
      latency_words++;
      if ((now - latest) / CORE_PERIOD > latency_max) latency_max = (now - latest) / CORE_PERIOD;
      if ((now - latest) / CORE_PERIOD < latency_min) latency_min = (now - latest) / CORE_PERIOD;
      if ((now - own) / CORE_PERIOD > literal_max) literal_max = (now - own) / CORE_PERIOD;
    endfunction

    function void sample(longint cycle, real now, bit valid, bit [255:0] data, bit sof,
                         bit descr);
      bit [255:0] expected;
      bit [255:0] other;
      int         distance;
      longint     found;
      bit         is_fill;
      bit         dont_care;
      bit         ok;

      if (!data_mode) fill_rate(cycle, valid);
      if (data_mode && !valid && !stop_pending && cycle - last_valid_cycle > 8)
        tally.check({name, " no gap in aligned data"}, 1'b0,
                    $sformatf("cycle %0d: %0d cycles without rx_valid", cycle,
                              cycle - last_valid_cycle));
      last_data = 1'b0;
      if (!valid) return;
      if (cycle - last_valid_cycle > longest_gap && data_mode) longest_gap = cycle - last_valid_cycle;
      last_valid_cycle = cycle;
      is_fill = data == SX_LIF_FILL_WORD && !sof;

      // Fill
      if (!data_mode) begin
        if (is_fill) begin
          fill_words++;
          tally.pass({name, " fill words"});
          return;
        end
        tally.check({name, " data starts with rx_sof"}, sof,
                    $sformatf("cycle %0d: first word after fill without rx_sof", cycle));
        tally.check({name, " fill before data"}, fill_words >= SX_LIF_FILL_WORDS,
                    $sformatf("cycle %0d: %0d fill words", cycle, fill_words));
        found = lif_m_rx_identify(stream, data, int'(descr), distance);
        if (found < 0 || distance > 24) begin
          void'(lif_m_rx_expect(stream, found, 0, int'(descr), expected));
          tally.check({name, " data starts at a sent frame"}, 1'b0,
                      $sformatf("cycle %0d: nearest frame %0d at %0d bits, got %h sof %0d, word 0 of that frame %h",
                                cycle, found, distance, data, sof, expected));
          return;
        end
        tally.pass({name, " data starts at a sent frame"});
        data_mode      = 1'b1;
        frame          = found;
        word           = 0;
        starts++;
        start_time.push_back(now);
        start_frame.push_back(found);
        dont_care_from = -1;
      end

      // Aligned data
      if (is_fill) begin
        losses++;
        loss_time.push_back(now);
        if (allowed_losses > 0) allowed_losses--;
        else begin
          unexpected_losses++;
          tally.check({name, " no loss without a cause"}, 1'b0,
                      $sformatf("cycle %0d: fill after frame %0d word %0d", cycle, frame, word));
        end
        stop_pending   = 1'b0;
        dont_care_from = -1;
        restart();
        fill_words = 1;
        fill_rate(cycle, valid);
        return;
      end

      data_words++;
      last_data  = 1'b1;
      last_frame = frame;
      last_word  = word;
      dont_care = dont_care_from >= 0 && (lif_c_frame_base(frame) < 0 ||
          lif_c_frame_base(frame) + word + 2 >= dont_care_from);
      if (!lif_m_rx_expect(stream, frame, word, int'(descr), expected)) begin
        tally.check({name, " frame known to the model"}, 1'b0,
                    $sformatf("cycle %0d frame %0d", cycle, frame));
        expected = '0;
      end
      ok = expected == data && sof == (word == 0);
      if (!ok && cycle <= descr_window_until) begin
        void'(lif_m_rx_expect(stream, frame, word, int'(descr_before), other));
        ok = other == data && sof == (word == 0);
      end
      last_dont_care = dont_care;
      if (dont_care) skipped++;
      else begin
        compared++;
        tally.check({name, " rx words equal the model"}, ok,
                    $sformatf("cycle %0d frame %0d word %0d sof %0d, %s", cycle, frame, word, sof,
                              diff_bits(data, expected)));
        if (measure_latency && cycle > descr_window_until)
          latency(frame, word, lif_m_frame_mfas(stream, frame), now);
      end
      word++;
      if (word == SX_LIF_FRAME_WORDS) begin
        word  = 0;
        frame = frame + 1;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Transmit lane checker
  // ---------------------------------------------------------------------------
  // From the first lane word that is not fill, every lane cycle carries the
  // next model entry. Fill in place of a data entry is a gap, allowed only
  // after an underflow or a transmit lane reset. Entries may be skipped only
  // after an overflow or a transmit lane reset.
  class lif_tx_check;
    sx_tally tally;
    bit      synced;
    longint  cycles;
    longint  matched;
    longint  data_matched;
    longint  gaps;
    longint  gap_runs;
    bit      in_gap;
    int      allowed_gap_runs;
    int      allowed_skips;
    longint  skipped_entries;
    longint  first_after_skip;
    longint  first_after_gap;
    longint  mismatches;
    int      level_min;
    int      level_max;
    bit      level_on;

    function new(sx_tally shared);
      tally     = shared;
      level_min = 1 << 30;
      level_max = -1;
    endfunction

    function longint lane_word(bit [255:0] word);
      longint     lanes[4];
      longint     meta;
      bit [255:0] entry;
      bit         is_fill;
      int         level;

      cycles++;
      is_fill = word == {256{1'b1}};

      if (!synced) begin
        if (is_fill) return -1;
        // Entries before the first data entry are fill
        while (lif_m_tx_entries() > 0) begin
          void'(lif_m_tx_entry(0, lanes[0], lanes[1], lanes[2], lanes[3], meta));
          if (meta >= 0) break;
          lif_m_tx_drop(1);
        end
        synced = 1'b1;
      end

      if (!lif_m_tx_entry(0, lanes[0], lanes[1], lanes[2], lanes[3], meta)) begin
        if (is_fill && (in_gap || allowed_gap_runs > 0)) return note_gap();
        mismatches++;
        tally.check("tx lane words equal the model", 1'b0,
                    $sformatf("lane cycle %0d: no model entry", cycles));
        return -1;
      end
      entry = {64'(lanes[3]), 64'(lanes[2]), 64'(lanes[1]), 64'(lanes[0])};

      if (entry == word || meta == -2 && is_fill) begin
        if (in_gap) first_after_gap = lif_m_tx_total() - longint'(lif_m_tx_entries());
        lif_m_tx_drop(1);
        matched++;
        if (meta >= 0) data_matched++;
        if (meta >= 0 && data_matched > 64) level_on = 1'b1;
        in_gap = 1'b0;
        level  = lif_m_tx_entries();
        if (level_on) begin
          if (level < level_min) level_min = level;
          if (level > level_max) level_max = level;
        end
        tally.pass("tx lane words equal the model");
        return meta;
      end

      if (is_fill && (in_gap || allowed_gap_runs > 0)) return note_gap();

      // Skip ahead over entries lost in the FIFO
      if (allowed_skips > 0) begin
        for (int index = 1; index < 64 && index < lif_m_tx_entries(); index++) begin
          void'(lif_m_tx_entry(index, lanes[0], lanes[1], lanes[2], lanes[3], meta));
          if ({64'(lanes[3]), 64'(lanes[2]), 64'(lanes[1]), 64'(lanes[0])} == word) begin
            first_after_skip = lif_m_tx_total() - longint'(lif_m_tx_entries()) + index;
            first_after_gap  = first_after_skip;
            lif_m_tx_drop(index + 1);
            skipped_entries += index;
            allowed_skips--;
            matched++;
            in_gap = 1'b0;
            return meta;
          end
        end
      end

      mismatches++;
      tally.check("tx lane words equal the model", 1'b0,
                  $sformatf("lane cycle %0d entry meta %0d, %s", cycles, meta,
                            diff_bits(word, entry)));
      lif_m_tx_drop(1);
      return -1;
    endfunction

    function longint note_gap();
      if (!in_gap) begin
        gap_runs++;
        allowed_gap_runs--;
      end
      in_gap = 1'b1;
      gaps++;
      return -1;
    endfunction
  endclass

endpackage
