// =============================================================================
// sx_csr.v : APB register block, alarms and counters
// =============================================================================

module sx_csr #(
    parameter ITERATIONS  = 4,
    parameter DEC_ENGINES = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    // Bits above the widest register field are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        csr_tx_fec_en,
    output wire        csr_rx_bypass,
    output wire [15:0] csr_lof_frames,
    input  wire        aln_rx_oof,
    input  wire        aln_rx_lof,
    input  wire        aln_rx_mfas_lock,
    input  wire        aln_rx_slip,
    input  wire        aln_rx_lom,
    input  wire        aln_tx_framed,
    input  wire        aln_tx_sof_err,
    input  wire        enc_tx_late,
    input  wire [ 4:0] itr_drop_cnt,
    input  wire        itr_skip,
    input  wire        itr_scan_valid,
    input  wire [ 9:0] itr_uncorr_h,
    input  wire [ 9:0] itr_uncorr_s,
    input  wire        itr_decoded,
    input  wire        itr_flushed,
    input  wire [31:0] dat_done_valid,
    input  wire [31:0] dat_done_code,
    input  wire [31:0] dat_done_old
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam DATA_W = 32;
  localparam ADDR_W = 12;
  localparam INDEX_W = 10;

  localparam [INDEX_W-1:0] REG_ID = 10'h000;
  localparam [INDEX_W-1:0] REG_CONFIG = 10'h001;
  localparam [INDEX_W-1:0] REG_CTRL = 10'h002;
  localparam [INDEX_W-1:0] REG_LOF_FRAMES = 10'h003;
  localparam [INDEX_W-1:0] REG_STATUS = 10'h004;
  localparam [INDEX_W-1:0] REG_ALARM = 10'h005;
  localparam [INDEX_W-1:0] REG_CNT_H_ONES = 10'h008;
  localparam [INDEX_W-1:0] REG_CNT_H_ZEROS = 10'h009;
  localparam [INDEX_W-1:0] REG_CNT_S_ONES = 10'h00A;
  localparam [INDEX_W-1:0] REG_CNT_S_ZEROS = 10'h00B;
  localparam [INDEX_W-1:0] REG_CNT_H_UNCORR = 10'h00C;
  localparam [INDEX_W-1:0] REG_CNT_S_UNCORR = 10'h00D;
  localparam [INDEX_W-1:0] REG_CNT_DROPPED = 10'h00E;
  localparam [INDEX_W-1:0] REG_CNT_SKIPPED = 10'h00F;
  localparam [INDEX_W-1:0] REG_CNT_FLUSHED = 10'h010;
  localparam [INDEX_W-1:0] REG_CNT_DECODED = 10'h011;
  localparam [INDEX_W-1:0] REG_CNT_TX_LATE = 10'h012;

  localparam [DATA_W-1:0] ID_VALUE = 32'h53584643;
  localparam CTRL_W = 2;
  localparam [CTRL_W-1:0] CTRL_RESET = 2'b01;
  localparam CTRL_TX_FEC_EN = 0;
  localparam CTRL_RX_BYPASS = 1;
  localparam LOF_W = 16;
  localparam [LOF_W-1:0] LOF_FRAMES_RESET = 16'h0A09;
  localparam CONFIG_FIELD_W = 4;

  localparam ALARM_W = 10;
  localparam ALARM_OOF = 0;
  localparam ALARM_LOF = 1;
  localparam ALARM_LOM = 2;
  localparam ALARM_SLIP = 3;
  localparam ALARM_FLUSH = 4;
  localparam ALARM_TX_SOF = 5;
  localparam ALARM_DROP = 6;
  localparam ALARM_SKIP = 7;
  localparam ALARM_UNCORR = 8;
  localparam ALARM_TX_LATE = 9;

  localparam LANES = 32;
  localparam LANE_CNT_W = 6;
  localparam DROP_W = 5;
  localparam UNCORR_W = 10;

  function [LANE_CNT_W-1:0] popcount_lanes;
    input [LANES-1:0] lanes;
    integer i;
    begin
      popcount_lanes = {LANE_CNT_W{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        popcount_lanes = popcount_lanes + {{(LANE_CNT_W - 1) {1'b0}}, lanes[i]};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------

  // The bus pins reach only this decode, which is registered at the first
  // edge of the access phase. The transfer completes at the second edge,
  // when pready is high, so every strobe below comes from a flop. The master
  // holds paddr, pwrite and pwdata through the wait state, as APB requires.
  localparam WRITE_REGS = 14;
  localparam SEL_CTRL = 0;
  localparam SEL_LOF_FRAMES = 1;
  localparam SEL_ALARM = 2;
  localparam SEL_CNT_H_ONES = 3;
  localparam SEL_CNT_H_ZEROS = 4;
  localparam SEL_CNT_S_ONES = 5;
  localparam SEL_CNT_S_ZEROS = 6;
  localparam SEL_CNT_H_UNCORR = 7;
  localparam SEL_CNT_S_UNCORR = 8;
  localparam SEL_CNT_DROPPED = 9;
  localparam SEL_CNT_SKIPPED = 10;
  localparam SEL_CNT_FLUSHED = 11;
  localparam SEL_CNT_DECODED = 12;
  localparam SEL_CNT_TX_LATE = 13;

  wire                  csr_first;
  wire [   INDEX_W-1:0] csr_index;
  reg                   csr_mapped;
  reg  [WRITE_REGS-1:0] csr_write_sel;

  reg                   csr_ready_q;
  reg                   csr_read_q;
  reg                   csr_error_q;
  reg  [   INDEX_W-1:0] csr_index_q;
  reg  [WRITE_REGS-1:0] csr_write_q;

  assign csr_first = psel && penable && !csr_ready_q;
  assign csr_index = paddr[ADDR_W-1:2];

  always @* begin
    case (csr_index)
      REG_ID, REG_CONFIG, REG_CTRL, REG_LOF_FRAMES, REG_STATUS, REG_ALARM, REG_CNT_H_ONES,
          REG_CNT_H_ZEROS, REG_CNT_S_ONES, REG_CNT_S_ZEROS, REG_CNT_H_UNCORR, REG_CNT_S_UNCORR,
          REG_CNT_DROPPED, REG_CNT_SKIPPED, REG_CNT_FLUSHED, REG_CNT_DECODED, REG_CNT_TX_LATE: begin
        csr_mapped = (paddr[1:0] == 2'b00);
      end
      default: begin
        csr_mapped = 1'b0;
      end
    endcase
  end

  always @* begin
    csr_write_sel                   = {WRITE_REGS{1'b0}};
    csr_write_sel[SEL_CTRL]         = (csr_index == REG_CTRL);
    csr_write_sel[SEL_LOF_FRAMES]   = (csr_index == REG_LOF_FRAMES);
    csr_write_sel[SEL_ALARM]        = (csr_index == REG_ALARM);
    csr_write_sel[SEL_CNT_H_ONES]   = (csr_index == REG_CNT_H_ONES);
    csr_write_sel[SEL_CNT_H_ZEROS]  = (csr_index == REG_CNT_H_ZEROS);
    csr_write_sel[SEL_CNT_S_ONES]   = (csr_index == REG_CNT_S_ONES);
    csr_write_sel[SEL_CNT_S_ZEROS]  = (csr_index == REG_CNT_S_ZEROS);
    csr_write_sel[SEL_CNT_H_UNCORR] = (csr_index == REG_CNT_H_UNCORR);
    csr_write_sel[SEL_CNT_S_UNCORR] = (csr_index == REG_CNT_S_UNCORR);
    csr_write_sel[SEL_CNT_DROPPED]  = (csr_index == REG_CNT_DROPPED);
    csr_write_sel[SEL_CNT_SKIPPED]  = (csr_index == REG_CNT_SKIPPED);
    csr_write_sel[SEL_CNT_FLUSHED]  = (csr_index == REG_CNT_FLUSHED);
    csr_write_sel[SEL_CNT_DECODED]  = (csr_index == REG_CNT_DECODED);
    csr_write_sel[SEL_CNT_TX_LATE]  = (csr_index == REG_CNT_TX_LATE);
  end

  // Strobes are high only in the second cycle of the access phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_q <= 1'b0;
      csr_read_q  <= 1'b0;
      csr_error_q <= 1'b0;
      csr_index_q <= {INDEX_W{1'b0}};
      csr_write_q <= {WRITE_REGS{1'b0}};
    end else begin
      csr_ready_q <= csr_first;
      csr_read_q  <= csr_first && !pwrite && csr_mapped;
      csr_error_q <= csr_first && !csr_mapped;
      if (csr_first) begin
        csr_index_q <= csr_index;
      end
      csr_write_q <= (csr_first && pwrite && csr_mapped) ? csr_write_sel : {WRITE_REGS{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  reg [CTRL_W-1:0] csr_ctrl_q;
  reg [ LOF_W-1:0] csr_lof_frames_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ctrl_q       <= CTRL_RESET;
      csr_lof_frames_q <= LOF_FRAMES_RESET;
    end else begin
      if (csr_write_q[SEL_CTRL]) begin
        csr_ctrl_q <= pwdata[CTRL_W-1:0];
      end
      if (csr_write_q[SEL_LOF_FRAMES]) begin
        csr_lof_frames_q <= pwdata[LOF_W-1:0];
      end
    end
  end

  // Unit copies
  // Each receiving unit has its own copy, written at the same edge as the
  // register, so the unit's load sits on a flop that drives nothing else.
  // Every always block of this section and the one above carries keep,
  // because Yosys merges an unmarked copy into a marked one.
  reg             csr_enc_fec_en_q;
  reg             csr_rxc_bypass_q;
  reg [LOF_W-1:0] csr_aln_lof_frames_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enc_fec_en_q <= CTRL_RESET[CTRL_TX_FEC_EN];
    end else if (csr_write_q[SEL_CTRL]) begin
      csr_enc_fec_en_q <= pwdata[CTRL_TX_FEC_EN];
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_rxc_bypass_q <= CTRL_RESET[CTRL_RX_BYPASS];
    end else if (csr_write_q[SEL_CTRL]) begin
      csr_rxc_bypass_q <= pwdata[CTRL_RX_BYPASS];
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_aln_lof_frames_q <= LOF_FRAMES_RESET;
    end else if (csr_write_q[SEL_LOF_FRAMES]) begin
      csr_aln_lof_frames_q <= pwdata[LOF_W-1:0];
    end
  end

  assign csr_tx_fec_en  = csr_enc_fec_en_q;
  assign csr_rx_bypass  = csr_rxc_bypass_q;
  assign csr_lof_frames = csr_aln_lof_frames_q;

  // ---------------------------------------------------------------------------
  // Alarms
  // ---------------------------------------------------------------------------

  reg  [ALARM_W-1:0] csr_alarm_q;
  wire [ALARM_W-1:0] csr_alarm_set;
  wire [ALARM_W-1:0] csr_alarm_clear;

  // OOF and LOF alarms take the rising edge of the state. OOF is high out of
  // reset, so its history flop resets high to keep reset from raising it.
  reg csr_oof_q;
  reg csr_lof_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_oof_q <= 1'b1;
      csr_lof_q <= 1'b0;
    end else begin
      csr_oof_q <= aln_rx_oof;
      csr_lof_q <= aln_rx_lof;
    end
  end

  assign csr_alarm_set[ALARM_OOF] = aln_rx_oof && !csr_oof_q;
  assign csr_alarm_set[ALARM_LOF] = aln_rx_lof && !csr_lof_q;
  assign csr_alarm_set[ALARM_LOM] = aln_rx_lom;
  assign csr_alarm_set[ALARM_SLIP] = aln_rx_slip;
  assign csr_alarm_set[ALARM_FLUSH] = itr_flushed;
  assign csr_alarm_set[ALARM_TX_SOF] = aln_tx_sof_err;
  assign csr_alarm_set[ALARM_DROP] = (itr_drop_cnt != {DROP_W{1'b0}});
  assign csr_alarm_set[ALARM_SKIP] = itr_skip;
  assign csr_alarm_set[ALARM_UNCORR] = itr_scan_valid &&
      ((itr_uncorr_h != {UNCORR_W{1'b0}}) || (itr_uncorr_s != {UNCORR_W{1'b0}}));
  assign csr_alarm_set[ALARM_TX_LATE] = enc_tx_late;

  assign csr_alarm_clear = pwdata[ALARM_W-1:0] & {ALARM_W{csr_write_q[SEL_ALARM]}};

  // set wins over clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_alarm_q <= {ALARM_W{1'b0}};
    end else begin
      csr_alarm_q <= (csr_alarm_q & ~csr_alarm_clear) | csr_alarm_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  wire [   LANES-1:0] csr_flip_h_ones;
  wire [   LANES-1:0] csr_flip_h_zeros;
  wire [   LANES-1:0] csr_flip_s_ones;
  wire [   LANES-1:0] csr_flip_s_zeros;
  wire [UNCORR_W-1:0] csr_uncorr_h;
  wire [UNCORR_W-1:0] csr_uncorr_s;

  wire [  DATA_W-1:0] csr_cnt_h_ones;
  wire [  DATA_W-1:0] csr_cnt_h_zeros;
  wire [  DATA_W-1:0] csr_cnt_s_ones;
  wire [  DATA_W-1:0] csr_cnt_s_zeros;
  wire [  DATA_W-1:0] csr_cnt_h_uncorr;
  wire [  DATA_W-1:0] csr_cnt_s_uncorr;
  wire [  DATA_W-1:0] csr_cnt_dropped;
  wire [  DATA_W-1:0] csr_cnt_skipped;
  wire [  DATA_W-1:0] csr_cnt_flushed;
  wire [  DATA_W-1:0] csr_cnt_decoded;
  wire [  DATA_W-1:0] csr_cnt_tx_late;

  assign csr_flip_h_ones = dat_done_valid & ~dat_done_code & dat_done_old;
  assign csr_flip_h_zeros = dat_done_valid & ~dat_done_code & ~dat_done_old;
  assign csr_flip_s_ones = dat_done_valid & dat_done_code & dat_done_old;
  assign csr_flip_s_zeros = dat_done_valid & dat_done_code & ~dat_done_old;
  assign csr_uncorr_h = itr_scan_valid ? itr_uncorr_h : {UNCORR_W{1'b0}};
  assign csr_uncorr_s = itr_scan_valid ? itr_uncorr_s : {UNCORR_W{1'b0}};

  sx_csr_cnt #(
      .INC_W(LANE_CNT_W)
  ) u_cnt_h_ones (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(popcount_lanes(csr_flip_h_ones)),
      .cnt_clear    (csr_write_q[SEL_CNT_H_ONES]),
      .cnt_value    (csr_cnt_h_ones)
  );

  sx_csr_cnt #(
      .INC_W(LANE_CNT_W)
  ) u_cnt_h_zeros (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(popcount_lanes(csr_flip_h_zeros)),
      .cnt_clear    (csr_write_q[SEL_CNT_H_ZEROS]),
      .cnt_value    (csr_cnt_h_zeros)
  );

  sx_csr_cnt #(
      .INC_W(LANE_CNT_W)
  ) u_cnt_s_ones (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(popcount_lanes(csr_flip_s_ones)),
      .cnt_clear    (csr_write_q[SEL_CNT_S_ONES]),
      .cnt_value    (csr_cnt_s_ones)
  );

  sx_csr_cnt #(
      .INC_W(LANE_CNT_W)
  ) u_cnt_s_zeros (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(popcount_lanes(csr_flip_s_zeros)),
      .cnt_clear    (csr_write_q[SEL_CNT_S_ZEROS]),
      .cnt_value    (csr_cnt_s_zeros)
  );

  sx_csr_cnt #(
      .INC_W(UNCORR_W)
  ) u_cnt_h_uncorr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(csr_uncorr_h),
      .cnt_clear    (csr_write_q[SEL_CNT_H_UNCORR]),
      .cnt_value    (csr_cnt_h_uncorr)
  );

  sx_csr_cnt #(
      .INC_W(UNCORR_W)
  ) u_cnt_s_uncorr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(csr_uncorr_s),
      .cnt_clear    (csr_write_q[SEL_CNT_S_UNCORR]),
      .cnt_value    (csr_cnt_s_uncorr)
  );

  sx_csr_cnt #(
      .INC_W(DROP_W)
  ) u_cnt_dropped (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(itr_drop_cnt),
      .cnt_clear    (csr_write_q[SEL_CNT_DROPPED]),
      .cnt_value    (csr_cnt_dropped)
  );

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_skipped (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(itr_skip),
      .cnt_clear    (csr_write_q[SEL_CNT_SKIPPED]),
      .cnt_value    (csr_cnt_skipped)
  );

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_flushed (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(itr_flushed),
      .cnt_clear    (csr_write_q[SEL_CNT_FLUSHED]),
      .cnt_value    (csr_cnt_flushed)
  );

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_decoded (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(itr_decoded),
      .cnt_clear    (csr_write_q[SEL_CNT_DECODED]),
      .cnt_value    (csr_cnt_decoded)
  );

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_tx_late (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(enc_tx_late),
      .cnt_clear    (csr_write_q[SEL_CNT_TX_LATE]),
      .cnt_value    (csr_cnt_tx_late)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  localparam [CONFIG_FIELD_W-1:0] CONFIG_ITERATIONS = ITERATIONS;
  localparam [CONFIG_FIELD_W-1:0] CONFIG_DEC_ENGINES = DEC_ENGINES;

  reg [DATA_W-1:0] csr_rdata;

  always @* begin
    case (csr_index_q)
      REG_ID: csr_rdata = ID_VALUE;
      REG_CONFIG: csr_rdata = {24'd0, CONFIG_DEC_ENGINES, CONFIG_ITERATIONS};
      REG_CTRL: csr_rdata = {30'd0, csr_ctrl_q};
      REG_LOF_FRAMES: csr_rdata = {16'd0, csr_lof_frames_q};
      REG_STATUS: csr_rdata = {28'd0, aln_tx_framed, aln_rx_mfas_lock, aln_rx_lof, aln_rx_oof};
      REG_ALARM: csr_rdata = {{(DATA_W - ALARM_W) {1'b0}}, csr_alarm_q};
      REG_CNT_H_ONES: csr_rdata = csr_cnt_h_ones;
      REG_CNT_H_ZEROS: csr_rdata = csr_cnt_h_zeros;
      REG_CNT_S_ONES: csr_rdata = csr_cnt_s_ones;
      REG_CNT_S_ZEROS: csr_rdata = csr_cnt_s_zeros;
      REG_CNT_H_UNCORR: csr_rdata = csr_cnt_h_uncorr;
      REG_CNT_S_UNCORR: csr_rdata = csr_cnt_s_uncorr;
      REG_CNT_DROPPED: csr_rdata = csr_cnt_dropped;
      REG_CNT_SKIPPED: csr_rdata = csr_cnt_skipped;
      REG_CNT_FLUSHED: csr_rdata = csr_cnt_flushed;
      REG_CNT_DECODED: csr_rdata = csr_cnt_decoded;
      REG_CNT_TX_LATE: csr_rdata = csr_cnt_tx_late;
      default: csr_rdata = {DATA_W{1'b0}};
    endcase
  end

  assign prdata  = csr_rdata & {DATA_W{csr_read_q}};
  assign pready  = csr_ready_q;
  assign pslverr = csr_error_q;

endmodule
