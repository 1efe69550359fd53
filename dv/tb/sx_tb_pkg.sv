// =============================================================================
// sx_tb_pkg.sv : testbench classes and model imports
// =============================================================================

package sx_tb_pkg;

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sx_m_init(input int iterations);
  import "DPI-C" function void sx_m_init_params(input int iterations, input int dec_engines);
  import "DPI-C" function void sx_m_reset();
  import "DPI-C" function int sx_m_limit(input string name);
  import "DPI-C" function void sx_m_edge(input longint at_edge, input int ctrl);
  import "DPI-C" function void sx_m_tx_push_at(input bit [255:0] data, input int sof);
  import "DPI-C" function void sx_m_rx_push_at(input bit [255:0] data, input int lof_frames);
  import "DPI-C" function void sx_m_core_push_at(input bit [255:0] data);
  import "DPI-C" function void sx_m_core_decide(input int decode);
  import "DPI-C" function int sx_m_alarm();
  import "DPI-C" function void sx_m_src_seed(input longint seed);
  import "DPI-C" function void sx_m_src_word(output bit [255:0] data, output int sof);
  import "DPI-C" function void sx_m_bsc_seed(input longint seed);
  import "DPI-C" function int sx_m_bsc_word(inout bit [255:0] data, input real ber);
  import "DPI-C" function void sx_m_tx_push(input bit [255:0] data, input int sof, input int ctrl);
  import "DPI-C" function int sx_m_tx_pop(output bit [255:0] data);
  import "DPI-C" function void sx_m_rx_push(input bit [255:0] data, input int ctrl,
                                            input int lof_frames);
  import "DPI-C" function int sx_m_rx_pop(output bit [255:0] data, output int sof);
  import "DPI-C" function int sx_m_rx_status();
  import "DPI-C" function void sx_m_core_push(input bit [255:0] data);
  import "DPI-C" function void sx_m_core_decode(input int decode);
  import "DPI-C" function int sx_m_core_pop(output bit [255:0] data);
  import "DPI-C" function longint sx_m_counter(input int index);
  import "DPI-C" function void sx_tb_exit(input int code);
  import "DPI-C" function int sx_tb_assert_errors();

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int TB_RING      = 8192;
  localparam int TB_REF_RING  = 16384;
  localparam int TB_SF_KEY    = 2048;

  // Row burst superframe and its errors as (row, column) of the code array
  localparam int TB_ROW_SF     = 2;
  localparam int TB_ROW_ERRORS = 10;
  localparam int TB_ROW_ROWS[TB_ROW_ERRORS] = '{442, 444, 442, 442, 444, 446, 440, 440, 444, 441};
  localparam int TB_ROW_COLS[TB_ROW_ERRORS] = '{238, 242, 292, 360, 369, 391, 404, 405, 405, 480};

  // The long run reads the counters of superframe n while word 1,200 of n + 2
  // is sent at full rate. By then every flip of n has landed (its deadline is
  // 656 edges after the start of n + 2), and n + 2 starts decoding only about
  // 1,000 edges later, so each read holds n alone.
  localparam int TB_POLL_WORD  = 1200;

  // Set by the power-up module, which the netlist benches cannot bind
  bit powerup_bound = 1'b0;

  localparam int PAT_FULL     = 0;
  localparam int PAT_NOMINAL  = 1;
  localparam int PAT_MAXGAP   = 2;
  localparam int PAT_FOURFIVE = 3;

  localparam int CNT_H_ONES   = 0;
  localparam int CNT_H_ZEROS  = 1;
  localparam int CNT_S_ONES   = 2;
  localparam int CNT_S_ZEROS  = 3;
  localparam int CNT_H_UNCORR = 4;
  localparam int CNT_S_UNCORR = 5;
  localparam int CNT_DROPPED  = 6;
  localparam int CNT_SKIPPED  = 7;
  localparam int CNT_FLUSHED  = 8;
  localparam int CNT_DECODED  = 9;
  localparam int CNT_TX_LATE  = 10;
  localparam int CNT_COUNT    = 11;
  localparam int CNT_RX_COUNT = 10;

  localparam bit [11:0] ADDR_ID      = 12'h000;
  localparam bit [11:0] ADDR_CONFIG  = 12'h004;
  localparam bit [11:0] ADDR_CTRL    = 12'h008;
  localparam bit [11:0] ADDR_LOF     = 12'h00C;
  localparam bit [11:0] ADDR_STATUS  = 12'h010;
  localparam bit [11:0] ADDR_ALARM   = 12'h014;
  localparam bit [11:0] ADDR_CNT     = 12'h020;

  localparam bit [31:0] ID_VALUE     = 32'h5358_4643;
  localparam bit [31:0] CTRL_RESET   = 32'h0000_0001;
  localparam bit [31:0] LOF_RESET    = 32'h0000_0A09;
  localparam bit [31:0] LOF_WRITTEN  = 32'h0000_0B00;

  localparam int ALARM_SLIP    = 3;
  localparam int ALARM_FLUSH   = 4;
  localparam int ALARM_DROP    = 6;
  localparam int ALARM_SKIP    = 7;
  localparam int ALARM_TX_LATE = 9;

  function automatic string counter_name(int index);
    case (index)
      CNT_H_ONES:   return "CNT_H_ONES";
      CNT_H_ZEROS:  return "CNT_H_ZEROS";
      CNT_S_ONES:   return "CNT_S_ONES";
      CNT_S_ZEROS:  return "CNT_S_ZEROS";
      CNT_H_UNCORR: return "CNT_H_UNCORR";
      CNT_S_UNCORR: return "CNT_S_UNCORR";
      CNT_DROPPED:  return "CNT_DROPPED";
      CNT_SKIPPED:  return "CNT_SKIPPED";
      CNT_FLUSHED:  return "CNT_FLUSHED";
      CNT_DECODED:  return "CNT_DECODED";
      default:      return "CNT_TX_LATE";
    endcase
  endfunction

  function automatic int pattern_code(string name);
    if (name == "full") return PAT_FULL;
    if (name == "maxgap") return PAT_MAXGAP;
    if (name == "fourfive") return PAT_FOURFIVE;
    return PAT_NOMINAL;
  endfunction

  // ---------------------------------------------------------------------------
  // Superframe geometry
  // ---------------------------------------------------------------------------

  // Word and bit of array bit (row, col) within its superframe
  function automatic void array_to_word(input int row, input int col, output int word,
                                        output int bit_index);
    int half;
    int n;
    int fec;
    int lane;
    lane = row % SX_HALF_BITS;
    if (col >= 2 * SX_GROUP_COLS) begin
      n    = 4 * (SX_CODE_LEN - 1 - col) + row / SX_HALF_BITS;
      half = SX_OTU_ROW_HALVES * (n / SX_INFO_HALVES) + n % SX_INFO_HALVES;
    end else begin
      fec  = 4 * ((63 - col) % 4) + row / SX_HALF_BITS;
      half = SX_OTU_ROW_HALVES * ((63 - col) / 4) + SX_INFO_HALVES + fec;
    end
    word      = half / 2;
    bit_index = (half % 2 == 0) ? 255 - lane : 127 - lane;
  endfunction

  // Array bit (row, col) carried by bit bit_index of superframe word word
  function automatic void word_to_array(input int word, input int bit_index, output int row,
                                        output int col);
    int half;
    int lane;
    int place;
    int n;
    half  = 2 * word + (bit_index < 128 ? 1 : 0);
    lane  = bit_index < 128 ? 127 - bit_index : 255 - bit_index;
    place = half % SX_OTU_ROW_HALVES;
    if (place < SX_INFO_HALVES) begin
      n   = SX_INFO_HALVES * (half / SX_OTU_ROW_HALVES) + place;
      col = SX_CODE_LEN - 1 - n / 4;
      row = SX_HALF_BITS * (n % 4) + lane;
    end else begin
      n   = place - SX_INFO_HALVES;
      col = 2 * SX_GROUP_COLS - 1 - 4 * (half / SX_OTU_ROW_HALVES) - n / 4;
      row = SX_HALF_BITS * (n % 4) + lane;
    end
  endfunction

  // Horizontal row holding bit (slope row, col)
  function automatic int slope_to_row(int slope_row, int col);
    int block;
    block = (slope_row / SX_SBLK_ROWS + col / 64) % SX_SBLKS;
    return SX_SBLK_ROWS * block + (slope_row % SX_SBLK_ROWS + col + 1) % SX_SBLK_ROWS;
  endfunction

  // Syndrome bank of the slope row crossing bit (row, col)
  function automatic int slope_bank(int row, int col);
    return ((row - col - 1) % SX_BANKS + SX_BANKS) % SX_BANKS;
  endfunction

  // Column in [base, base + 16) whose crossing slope row falls in bank
  function automatic int column_for_bank(int row, int base, int bank);
    return base + (((row - 1 - bank - base) % SX_BANKS) + SX_BANKS) % SX_BANKS;
  endfunction

  function automatic string verdict(bit met);
    if (met) return "met";
    return "not met";
  endfunction

  // Bit numbers that differ, at most six
  function automatic string diff_bits(bit [255:0] got, bit [255:0] expected);
    bit [255:0] diff;
    string      text;
    int         shown;
    diff  = got ^ expected;
    text  = "";
    shown = 0;
    for (int index = 255; index >= 0 && shown < 6; index--) begin
      if (diff[index]) begin
        text  = {text, $sformatf(" %0d", index)};
        shown = shown + 1;
      end
    end
    return $sformatf("%0d bits differ:%s", $countones(diff), text);
  endfunction

  function automatic int popcount256(bit [255:0] value);
    return $countones(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers for test choices
  // ---------------------------------------------------------------------------
  class sx_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int below(int limit);
      longint unsigned value;
      value = next() % longint'(limit);
      return int'(value);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Gearbox valid patterns
  // ---------------------------------------------------------------------------
  class sx_valid_pattern;
    int kind;
    int phase;

    function new(int pattern_kind);
      kind  = pattern_kind;
      phase = 0;
    endfunction

    function int period();
      case (kind)
        PAT_NOMINAL:  return 11;
        PAT_MAXGAP:   return SX_SF_MAX_CYCLES;
        PAT_FOURFIVE: return 5;
        default:      return 1;
      endcase
    endfunction

    function bit next();
      bit valid;
      case (kind)
        PAT_NOMINAL:  valid = phase < 9;
        PAT_MAXGAP:   valid = phase < SX_SF_WORDS;
        PAT_FOURFIVE: valid = phase < 4;
        default:      valid = 1'b1;
      endcase
      phase = phase + 1;
      if (phase == period()) phase = 0;
      return valid;
    endfunction

    function string name();
      case (kind)
        PAT_NOMINAL:  return "9 of 11";
        PAT_MAXGAP:   return "2040 on, 510 off";
        PAT_FOURFIVE: return "4 of 5";
        default:      return "100 %";
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // OTU frame scrambler, x^16 + x^12 + x^3 + x + 1
  // ---------------------------------------------------------------------------
  class sx_scrambler;
    bit [255:0] sequence_word[SX_FRAME_WORDS];

    // The register restarts at all ones on the MFAS byte, so the six FAS bytes
    // get a zero mask.
    function new();
      bit [15:0] state;
      bit        feedback;
      int        position;
      state = 16'hFFFF;
      for (int word = 0; word < SX_FRAME_WORDS; word++) begin
        sequence_word[word] = '0;
        for (int index = 255; index >= 0; index--) begin
          position = 256 * word + 255 - index;
          if (position >= 48) begin
            sequence_word[word][index] = state[15];
            feedback = state[15] ^ state[11] ^ state[2] ^ state[0];
            state    = {state[14:0], feedback};
          end
        end
      end
    endfunction

    function bit [255:0] apply(bit [255:0] word, int frame_word);
      if (frame_word < 0) return word;
      return word ^ sequence_word[frame_word];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Line channel: scrambler, BSC, descrambler, byte offset and slips
  // ---------------------------------------------------------------------------
  class sx_channel;
    sx_scrambler     scrambler;
    real             ber;
    int              slip;
    int              slip_byte;
    longint unsigned bit_errors;
    byte unsigned    fifo[$];

    function new();
      scrambler  = new();
      ber        = 0.0;
      bit_errors = 0;
      clear(0);
    endfunction

    function void clear(int offset);
      fifo.delete();
      for (int index = 0; index < offset; index++) fifo.push_back(8'h5A);
      slip = 0;
    endfunction

    // Take one line_tx word, give a line_rx word once 32 bytes are queued
    function bit carry(input bit [255:0] tx_word, input int frame_word,
                       input bit [255:0] flips, output bit [255:0] rx_word);
      bit [255:0]   word;
      byte unsigned value;
      word = scrambler.apply(tx_word, frame_word);
      if (ber > 0.0) bit_errors += longint'(sx_m_bsc_word(word, ber));
      word = scrambler.apply(word, frame_word) ^ flips;
      bit_errors += longint'(popcount256(flips));

      for (int index = 0; index < 32; index++) begin
        value = word[255-8*index-:8];
        if (slip != 0 && index == slip_byte) begin
          if (slip > 0) begin
            fifo.push_back(value);
            fifo.push_back(value);
          end
          slip = 0;
        end else begin
          fifo.push_back(value);
        end
      end

      rx_word = '0;
      if (fifo.size() < 32) return 1'b0;
      for (int index = 0; index < 32; index++) rx_word[255-8*index-:8] = fifo.pop_front();
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  class sx_apb_op;
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    string     tag;
    bit        in_reset;
  endclass

  class sx_apb_master;
    sx_apb_op  queue[$];
    sx_apb_op  current;
    int        phase;
    bit [31:0] rdata[string];
    bit        slverr[string];
    bit        accepted[string];

    function new();
      phase = 0;
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data, string tag = "", bit in_reset = 0);
      sx_apb_op op;
      op          = new();
      op.write    = 1'b1;
      op.addr     = addr;
      op.wdata    = data;
      op.tag      = tag;
      op.in_reset = in_reset;
      queue.push_back(op);
    endfunction

    function void read(bit [11:0] addr, string tag, bit in_reset = 0);
      sx_apb_op op;
      op          = new();
      op.write    = 1'b0;
      op.addr     = addr;
      op.wdata    = '0;
      op.tag      = tag;
      op.in_reset = in_reset;
      queue.push_back(op);
    endfunction

    function bit idle();
      return phase == 0 && queue.size() == 0;
    endfunction

    function bit done(string tag);
      return accepted.exists(tag);
    endfunction

    // Access phase completed at this edge (pready high), with or without
    // acceptance. The access phase is held while pready is low.
    function sx_apb_op complete(bit taken, bit [31:0] prdata, bit pslverr);
      sx_apb_op op;
      op    = current;
      phase = 0;
      if (op.tag != "") begin
        accepted[op.tag] = taken;
        rdata[op.tag]    = prdata;
        slverr[op.tag]   = pslverr;
      end
      return op;
    endfunction

    // Pin values for the next edge
    function void drive(input bit rst_n, output bit psel, output bit penable, output bit pwrite,
                        output bit [11:0] paddr, output bit [31:0] pwdata);
      if (phase == 0 && queue.size() != 0 && (rst_n || queue[0].in_reset)) begin
        current = queue.pop_front();
        phase   = 1;
      end else if (phase == 1) begin
        phase = 2;
      end
      psel    = phase != 0;
      penable = phase == 2;
      pwrite  = phase != 0 ? current.write : 1'b0;
      paddr   = phase != 0 ? current.addr : '0;
      pwdata  = phase != 0 ? current.wdata : '0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Check tally
  // ---------------------------------------------------------------------------
  class sx_tally;
    longint unsigned passes[string];
    longint unsigned fails[string];
    string           first_message[string];
    string           order[$];

    function void pass(string name);
      if (!passes.exists(name)) begin
        passes[name] = 0;
        fails[name]  = 0;
        order.push_back(name);
      end
      passes[name]++;
    endfunction

    function void check(string name, bit ok, string message = "");
      if (!passes.exists(name)) begin
        passes[name] = 0;
        fails[name]  = 0;
        order.push_back(name);
      end
      if (ok) begin
        passes[name]++;
      end else begin
        if (fails[name] == 0) first_message[name] = message;
        if (fails[name] < 8) $display("FAIL %s: %s", name, message);
        fails[name]++;
      end
    endfunction

    function int failed();
      int count;
      count = 0;
      foreach (order[index]) if (fails[order[index]] != 0) count++;
      return count;
    endfunction

    function bit ok(string name);
      return passes.exists(name) && fails[name] == 0;
    endfunction

    // Print the table and the final line, then leave with the result
    function void finish();
      int passed;
      int failed_count;
      int assert_errors;
      assert_errors = sx_tb_assert_errors();
      check("bound assertions", assert_errors == 0, $sformatf("%0d failures", assert_errors));
      passed       = 0;
      failed_count = 0;
      $display("");
      $display("%-34s %12s %12s", "check", "passed", "failed");
      foreach (order[index]) begin
        $display("%-34s %12s %12s", order[index], $sformatf("%0d", passes[order[index]]),
                 $sformatf("%0d", fails[order[index]]));
        if (fails[order[index]] == 0) passed++;
        else failed_count++;
      end
      $display("%0d passed, %0d failed", passed, failed_count);
      sx_tb_exit(failed_count == 0 ? 0 : 1);
    endfunction
  endclass

endpackage
