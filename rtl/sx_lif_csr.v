// =============================================================================
// sx_lif_csr.v : line interface APB registers and counters
// =============================================================================

module sx_lif_csr (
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
    output wire        ctrl_scr_en,
    output wire        ctrl_descr_en,
    input  wire [ 3:0] lane_locked,
    input  wire [ 3:0] lane_active,
    input  wire [ 7:0] lane_id,
    input  wire [ 3:0] lane_loss,
    input  wire [ 3:0] lane_slip,
    input  wire [ 3:0] lane_bad_marker,
    input  wire [ 3:0] lane_inactive,
    input  wire [ 3:0] rxq_ovf,
    input  wire        dsk_aligned,
    input  wire [27:0] dsk_skew,
    input  wire        dsk_align_loss,
    input  wire        dsk_ovf,
    input  wire        dsk_dup,
    input  wire        dsk_fc_err,
    input  wire        rxm_data_mode,
    input  wire        tx_locked,
    input  wire        tx_running,
    input  wire        tx_lock_loss,
    input  wire        tx_underflow,
    input  wire        tx_overflow
);

  `include "sx_lif_params.vh"

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam DATA_W = 32;
  localparam ADDR_W = 12;
  localparam INDEX_W = 10;
  localparam LANES = SX_LIF_LANES;
  localparam SKEW_W = SX_LIF_SKEW_W;
  localparam SKEW_FIELD_W = 8;

  localparam [INDEX_W-1:0] REG_ID = 10'h000;
  localparam [INDEX_W-1:0] REG_CTRL = 10'h001;
  localparam [INDEX_W-1:0] REG_STATUS = 10'h002;
  localparam [INDEX_W-1:0] REG_LANE_MAP = 10'h003;
  localparam [INDEX_W-1:0] REG_SKEW = 10'h004;
  localparam [INDEX_W-1:0] REG_ALARM = 10'h005;
  localparam [INDEX_W-1:0] REG_CNT_ALIGN_LOSS = 10'h008;
  localparam [INDEX_W-1:0] REG_CNT_BAD_MARKER0 = 10'h00C;
  localparam [INDEX_W-1:0] REG_CNT_BAD_MARKER1 = 10'h00D;
  localparam [INDEX_W-1:0] REG_CNT_BAD_MARKER2 = 10'h00E;
  localparam [INDEX_W-1:0] REG_CNT_BAD_MARKER3 = 10'h00F;
  localparam [INDEX_W-1:0] REG_CNT_SLIP0 = 10'h010;
  localparam [INDEX_W-1:0] REG_CNT_SLIP1 = 10'h011;
  localparam [INDEX_W-1:0] REG_CNT_SLIP2 = 10'h012;
  localparam [INDEX_W-1:0] REG_CNT_SLIP3 = 10'h013;
  localparam [INDEX_W-1:0] REG_CNT_TX_UNDERFLOW = 10'h014;
  localparam [INDEX_W-1:0] REG_CNT_TX_OVERFLOW = 10'h015;

  localparam [DATA_W-1:0] ID_VALUE = 32'h53584C49;
  localparam CTRL_W = 2;
  localparam [CTRL_W-1:0] CTRL_RESET = 2'b11;
  localparam CTRL_TX_SCR_EN = 0;
  localparam CTRL_RX_DESCR_EN = 1;

  localparam ALARM_W = 23;
  localparam ALARM_LANE_LOSS = 0;
  localparam ALARM_LANE_INACTIVE = 4;
  localparam ALARM_LANE_SLIP = 8;
  localparam ALARM_RXQ_OVF = 12;
  localparam ALARM_ALIGN_LOSS = 16;
  localparam ALARM_DSK_OVF = 17;
  localparam ALARM_DUP_LANE = 18;
  localparam ALARM_FC_ERR = 19;
  localparam ALARM_TX_LOCK_LOSS = 20;
  localparam ALARM_TX_UNDERFLOW = 21;
  localparam ALARM_TX_OVERFLOW = 22;

  // Write targets, one select bit each
  localparam WSEL_W = 13;
  localparam WSEL_CTRL = 0;
  localparam WSEL_ALARM = 1;
  localparam WSEL_CNT_ALIGN_LOSS = 2;
  localparam WSEL_CNT_BAD_MARKER = 3;
  localparam WSEL_CNT_SLIP = 7;
  localparam WSEL_CNT_TX_UNDERFLOW = 11;
  localparam WSEL_CNT_TX_OVERFLOW = 12;

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------

  // The decode and the read data are registered in the first access cycle,
  // which is the wait state. The transfer completes in the second.
  wire               csr_access;
  wire               csr_first;
  wire               csr_done;
  wire [INDEX_W-1:0] csr_index;
  reg                csr_mapped;
  reg  [ WSEL_W-1:0] csr_wsel;

  assign csr_index = paddr[ADDR_W-1:2];

  always @* begin
    case (csr_index)
      REG_ID, REG_CTRL, REG_STATUS, REG_LANE_MAP, REG_SKEW, REG_ALARM, REG_CNT_ALIGN_LOSS,
          REG_CNT_BAD_MARKER0, REG_CNT_BAD_MARKER1, REG_CNT_BAD_MARKER2, REG_CNT_BAD_MARKER3,
          REG_CNT_SLIP0, REG_CNT_SLIP1, REG_CNT_SLIP2, REG_CNT_SLIP3, REG_CNT_TX_UNDERFLOW,
          REG_CNT_TX_OVERFLOW: begin
        csr_mapped = (paddr[1:0] == 2'b00);
      end
      default: begin
        csr_mapped = 1'b0;
      end
    endcase
  end

  always @* begin
    csr_wsel                        = {WSEL_W{1'b0}};
    csr_wsel[WSEL_CTRL]             = (csr_index == REG_CTRL);
    csr_wsel[WSEL_ALARM]            = (csr_index == REG_ALARM);
    csr_wsel[WSEL_CNT_ALIGN_LOSS]   = (csr_index == REG_CNT_ALIGN_LOSS);
    csr_wsel[WSEL_CNT_BAD_MARKER+0] = (csr_index == REG_CNT_BAD_MARKER0);
    csr_wsel[WSEL_CNT_BAD_MARKER+1] = (csr_index == REG_CNT_BAD_MARKER1);
    csr_wsel[WSEL_CNT_BAD_MARKER+2] = (csr_index == REG_CNT_BAD_MARKER2);
    csr_wsel[WSEL_CNT_BAD_MARKER+3] = (csr_index == REG_CNT_BAD_MARKER3);
    csr_wsel[WSEL_CNT_SLIP+0]       = (csr_index == REG_CNT_SLIP0);
    csr_wsel[WSEL_CNT_SLIP+1]       = (csr_index == REG_CNT_SLIP1);
    csr_wsel[WSEL_CNT_SLIP+2]       = (csr_index == REG_CNT_SLIP2);
    csr_wsel[WSEL_CNT_SLIP+3]       = (csr_index == REG_CNT_SLIP3);
    csr_wsel[WSEL_CNT_TX_UNDERFLOW] = (csr_index == REG_CNT_TX_UNDERFLOW);
    csr_wsel[WSEL_CNT_TX_OVERFLOW]  = (csr_index == REG_CNT_TX_OVERFLOW);
  end

  reg              csr_ready_q;
  reg              csr_slverr_q;
  reg [DATA_W-1:0] csr_rdata_q;
  reg [WSEL_W-1:0] csr_wsel_q;
  reg [DATA_W-1:0] csr_rdata;

  assign csr_access = psel && penable;
  assign csr_first  = csr_access && !csr_ready_q;
  assign csr_done   = csr_access && csr_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_q  <= 1'b0;
      csr_slverr_q <= 1'b0;
      csr_rdata_q  <= {DATA_W{1'b0}};
      csr_wsel_q   <= {WSEL_W{1'b0}};
    end else begin
      csr_ready_q  <= csr_first;
      csr_slverr_q <= csr_first && !csr_mapped;
      csr_rdata_q  <= (csr_first && !pwrite && csr_mapped) ? csr_rdata : {DATA_W{1'b0}};
      csr_wsel_q   <= (csr_first && pwrite && csr_mapped) ? csr_wsel : {WSEL_W{1'b0}};
    end
  end

  // Write strobes of the completing transfer
  wire [WSEL_W-1:0] csr_wr;

  assign csr_wr = csr_wsel_q & {WSEL_W{csr_done}};

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  reg [CTRL_W-1:0] csr_ctrl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ctrl_q <= CTRL_RESET;
    end else if (csr_wr[WSEL_CTRL]) begin
      csr_ctrl_q <= pwdata[CTRL_W-1:0];
    end
  end

  assign ctrl_scr_en   = csr_ctrl_q[CTRL_TX_SCR_EN];
  assign ctrl_descr_en = csr_ctrl_q[CTRL_RX_DESCR_EN];

  // ---------------------------------------------------------------------------
  // Alarms
  // ---------------------------------------------------------------------------

  reg  [ALARM_W-1:0] csr_alarm_q;
  wire [ALARM_W-1:0] csr_alarm_set;
  wire [ALARM_W-1:0] csr_alarm_clear;

  assign csr_alarm_set[ALARM_LANE_LOSS+:LANES] = lane_loss;
  assign csr_alarm_set[ALARM_LANE_INACTIVE+:LANES] = lane_inactive;
  assign csr_alarm_set[ALARM_LANE_SLIP+:LANES] = lane_slip;
  assign csr_alarm_set[ALARM_RXQ_OVF+:LANES] = rxq_ovf;
  assign csr_alarm_set[ALARM_ALIGN_LOSS] = dsk_align_loss;
  assign csr_alarm_set[ALARM_DSK_OVF] = dsk_ovf;
  assign csr_alarm_set[ALARM_DUP_LANE] = dsk_dup;
  assign csr_alarm_set[ALARM_FC_ERR] = dsk_fc_err;
  assign csr_alarm_set[ALARM_TX_LOCK_LOSS] = tx_lock_loss;
  assign csr_alarm_set[ALARM_TX_UNDERFLOW] = tx_underflow;
  assign csr_alarm_set[ALARM_TX_OVERFLOW] = tx_overflow;

  assign csr_alarm_clear = csr_wr[WSEL_ALARM] ? pwdata[ALARM_W-1:0] : {ALARM_W{1'b0}};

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

  wire [DATA_W-1:0] csr_cnt_align_loss;
  wire [DATA_W-1:0] csr_cnt_bad_marker   [0:LANES-1];
  wire [DATA_W-1:0] csr_cnt_slip         [0:LANES-1];
  wire [DATA_W-1:0] csr_cnt_tx_underflow;
  wire [DATA_W-1:0] csr_cnt_tx_overflow;

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_align_loss (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(dsk_align_loss),
      .cnt_clear    (csr_wr[WSEL_CNT_ALIGN_LOSS]),
      .cnt_value    (csr_cnt_align_loss)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_cnt

      sx_csr_cnt #(
          .INC_W(1)
      ) u_cnt_bad_marker (
          .clk          (clk),
          .rst_n        (rst_n),
          .cnt_increment(lane_bad_marker[lane]),
          .cnt_clear    (csr_wr[WSEL_CNT_BAD_MARKER+lane]),
          .cnt_value    (csr_cnt_bad_marker[lane])
      );

      sx_csr_cnt #(
          .INC_W(1)
      ) u_cnt_slip (
          .clk          (clk),
          .rst_n        (rst_n),
          .cnt_increment(lane_slip[lane]),
          .cnt_clear    (csr_wr[WSEL_CNT_SLIP+lane]),
          .cnt_value    (csr_cnt_slip[lane])
      );

    end
  endgenerate

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_tx_underflow (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(tx_underflow),
      .cnt_clear    (csr_wr[WSEL_CNT_TX_UNDERFLOW]),
      .cnt_value    (csr_cnt_tx_underflow)
  );

  sx_csr_cnt #(
      .INC_W(1)
  ) u_cnt_tx_overflow (
      .clk          (clk),
      .rst_n        (rst_n),
      .cnt_increment(tx_overflow),
      .cnt_clear    (csr_wr[WSEL_CNT_TX_OVERFLOW]),
      .cnt_value    (csr_cnt_tx_overflow)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  wire [DATA_W-1:0] csr_status;
  wire [DATA_W-1:0] csr_skew;

  assign csr_status = {
    20'd0, lane_active, lane_locked, tx_running, tx_locked, rxm_data_mode, dsk_aligned
  };

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_skew_field
      assign csr_skew[lane*SKEW_FIELD_W+:SKEW_FIELD_W] = {
        {(SKEW_FIELD_W - SKEW_W) {1'b0}}, dsk_skew[lane*SKEW_W+:SKEW_W]
      };
    end
  endgenerate

  always @* begin
    case (csr_index)
      REG_ID:               csr_rdata = ID_VALUE;
      REG_CTRL:             csr_rdata = {{(DATA_W - CTRL_W) {1'b0}}, csr_ctrl_q};
      REG_STATUS:           csr_rdata = csr_status;
      REG_LANE_MAP:         csr_rdata = {24'd0, lane_id};
      REG_SKEW:             csr_rdata = csr_skew;
      REG_ALARM:            csr_rdata = {{(DATA_W - ALARM_W) {1'b0}}, csr_alarm_q};
      REG_CNT_ALIGN_LOSS:   csr_rdata = csr_cnt_align_loss;
      REG_CNT_BAD_MARKER0:  csr_rdata = csr_cnt_bad_marker[0];
      REG_CNT_BAD_MARKER1:  csr_rdata = csr_cnt_bad_marker[1];
      REG_CNT_BAD_MARKER2:  csr_rdata = csr_cnt_bad_marker[2];
      REG_CNT_BAD_MARKER3:  csr_rdata = csr_cnt_bad_marker[3];
      REG_CNT_SLIP0:        csr_rdata = csr_cnt_slip[0];
      REG_CNT_SLIP1:        csr_rdata = csr_cnt_slip[1];
      REG_CNT_SLIP2:        csr_rdata = csr_cnt_slip[2];
      REG_CNT_SLIP3:        csr_rdata = csr_cnt_slip[3];
      REG_CNT_TX_UNDERFLOW: csr_rdata = csr_cnt_tx_underflow;
      REG_CNT_TX_OVERFLOW:  csr_rdata = csr_cnt_tx_overflow;
      default:              csr_rdata = {DATA_W{1'b0}};
    endcase
  end

  // Read data and error are driven only in the completing cycle
  assign prdata  = csr_rdata_q;
  assign pready  = csr_ready_q;
  assign pslverr = csr_slverr_q;

endmodule
