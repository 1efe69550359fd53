// =============================================================================
// sx_xchk_tb.sv : framing and transmit path against the model
// =============================================================================

`timescale 1ns / 1ps

module sx_xchk_tb;

  import sx_model_pkg::*;

  import "DPI-C" function int sx_tb_assert_errors();
  import "DPI-C" function void sx_tb_exit(input int code);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int          WordBytes      = SX_WORD_BITS / 8;
  localparam int          FrameBytes     = SX_FRAME_WORDS * WordBytes;
  localparam int          FasBytes       = 6;
  localparam logic [47:0] Fas            = 48'hF6F6F6282828;

  localparam int          HistDepth      = 8192;
  localparam int          RingDepth      = 64;
  localparam int          PrintLimit     = 4;
  localparam int          QuietSpan      = 8;
  localparam int          QuietLag       = 16;
  localparam int          DrainWords     = 3 * SX_SF_WORDS;

  localparam int          CtrlTxFecEn    = 'h001;
  localparam int          CtrlRxBypass   = 'h002;
  localparam int          CntFlushed     = 8;
  localparam int          StatusTxFramed = 'h008;
  localparam int          AlmOof         = 'h001;
  localparam int          AlmLof         = 'h002;
  localparam int          AlmLom         = 'h004;
  localparam int          AlmSlip        = 'h008;
  localparam int          AlmTxSof       = 'h020;
  localparam int          AlmAll         = 'h1FF;

  // Valid patterns
  localparam int          PatFull        = 0;
  localparam int          PatNominal     = 1;
  localparam int          PatFourFive    = 2;
  localparam int          PatMaxGap      = 3;

  // Line impairments, placed by frame of the aligned stream
  localparam int          ImpSlip        = 0;
  localparam int          ImpFasBits     = 1;
  localparam int          ImpMfas        = 2;
  localparam int          ImpFakePayload = 3;
  localparam int          ImpFakeLow     = 4;
  localparam int          ImpInsert      = 5;
  localparam int          ImpDelete      = 6;
  localparam int          ImpOutage      = 7;

  localparam int          FakeWord       = 200;
  localparam int          FakeByte       = 9;
  localparam int          FakeLowLead    = 14;
  localparam int          SlipByte       = 255 * WordBytes + 5;

  // Aligner levels and event counts
  localparam int          SigOof         = 0;
  localparam int          SigLof         = 1;
  localparam int          SigLock        = 2;
  localparam int          SigSlips       = 3;
  localparam int          SigLoms        = 4;
  localparam int          SigOofEntries  = 5;
  localparam int          SigLofRises    = 6;
  localparam int          SigCount       = 7;
  localparam int          SigLevels      = 3;

  // Named seeds
  localparam longint      SeedTxFull     = 64'h5358_4348_5446_554C;
  localparam longint      SeedTxCut      = 64'h5358_4348_5443_5554;
  localparam longint      SeedTxNominal  = 64'h5358_4348_544E_4F4D;
  localparam longint      SeedTxFourFive = 64'h5358_4348_5434_4F35;
  localparam longint      SeedTxMaxGap   = 64'h5358_4348_544D_4158;
  localparam longint      SeedTxWrap     = 64'h5358_4348_5457_5250;
  localparam longint      SeedRxClean    = 64'h5358_4348_5243_4C4E;
  localparam longint      SeedRxCut      = 64'h5358_4348_5243_5554;
  localparam longint      SeedRxDelete   = 64'h5358_4348_5244_454C;
  localparam longint      SeedRxSlip     = 64'h5358_4348_5253_4C50;
  localparam longint      SeedRxEmul     = 64'h5358_4348_5245_4D55;
  localparam longint      SeedRxLof      = 64'h5358_4348_524C_4F46;
  localparam longint      SeedRxWrap     = 64'h5358_4348_5257_5250;
  localparam longint      SeedBscMix     = 64'h0000_0000_4253_4321;

  // Rules
  localparam string RuleTxValid    = "interface 4.1 (line_tx_valid is sys_tx_valid after D_enc)";
  localparam string RuleTxModel    = "interface 4.1 (every word leaves at D_enc)";
  localparam string RuleTxUnframed = "interface 6 (words before the first sys_tx_sof)";
  localparam string RuleTxFec      = "interface 6 and 7.1 (FEC fields, TX_FEC_EN at edge n+1)";
  localparam string RuleTxOverhead = "interface 6 (FAS and MFAS insertion)";
  localparam string RuleTxPayload  = "interface 4.1 and 6 (payload passes unchanged)";
  localparam string RuleTxSof      = "interface 6 (TX_SOF on a misplaced sys_tx_sof)";
  localparam string RuleTxFramed   = "interface 6 and 7 (STATUS.TX_FRAMED)";
  localparam string RuleRxValid    = "microarchitecture 3 (aln_rx_valid after SX_ALN_RX_LAT)";
  localparam string RuleRxWord     = "interface 5.1 (realigned word)";
  localparam string RuleRxSof      = "interface 5.1 (sof on words 0, 510, 1020, 1530)";
  localparam string RuleRxDecision = "interface 5.2 and microarchitecture 3 (superframe decision)";
  localparam string RuleRxOof      = "interface 5.1 (OOF after 5 bad FAS, in frame after two FAS)";
  localparam string RuleRxLof      = "interface 5.1 (LOF after LOF_FRAMES*510 words)";
  localparam string RuleRxLock     = "interface 5.1 (MFAS lock and its loss)";
  localparam string RuleRxSlip     = "interface 5.2 and 7 (SLIP on every bad FAS in frame)";

  // ---------------------------------------------------------------------------
  // Clock, reset and edge count
  // ---------------------------------------------------------------------------

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint edge_count = 0;

  always #1 clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  // ---------------------------------------------------------------------------
  // Transmit path
  // ---------------------------------------------------------------------------

  logic         sys_tx_valid = 1'b0;
  logic [255:0] sys_tx_data = '0;
  logic         sys_tx_sof = 1'b0;
  logic         csr_tx_fec_en = 1'b0;
  wire          aln_tx_valid;
  wire  [255:0] aln_tx_data;
  wire          aln_tx_sof;
  wire          aln_tx_sfs;
  wire          aln_tx_framed;
  wire          aln_tx_sof_err;
  wire          line_tx_valid;
  wire  [255:0] line_tx_data;

  sx_aln_tx u_aln_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .sys_tx_valid  (sys_tx_valid),
      .sys_tx_data   (sys_tx_data),
      .sys_tx_sof    (sys_tx_sof),
      .aln_tx_valid  (aln_tx_valid),
      .aln_tx_data   (aln_tx_data),
      .aln_tx_sof    (aln_tx_sof),
      .aln_tx_sfs    (aln_tx_sfs),
      .aln_tx_framed (aln_tx_framed),
      .aln_tx_sof_err(aln_tx_sof_err)
  );

  sx_enc u_enc (
      .clk          (clk),
      .rst_n        (rst_n),
      .aln_tx_valid (aln_tx_valid),
      .aln_tx_data  (aln_tx_data),
      .aln_tx_sof   (aln_tx_sof),
      .aln_tx_sfs   (aln_tx_sfs),
      .csr_tx_fec_en(csr_tx_fec_en),
      .line_tx_valid(line_tx_valid),
      .line_tx_data (line_tx_data)
  );

  // ---------------------------------------------------------------------------
  // Receive aligner
  // ---------------------------------------------------------------------------

  logic         line_rx_valid = 1'b0;
  logic [255:0] line_rx_data = '0;
  logic [ 15:0] csr_lof_frames = 16'd3;
  wire          aln_rx_valid;
  wire  [255:0] aln_rx_data;
  wire          aln_rx_sof;
  wire          aln_rx_sfs;
  wire          aln_rx_sf_end;
  wire          aln_rx_sf_ok;
  wire          aln_rx_oof;
  wire          aln_rx_lof;
  wire          aln_rx_mfas_lock;
  wire          aln_rx_slip;
  wire          aln_rx_lom;

  sx_aln_rx u_aln_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .line_rx_valid   (line_rx_valid),
      .line_rx_data    (line_rx_data),
      .csr_lof_frames  (csr_lof_frames),
      .aln_rx_valid    (aln_rx_valid),
      .aln_rx_data     (aln_rx_data),
      .aln_rx_sof      (aln_rx_sof),
      .aln_rx_sfs      (aln_rx_sfs),
      .aln_rx_sf_end   (aln_rx_sf_end),
      .aln_rx_sf_ok    (aln_rx_sf_ok),
      .aln_rx_oof      (aln_rx_oof),
      .aln_rx_lof      (aln_rx_lof),
      .aln_rx_mfas_lock(aln_rx_mfas_lock),
      .aln_rx_slip     (aln_rx_slip),
      .aln_rx_lom      (aln_rx_lom)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  int     passed = 0;
  int     failed = 0;
  string  case_name;
  longint case_seed;

  function automatic void finish_check(string check, int mismatches);
    if (mismatches == 0) begin
      passed++;
      $display("PASS %s.%s", case_name, check);
    end else begin
      failed++;
      $display("FAIL %s.%s: %0d mismatches", case_name, check, mismatches);
    end
  endfunction

  function automatic void report(string check, int count, longint at_edge, string rule,
                                 string text);
    if (count < PrintLimit) begin
      $display("MISMATCH %s.%s seed=%s:0x%016h edge=%0d rule=%s", case_name, check, case_name,
               case_seed, at_edge, rule);
      $display("  %s", text);
    end else if (count == PrintLimit) begin
      $display("MISMATCH %s.%s further cases not printed", case_name, check);
    end
  endfunction

  function automatic string word_diff(bit [255:0] expected, bit [255:0] actual);
    bit [255:0] diff = expected ^ actual;
    return $sformatf("expected %064h\n  actual   %064h\n  %0d bits differ in halves %0s%0s",
                     expected, actual, $countones(diff), (diff[255:128] != 0) ? "upper " : "",
                     (diff[127:0] != 0) ? "lower" : "");
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic bit pattern_on(int pattern, longint index);
    case (pattern)
      PatNominal:  return (index % 11) < 9;
      PatFourFive: return (index % 5) < 4;
      PatMaxGap:   return (index % SX_SF_MAX_CYCLES) < SX_SF_WORDS;
      default:     return 1'b1;
    endcase
  endfunction

  function automatic string pattern_name(int pattern);
    case (pattern)
      PatNominal:  return "9 of 11";
      PatFourFive: return "4 of 5";
      PatMaxGap:   return "2040 on, 510 off";
      default:     return "100 %";
    endcase
  endfunction

  function automatic bit [255:0] idle_word(longint at_edge);
    return {8{32'hA5C3_0F96 ^ at_edge[31:0]}};
  endfunction

  function automatic bit word_has_fec(int sf_word);
    for (int half = 2 * sf_word; half < 2 * sf_word + 2; half++) begin
      if (half % SX_OTU_ROW_HALVES >= SX_INFO_HALVES) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit [255:0] garbage_word;
  int         garbage_left = 0;

  function automatic byte unsigned garbage_byte();
    int unused_sof;
    if (garbage_left == 0) begin
      sx_m_src_word(garbage_word, unused_sof);
      garbage_left = WordBytes;
    end
    garbage_left--;
    return garbage_word[8*garbage_left+:8];
  endfunction

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    sys_tx_valid = 1'b0;
    sys_tx_sof = 1'b0;
    line_rx_valid = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    sx_m_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Transmit cases
  // ---------------------------------------------------------------------------

  bit tx_valid_hist  [HistDepth];
  int tx_meta_index  [$];
  int tx_meta_frame  [$];
  int tx_meta_sf_word[$];
  int tx_meta_sf_fec [$];

  // A toggle delta of 1 moves TX_FEC_EN at the sampling edge of that
  // superframe (seen), 2 one edge after it (not seen), 0 leaves it alone.
  // A nonzero stop_after ends the case without draining the encoder, so the
  // next reset lands with words in flight.
  task automatic run_tx_case(string name, longint seed, int pattern, int prefix,
                             int superframes, bit fec_initial, int deltas[$], int misplaced[$],
                             int stop_after);
    int         total = (stop_after > 0) ? stop_after : prefix + superframes * SX_SF_WORDS;
    int         drain = (stop_after > 0) ? 4 : SX_D_ENC + 4;
    int         pushed = 0;
    int         first_sof = -1;
    int         sf_index = 0;
    bit         fec_old = fec_initial;
    bit         fec_new = fec_initial;
    bit         sf_fec = fec_initial;
    longint     toggle_edge = 0;
    longint     start_edge;
    longint     last_push_edge = 0;
    longint     framed_edge = -1;
    longint     sof_err_due[$];
    longint     at_edge;
    bit         done = 1'b0;
    bit         expect_valid;
    bit [255:0] word;
    bit [255:0] expected;
    string      rule;
    int         src_sof;
    int         sof;
    int         ctrl;
    int         index;
    int         frame_word;
    int         sf_word;
    int         compared = 0;
    int         leftover = 0;
    int         sof_err_seen = 0;
    int         bad_valid = 0;
    int         bad_data = 0;
    int         bad_model = 0;
    int         bad_sof_err = 0;
    int         bad_framed = 0;

    case_name = name;
    case_seed = seed;
    $display("CASE %s seed=0x%016h pattern=%s superframes=%0d", name, seed,
             pattern_name(pattern), superframes);
    reset_dut();
    sx_m_src_seed(seed);
    tx_meta_index.delete();
    tx_meta_frame.delete();
    tx_meta_sf_word.delete();
    tx_meta_sf_fec.delete();
    start_edge = edge_count + 2;

    while (!done) begin
      @(negedge clk);
      at_edge = edge_count + 1;

      // Line side at D_enc
      expect_valid = (at_edge - SX_D_ENC >= start_edge) &&
          tx_valid_hist[(at_edge-SX_D_ENC)%HistDepth];
      if (line_tx_valid !== expect_valid) begin
        report("valid", bad_valid, at_edge, RuleTxValid,
               $sformatf("expected line_tx_valid %0b, actual %0b", expect_valid, line_tx_valid));
        bad_valid++;
      end
      if (expect_valid) begin
        index = tx_meta_index.pop_front();
        frame_word = tx_meta_frame.pop_front();
        sf_word = tx_meta_sf_word.pop_front();
        sf_fec = tx_meta_sf_fec.pop_front() != 0;
        if (!sx_m_tx_pop(expected)) begin
          report("model", bad_model, at_edge, RuleTxModel,
                 $sformatf("model holds no final word for input word %0d", index));
          bad_model++;
        end else if (line_tx_valid === 1'b1) begin
          compared++;
          if (line_tx_data !== expected) begin
            if (frame_word < 0) rule = RuleTxUnframed;
            else if (sf_word >= 0 && word_has_fec(sf_word)) rule = RuleTxFec;
            else if (frame_word == 0) rule = RuleTxOverhead;
            else rule = RuleTxPayload;
            report("data", bad_data, at_edge, rule,
                   $sformatf("input word %0d, frame word %0d, superframe word %0d, %s %0b\n  %s",
                             index, frame_word, sf_word, "fec_en", sf_fec,
                             word_diff(expected, line_tx_data)));
            bad_data++;
          end
        end
      end

      // Misplaced sys_tx_sof alarm
      if (aln_tx_sof_err === 1'b1) begin
        if (sof_err_due.size() > 0 && at_edge >= sof_err_due[0] &&
            at_edge <= sof_err_due[0] + 1) begin
          $display("INFO %s aln_tx_sof_err at edge %0d for sys_tx_sof sampled at edge %0d", name,
                   at_edge, sof_err_due[0] - 1);
          void'(sof_err_due.pop_front());
          sof_err_seen++;
        end else begin
          report("sof_err", bad_sof_err, at_edge, RuleTxSof,
                 "aln_tx_sof_err pulse without a misplaced sys_tx_sof in the model");
          bad_sof_err++;
        end
      end
      if (sof_err_due.size() > 0 && at_edge > sof_err_due[0] + 1) begin
        report("sof_err", bad_sof_err, at_edge, RuleTxSof,
               $sformatf("no aln_tx_sof_err for the misplaced sys_tx_sof sampled at edge %0d",
                         sof_err_due[0] - 1));
        void'(sof_err_due.pop_front());
        bad_sof_err++;
      end

      // Framer state
      if ((framed_edge < 0 || at_edge <= framed_edge) && aln_tx_framed !== 1'b0 ||
          framed_edge >= 0 && at_edge >= framed_edge + 2 && aln_tx_framed !== 1'b1) begin
        report("framed", bad_framed, at_edge, RuleTxFramed,
               $sformatf("aln_tx_framed %0b, model framed by the word sampled at edge %0d",
                         aln_tx_framed, framed_edge));
        bad_framed++;
      end

      // System side
      if (pushed < total && pattern_on(pattern, at_edge - start_edge)) begin
        sx_m_src_word(word, src_sof);
        sof = (pushed < prefix) ? 0 : src_sof;
        foreach (misplaced[i]) if (misplaced[i] == pushed) sof = 1;
        if (first_sof < 0 && sof != 0) first_sof = pushed;
        frame_word = -1;
        sf_word = -1;
        if (first_sof >= 0) begin
          frame_word = (pushed - first_sof) % SX_FRAME_WORDS;
          sf_word = (pushed - first_sof) % SX_SF_WORDS;
          if (sf_word == 0) begin
            fec_old = (at_edge >= toggle_edge) ? fec_new : fec_old;
            fec_new = fec_old;
            if (sf_index < deltas.size() && deltas[sf_index] > 0) begin
              fec_new = !fec_old;
              toggle_edge = at_edge + deltas[sf_index];
            end
            sf_index++;
            sf_fec = (at_edge + 1 >= toggle_edge) ? fec_new : fec_old;
          end
        end
        ctrl = ((at_edge + 1 >= toggle_edge) ? fec_new : fec_old) ? CtrlTxFecEn : 0;
        sx_m_tx_push(word, sof, ctrl);
        if ((sx_m_alarm() & AlmTxSof) != 0) begin
          sof_err_due.push_back(at_edge + 1);
          sx_m_alarm_clear(AlmTxSof);
        end
        if (framed_edge < 0 && (sx_m_tx_status() & StatusTxFramed) != 0) framed_edge = at_edge;
        tx_meta_index.push_back(pushed);
        tx_meta_frame.push_back(frame_word);
        tx_meta_sf_word.push_back(sf_word);
        tx_meta_sf_fec.push_back(int'(sf_fec));
        tx_valid_hist[at_edge%HistDepth] = 1'b1;
        sys_tx_valid = 1'b1;
        sys_tx_data = word;
        sys_tx_sof = sof[0];
        pushed++;
        last_push_edge = at_edge;
      end else begin
        tx_valid_hist[at_edge%HistDepth] = 1'b0;
        sys_tx_valid = 1'b0;
        sys_tx_data = idle_word(at_edge);
        sys_tx_sof = 1'b0;
      end
      csr_tx_fec_en = (at_edge >= toggle_edge) ? fec_new : fec_old;

      done = pushed == total && at_edge > last_push_edge + drain;
    end

    while (stop_after == 0 && sx_m_tx_pop(expected)) leftover++;
    if (leftover != 0) $display("MISMATCH %s.model %0d model words left over", name, leftover);
    bad_model += leftover;
    bad_sof_err += sof_err_due.size();
    $display("INFO %s %0d line words compared, %0d misplaced sys_tx_sof alarms matched", name,
             compared, sof_err_seen);

    finish_check("valid", bad_valid);
    finish_check("data", bad_data);
    finish_check("model", bad_model);
    finish_check("sof_err", bad_sof_err);
    finish_check("framed", bad_framed);
  endtask

  // ---------------------------------------------------------------------------
  // Receive stream
  // ---------------------------------------------------------------------------

  int           imp_kind    [$];
  int           imp_frame   [$];
  int           imp_arg     [$];
  byte unsigned stream_bytes[];
  byte unsigned line_bytes  [$];
  bit   [255:0] line_words  [$];

  task automatic clear_impairments();
    imp_kind.delete();
    imp_frame.delete();
    imp_arg.delete();
  endtask

  task automatic add_impairment(int kind, int first_frame, int last_frame, int arg);
    for (int frame = first_frame; frame <= last_frame; frame++) begin
      imp_kind.push_back(kind);
      imp_frame.push_back(frame);
      imp_arg.push_back(arg);
    end
  endtask

  // The stream comes from the model's own framer with TX_FEC_EN set, so
  // frame f of the stream carries MFAS skip_frames + f.
  task automatic build_rx_stream(longint seed, int skip_frames, int frames, int offset,
                                 int prefix_words, real ber);
    int         encoded = ((skip_frames + frames + SX_SF_FRAMES - 1) / SX_SF_FRAMES) * SX_SF_WORDS;
    int         base = prefix_words * WordBytes + offset;
    int         inserts[$];
    int         deletes[$];
    int         next_insert = 0;
    int         next_delete = 0;
    int         position;
    int         src_sof;
    bit [255:0] word;

    sx_m_reset();
    sx_m_src_seed(seed);
    sx_m_bsc_seed(seed ^ SeedBscMix);
    garbage_left = 0;
    for (int i = 0; i < encoded; i++) begin
      sx_m_src_word(word, src_sof);
      sx_m_tx_push(word, src_sof, CtrlTxFecEn);
    end

    stream_bytes = new[base + frames * FrameBytes];
    for (int i = 0; i < skip_frames * SX_FRAME_WORDS; i++) begin
      if (!sx_m_tx_pop(word)) $fatal(1, "model produced too few encoded words");
    end
    for (int i = 0; i < frames * SX_FRAME_WORDS; i++) begin
      if (!sx_m_tx_pop(word)) $fatal(1, "model produced too few encoded words");
      for (int b = 0; b < WordBytes; b++) stream_bytes[base+i*WordBytes+b] = word[255-8*b-:8];
    end
    while (sx_m_tx_pop(word)) begin
    end
    for (int i = 0; i < base; i++) stream_bytes[i] = garbage_byte();

    // Impairments in place
    foreach (imp_kind[n]) begin
      position = base + imp_frame[n] * FrameBytes;
      case (imp_kind[n])
        ImpSlip: begin
          for (int b = FasBytes + 1; b >= 1; b--)
            stream_bytes[position+b] = stream_bytes[position+b-1];
          stream_bytes[position] = stream_bytes[position-1];
        end
        ImpFasBits: begin
          for (int b = 0; b < imp_arg[n]; b++) stream_bytes[position+b] ^= 8'h80 >> b;
        end
        ImpMfas: stream_bytes[position+FasBytes] ^= 8'h55;
        ImpFakePayload: begin
          for (int b = 0; b < FasBytes; b++)
            stream_bytes[position+FakeWord*WordBytes+FakeByte+b] = Fas[47-8*b-:8];
        end
        ImpFakeLow: begin
          for (int b = 0; b < FasBytes; b++)
            stream_bytes[position-FakeLowLead+b] = Fas[47-8*b-:8];
        end
        ImpInsert: inserts.push_back(position + SlipByte);
        ImpDelete: deletes.push_back(position + SlipByte);
        ImpOutage: begin
          for (int b = 0; b < FrameBytes; b++) stream_bytes[position+b] = garbage_byte();
        end
        default: $fatal(1, "unknown impairment %0d", imp_kind[n]);
      endcase
    end
    inserts.sort();
    deletes.sort();

    // Byte slips, then packing and channel errors
    line_bytes.delete();
    foreach (stream_bytes[i]) begin
      while (next_insert < inserts.size() && inserts[next_insert] == i) begin
        line_bytes.push_back(garbage_byte());
        next_insert++;
      end
      if (next_delete < deletes.size() && deletes[next_delete] == i) next_delete++;
      else line_bytes.push_back(stream_bytes[i]);
    end
    while (line_bytes.size() % WordBytes != 0) line_bytes.push_back(garbage_byte());

    line_words.delete();
    for (int w = 0; w < line_bytes.size() / WordBytes; w++) begin
      for (int b = 0; b < WordBytes; b++) word[255-8*b-:8] = line_bytes[w*WordBytes+b];
      if (ber > 0.0) void'(sx_m_bsc_word(word, ber));
      line_words.push_back(word);
    end
    sx_m_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Receive cases
  // ---------------------------------------------------------------------------

  bit         rx_valid_hist      [HistDepth];
  longint     model_sig          [SigCount][RingDepth];
  longint     dut_sig            [SigCount][RingDepth];
  int         pushed_ring        [RingDepth];
  longint     level_change       [SigLevels][$];
  longint     model_flushed_after[];
  bit         model_end          [];
  bit         model_ok           [];
  bit         dut_end            [];
  bit         dut_ok             [];
  longint     dut_edge           [];
  bit [255:0] dut_data_q         [$];
  bit         dut_sof_q          [$];
  bit         dut_sfs_q          [$];
  bit [255:0] model_data_q       [$];
  bit         model_sof_q        [$];
  bit         model_sfs_q        [$];
  int         model_words;
  int         model_sofs;

  function automatic string sig_name(int sig);
    case (sig)
      SigOof:        return "aln_rx_oof";
      SigLof:        return "aln_rx_lof";
      SigLock:       return "aln_rx_mfas_lock";
      SigSlips:      return "aln_rx_slip pulses";
      SigLoms:       return "aln_rx_lom pulses";
      SigOofEntries: return "OOF entries";
      default:       return "LOF rises";
    endcase
  endfunction

  function automatic string sig_rule(int sig);
    case (sig)
      SigOof, SigOofEntries: return RuleRxOof;
      SigLof, SigLofRises:   return RuleRxLof;
      SigLock, SigLoms:      return RuleRxLock;
      default:               return RuleRxSlip;
    endcase
  endfunction

  // A superframe start popped here marks the word 2,040 later as its close,
  // with the decision read from CNT_FLUSHED at that word.
  function automatic void take_model_words(int total);
    bit [255:0] word;
    int         sof;
    int         close_word;
    while (sx_m_rx_pop(word, sof)) begin
      model_data_q.push_back(word);
      model_sof_q.push_back(sof != 0);
      model_sfs_q.push_back(sof != 0 && model_sofs % SX_SF_FRAMES == 0);
      if (sof != 0) begin
        close_word = model_words + SX_SF_WORDS;
        if (model_sofs % SX_SF_FRAMES == 0 && close_word < total) begin
          model_end[close_word] = 1'b1;
          model_ok[close_word] =
              model_flushed_after[close_word] == model_flushed_after[close_word-1];
        end
        model_sofs++;
      end
      model_words++;
    end
  endfunction

  // A nonzero word_limit cuts the line stream short, so the next reset
  // lands inside a superframe.
  task automatic run_rx_case(string name, longint seed, int pattern, int offset,
                             int prefix_words, real ber, int lof_frames, int skip_frames,
                             int frames, int word_limit);
    int         total;
    int         pushed = 0;
    int         received = 0;
    int         compared = 0;
    int         drained = 0;
    int         status;
    int         alarm;
    int         unpaired = 0;
    longint     start_edge;
    longint     last_push_edge = 0;
    longint     at_edge;
    longint     point;
    longint     lag;
    longint     model_now[SigCount];
    longint     dut_now  [SigCount];
    longint     lag_min  [SigLevels];
    longint     lag_max  [SigLevels];
    bit         level    [SigLevels];
    bit         done = 1'b0;
    bit         expect_valid;
    bit         quiet;
    bit [255:0] actual;
    bit [255:0] expected;
    bit         actual_sof;
    bit         actual_sfs;
    bit         expected_sof;
    bit         expected_sfs;
    int         bad_valid = 0;
    int         bad_data = 0;
    int         bad_sof = 0;
    int         bad_decision = 0;
    int         bad_status = 0;
    int         bad_drain = 0;
    int         dut_flushed = 0;
    int         dut_passed = 0;
    int         model_flushed = 0;
    int         model_passed = 0;

    case_name = name;
    case_seed = seed;
    $display("CASE %s seed=0x%016h pattern=%s offset=%0d ber=%g LOF_FRAMES=%0d frames=%0d", name,
             seed, pattern_name(pattern), offset, ber, lof_frames, frames);
    build_rx_stream(seed, skip_frames, frames, offset, prefix_words, ber);
    if (word_limit > 0 && word_limit < line_words.size())
      line_words = line_words[0:word_limit-1];
    total = line_words.size();
    model_flushed_after = new[total];
    model_end = new[total];
    model_ok = new[total];
    dut_end = new[total];
    dut_ok = new[total];
    dut_edge = new[total];
    dut_data_q.delete();
    dut_sof_q.delete();
    dut_sfs_q.delete();
    model_data_q.delete();
    model_sof_q.delete();
    model_sfs_q.delete();
    model_words = 0;
    model_sofs = 0;

    csr_lof_frames = lof_frames[15:0];
    reset_dut();
    start_edge = edge_count + 2;
    model_now = '{default: 0};
    model_now[SigOof] = sx_m_rx_status() & 1;
    dut_now = '{default: 0};
    dut_now[SigOof] = 1;
    lag_min = '{default: 0};
    lag_max = '{default: 0};
    for (int s = 0; s < SigLevels; s++) level_change[s].delete();

    while (!done) begin
      @(negedge clk);
      at_edge = edge_count + 1;

      // Aligner outputs
      expect_valid = (at_edge - SX_ALN_RX_LAT >= start_edge) &&
          rx_valid_hist[(at_edge-SX_ALN_RX_LAT)%HistDepth];
      if (aln_rx_valid !== expect_valid) begin
        report("valid", bad_valid, at_edge, RuleRxValid,
               $sformatf("expected aln_rx_valid %0b, actual %0b", expect_valid, aln_rx_valid));
        bad_valid++;
      end
      if (aln_rx_valid === 1'b1 && received < total) begin
        dut_data_q.push_back(aln_rx_data);
        dut_sof_q.push_back(aln_rx_sof === 1'b1);
        dut_sfs_q.push_back(aln_rx_sfs === 1'b1);
        dut_end[received] = aln_rx_sf_end === 1'b1;
        dut_ok[received] = aln_rx_sf_ok === 1'b1;
        dut_edge[received] = at_edge;
        received++;
      end

      // Aligner levels and events, with the lag of every level change
      level[SigOof] = aln_rx_oof === 1'b1;
      level[SigLof] = aln_rx_lof === 1'b1;
      level[SigLock] = aln_rx_mfas_lock === 1'b1;
      if (level[SigOof] && dut_now[SigOof] == 0) dut_now[SigOofEntries]++;
      if (level[SigLof] && dut_now[SigLof] == 0) dut_now[SigLofRises]++;
      if (aln_rx_slip === 1'b1) dut_now[SigSlips]++;
      if (aln_rx_lom === 1'b1) dut_now[SigLoms]++;
      for (int s = 0; s < SigLevels; s++) begin
        if (level[s] != dut_now[s]) begin
          if (level_change[s].size() > 0) begin
            lag = at_edge - level_change[s].pop_front();
            if (lag_max[s] == 0 || lag < lag_min[s]) lag_min[s] = lag;
            if (lag > lag_max[s]) lag_max[s] = lag;
          end else begin
            unpaired++;
          end
        end
        dut_now[s] = level[s];
      end
      for (int s = 0; s < SigCount; s++) dut_sig[s][at_edge%RingDepth] = dut_now[s];

      // Line side and model
      if (pushed < total && pattern_on(pattern, at_edge - start_edge)) begin
        line_rx_valid = 1'b1;
        line_rx_data = line_words[pushed];
        sx_m_rx_push(line_words[pushed], CtrlRxBypass, lof_frames);
        status = sx_m_rx_status();
        alarm = sx_m_alarm();
        sx_m_alarm_clear(AlmAll);
        for (int s = 0; s < SigLevels; s++) begin
          if (((status >> s) & 1) != model_now[s]) level_change[s].push_back(at_edge);
          model_now[s] = (status >> s) & 1;
        end
        if ((alarm & AlmSlip) != 0) model_now[SigSlips]++;
        if ((alarm & AlmLom) != 0) model_now[SigLoms]++;
        if ((alarm & AlmOof) != 0) model_now[SigOofEntries]++;
        if ((alarm & AlmLof) != 0) model_now[SigLofRises]++;
        model_flushed_after[pushed] = sx_m_counter(CntFlushed);
        rx_valid_hist[at_edge%HistDepth] = 1'b1;
        pushed++;
        last_push_edge = at_edge;
      end else begin
        line_rx_valid = 1'b0;
        line_rx_data = idle_word(at_edge);
        rx_valid_hist[at_edge%HistDepth] = 1'b0;
      end
      for (int s = 0; s < SigCount; s++) model_sig[s][at_edge%RingDepth] = model_now[s];
      pushed_ring[at_edge%RingDepth] = pushed;

      // Levels and event counts where the model has been steady
      point = at_edge - QuietLag;
      if (point - SX_ALN_RX_LAT - QuietSpan >= start_edge) begin
        for (int s = 0; s < SigCount; s++) begin
          longint model_value = model_sig[s][(point-SX_ALN_RX_LAT)%RingDepth];
          quiet = 1'b1;
          for (longint p = point - SX_ALN_RX_LAT - QuietSpan;
               p <= point - SX_ALN_RX_LAT + QuietSpan; p++)
            if (model_sig[s][p%RingDepth] != model_value) quiet = 1'b0;
          if (quiet && dut_sig[s][point%RingDepth] != model_value) begin
            report("status", bad_status, point, sig_rule(s),
                   $sformatf("%s: model %0d, actual %0d (line word %0d)", sig_name(s),
                             model_value, dut_sig[s][point%RingDepth],
                             pushed_ring[(point-SX_ALN_RX_LAT)%RingDepth] - 1));
            bad_status++;
          end
        end
      end

      done = pushed == total && at_edge > last_push_edge + SX_ALN_RX_LAT + QuietLag + QuietSpan;
      take_model_words(total);

      // The model alone then runs on idle words until its open superframe
      // closes, so every aligner word is compared.
      if (done) begin
        while (dut_data_q.size() > model_data_q.size() && drained < DrainWords) begin
          sx_m_rx_push('0, CtrlRxBypass, lof_frames);
          drained++;
          take_model_words(total);
        end
      end

      // Words in order
      while (dut_data_q.size() > 0 && model_data_q.size() > 0) begin
        actual = dut_data_q.pop_front();
        actual_sof = dut_sof_q.pop_front();
        actual_sfs = dut_sfs_q.pop_front();
        expected = model_data_q.pop_front();
        expected_sof = model_sof_q.pop_front();
        expected_sfs = model_sfs_q.pop_front();

        // Word 0 is built from the word before the first, which does not exist.
        if (compared != 0 && actual !== expected) begin
          report("data", bad_data, dut_edge[compared], RuleRxWord,
                 $sformatf("line word %0d\n  %s", compared, word_diff(expected, actual)));
          bad_data++;
        end
        if (actual_sof !== expected_sof || actual_sfs !== expected_sfs) begin
          report("sof", bad_sof, dut_edge[compared], RuleRxSof,
                 $sformatf("line word %0d: expected sof %0b sfs %0b, actual sof %0b sfs %0b",
                           compared, expected_sof, expected_sfs, actual_sof, actual_sfs));
          bad_sof++;
        end
        compared++;
      end
    end
    line_rx_valid = 1'b0;

    if (compared != total || received != total) begin
      $display("MISMATCH %s.drain %0d of %0d aligner words compared, %0d received", name,
               compared, total, received);
      bad_drain++;
    end

    // Superframe decisions word by word
    for (int w = 0; w < total; w++) begin
      if (dut_end[w]) begin
        if (dut_ok[w]) dut_passed++;
        else dut_flushed++;
      end
      if (model_end[w]) begin
        if (model_ok[w]) model_passed++;
        else model_flushed++;
      end
      if (dut_end[w] != model_end[w] || model_end[w] && dut_ok[w] != model_ok[w]) begin
        report("decision", bad_decision, dut_edge[w], RuleRxDecision,
               $sformatf("line word %0d: expected sf_end %0b sf_ok %0b, actual %0b %0b", w,
                         model_end[w], model_ok[w], dut_end[w], dut_ok[w]));
        bad_decision++;
      end
    end
    if (model_flushed != model_flushed_after[total-1]) begin
      $display("MISMATCH %s.decision CNT_FLUSHED %0d against %0d flushed superframes", name,
               model_flushed_after[total-1], model_flushed);
      bad_decision++;
    end

    $display("INFO %s %0d words compared, superframes ok %0d (model %0d)", name, compared,
             dut_passed, model_passed);
    $display("INFO %s superframes flushed %0d (model CNT_FLUSHED %0d)", name, dut_flushed,
             model_flushed_after[total-1]);
    $display("INFO %s model slips %0d, LOM %0d, OOF entries %0d, LOF rises %0d", name,
             model_now[SigSlips], model_now[SigLoms], model_now[SigOofEntries],
             model_now[SigLofRises]);
    unpaired += level_change[SigOof].size() + level_change[SigLof].size() +
        level_change[SigLock].size();
    $display("INFO %s level lag in edges: oof %0d to %0d, lof %0d to %0d, lock %0d to %0d", name,
             lag_min[SigOof], lag_max[SigOof], lag_min[SigLof], lag_max[SigLof], lag_min[SigLock],
             lag_max[SigLock]);
    $display("INFO %s %0d level changes without a partner", name, unpaired);

    finish_check("valid", bad_valid);
    finish_check("data", bad_data);
    finish_check("sof", bad_sof);
    finish_check("decision", bad_decision);
    finish_check("status", bad_status);
    finish_check("drain", bad_drain);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  initial begin
    sx_m_init(4);

    // Transmit
    run_tx_case("tx_full", SeedTxFull, PatFull, 0, 6, 1'b1, '{700, 1, 2, 2, 700, 0}, '{}, 0);
    run_tx_case("tx_cut", SeedTxCut, PatFull, 0, 4, 1'b1, '{0}, '{}, 5000);
    run_tx_case("tx_nominal", SeedTxNominal, PatNominal, SX_FRAME_WORDS, 4, 1'b1,
                '{2, 1, 700, 0}, '{SX_FRAME_WORDS + 1000}, 0);
    run_tx_case("tx_fourfive", SeedTxFourFive, PatFourFive, 0, 4, 1'b0, '{700, 700, 700, 0},
                '{3 * SX_FRAME_WORDS + 1, 6 * SX_FRAME_WORDS + 509}, 0);
    run_tx_case("tx_maxgap", SeedTxMaxGap, PatMaxGap, 0, 4, 1'b0, '{1, 2, 700, 0}, '{}, 0);
    run_tx_case("tx_wrap", SeedTxWrap, PatFull, 0, 65, 1'b1, '{0}, '{}, 0);

    // Receive, clean behind 2,000 garbage words
    clear_impairments();
    run_rx_case("rx_clean", SeedRxClean, PatFull, 0, 2000, 0.0, 3, 0, 17, 0);

    // Receive, reset inside a superframe
    run_rx_case("rx_cut", SeedRxCut, PatNominal, 5, 1, 0.0, 3, 0, 12, 4000);

    // Receive, a lost byte moves offset 0 back to 31
    clear_impairments();
    add_impairment(ImpDelete, 6, 6, 0);
    run_rx_case("rx_delete", SeedRxDelete, PatFull, 0, 1, 1.0e-3, 3, 0, 21, 0);

    // Receive, slips on each frame of a superframe in turn
    clear_impairments();
    add_impairment(ImpSlip, 9, 9, 0);
    add_impairment(ImpSlip, 14, 14, 0);
    add_impairment(ImpSlip, 19, 19, 0);
    add_impairment(ImpSlip, 24, 24, 0);
    add_impairment(ImpFasBits, 29, 29, 5);
    add_impairment(ImpFasBits, 33, 33, 6);
    add_impairment(ImpSlip, 37, 40, 0);
    add_impairment(ImpSlip, 45, 49, 0);
    add_impairment(ImpInsert, 60, 60, 0);
    run_rx_case("rx_slip", SeedRxSlip, PatNominal, 1, 1, 0.0, 3, 0, 73, 0);

    // Receive, FAS emulated in the payload and MFAS misses
    clear_impairments();
    add_impairment(ImpFakeLow, 0, 1, 0);
    add_impairment(ImpFakePayload, 10, 44, 0);
    add_impairment(ImpMfas, 20, 23, 0);
    add_impairment(ImpMfas, 30, 34, 0);
    run_rx_case("rx_emulation", SeedRxEmul, PatFourFive, 17, 1, 0.0, 3, 0, 45, 0);

    // Receive, channel errors, outages past and at the LOF threshold
    clear_impairments();
    add_impairment(ImpOutage, 12, 18, 0);
    add_impairment(ImpOutage, 30, 35, 0);
    add_impairment(ImpInsert, 44, 44, 0);
    run_rx_case("rx_lof", SeedRxLof, PatMaxGap, 31, 1, 1.0e-3, 3, 0, 57, 0);

    // Receive, MFAS wrap from 255 to 0 after a slip
    clear_impairments();
    add_impairment(ImpSlip, 7, 7, 0);
    run_rx_case("rx_wrap", SeedRxWrap, PatNominal, 9, 1, 1.0e-3, 3, 246, 23, 0);

    case_name = "bench";
    finish_check("assertions", sx_tb_assert_errors());
    $display("%0d passed, %0d failed", passed, failed);
    sx_tb_exit(failed != 0 ? 1 : 0);
    $finish;
  end

endmodule
