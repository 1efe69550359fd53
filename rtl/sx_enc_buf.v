// =============================================================================
// sx_enc_buf.v : constant-delay word buffer and valid timeline
// =============================================================================

module sx_enc_buf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enc_in_valid,
    input  wire [255:0] enc_in_data,
    input  wire         enc_in_sfs,
    input  wire         enc_in_fec_en,
    output wire         buf_out_valid,
    output wire         buf_out_sfs,
    output wire         buf_out_fec_en,
    output wire [255:0] buf_out_data
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // The timeline covers the delay less four registers: the input
  // register, the macro read, the read data register and the output register.
  localparam PIPE_STAGES = 4;
  localparam TL_DELAY = SX_ENC_DELAY - PIPE_STAGES;
  localparam TL_GROUP = 16;

  localparam TL_VALID = 0;
  localparam TL_SFS = 1;
  localparam TL_FEC_EN = 2;
  localparam TL_W = 3;

  localparam BUF_ADDR_W = 12;
  localparam BUF_MACROS = SX_ENC_MACROS;
  localparam BUF_MACRO_W = 4;
  localparam BUF_ROW_W = 8;
  localparam BUF_PAIR_MSB = BUF_ADDR_W - 1;
  localparam BUF_PAIR_LSB = BUF_ROW_W + 1;

  // ===========================================================================
  // Valid timeline
  // ===========================================================================

  wire [TL_W-1:0] tl_wdata;
  wire [TL_W-1:0] tl_rdata;

  assign tl_wdata[TL_VALID]  = enc_in_valid;
  assign tl_wdata[TL_SFS]    = enc_in_sfs;
  assign tl_wdata[TL_FEC_EN] = enc_in_fec_en;

  sx_dat_dly #(
      .WIDTH(TL_W),
      .DELAY(TL_DELAY),
      .GROUP(TL_GROUP)
  ) u_timeline (
      .clk    (clk),
      .rst_n  (rst_n),
      .dly_in (tl_wdata),
      .dly_out(tl_rdata)
  );

  wire rd_valid = tl_rdata[TL_VALID];

  assign buf_out_valid  = rd_valid;
  assign buf_out_sfs    = rd_valid && tl_rdata[TL_SFS];
  assign buf_out_fec_en = tl_rdata[TL_FEC_EN];

  // ===========================================================================
  // Pointers and write buffer
  // ===========================================================================

  reg [BUF_ADDR_W-1:0] buf_wr_ptr_q;
  reg [BUF_ADDR_W-1:0] buf_rd_ptr_q;
  reg buf_pend_valid_q;
  reg [BUF_ADDR_W-1:0] buf_pend_addr_q;
  reg [SX_WORD_BITS-1:0] buf_pend_data_q;

  wire [BUF_MACRO_W-1:0] wr_macro = {buf_wr_ptr_q[BUF_PAIR_MSB:BUF_PAIR_LSB], buf_wr_ptr_q[0]};
  wire [BUF_MACRO_W-1:0] rd_macro = {buf_rd_ptr_q[BUF_PAIR_MSB:BUF_PAIR_LSB], buf_rd_ptr_q[0]};
  wire [BUF_MACRO_W-1:0] pend_macro = {
    buf_pend_addr_q[BUF_PAIR_MSB:BUF_PAIR_LSB], buf_pend_addr_q[0]
  };

  // A word whose macro is being read waits one cycle in the write buffer.
  // The next read is on the other macro of the pair, so the buffered word
  // always drains in the following cycle.
  wire wr_blocked = enc_in_valid && rd_valid && (wr_macro == rd_macro);
  wire wr_direct = enc_in_valid && !wr_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q     <= {BUF_ADDR_W{1'b0}};
      buf_rd_ptr_q     <= {BUF_ADDR_W{1'b0}};
      buf_pend_valid_q <= 1'b0;
      buf_pend_addr_q  <= {BUF_ADDR_W{1'b0}};
    end else begin
      if (enc_in_valid) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + 1'b1;
      end
      if (rd_valid) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + 1'b1;
      end
      buf_pend_valid_q <= wr_blocked;
      if (wr_blocked) begin
        buf_pend_addr_q <= buf_wr_ptr_q;
      end
    end
  end

  // The buffered word is written in the cycle after it arrives, so the data
  // register loads every cycle. The pick flags copy the pending flag per
  // macro without reset, so that each maps to a strong flop for its 256 bits.
  // Both polarities are registered to keep an inverter off those nets.
  reg [BUF_MACROS-1:0] buf_pend_pick_q;
  reg [BUF_MACROS-1:0] buf_new_pick_q;

  integer pend_idx;
  always @(posedge clk) begin
    buf_pend_data_q <= enc_in_data;
    for (pend_idx = 0; pend_idx < BUF_MACROS; pend_idx = pend_idx + 1) begin
      buf_pend_pick_q[pend_idx] <= wr_blocked && (wr_macro == pend_idx[BUF_MACRO_W-1:0]);
      buf_new_pick_q[pend_idx]  <= !(wr_blocked && (wr_macro == pend_idx[BUF_MACRO_W-1:0]));
    end
  end

  // ===========================================================================
  // Macros
  // ===========================================================================

  wire [SX_WORD_BITS-1:0] macro_rdata[0:BUF_MACROS-1];

  genvar macro;
  generate
    for (macro = 0; macro < BUF_MACROS; macro = macro + 1) begin : g_macro
      localparam [BUF_MACRO_W-1:0] MACRO_ID = macro;

      wire rd_sel = rd_valid && (rd_macro == MACRO_ID);
      wire pend_sel = buf_pend_valid_q && (pend_macro == MACRO_ID);
      wire new_sel = wr_direct && (wr_macro == MACRO_ID);
      wire [SX_WORD_BITS-1:0] wr_data = ({SX_WORD_BITS{buf_pend_pick_q[macro]}} & buf_pend_data_q) |
          ({SX_WORD_BITS{buf_new_pick_q[macro]}} & enc_in_data);
      wire [BUF_ROW_W-1:0] ram_row = rd_sel ? buf_rd_ptr_q[BUF_ROW_W:1] :
          pend_sel ? buf_pend_addr_q[BUF_ROW_W:1] : buf_wr_ptr_q[BUF_ROW_W:1];

      sx_ram_sp #(
          .DEPTH (SX_ENC_MACRO_WORDS),
          .WIDTH (SX_WORD_BITS),
          .ADDR_W(BUF_ROW_W)
      ) u_macro (
          .clk      (clk),
          .ram_en   (rd_sel || pend_sel || new_sel),
          .ram_we   (pend_sel || new_sel),
          .ram_addr (ram_row),
          .ram_wdata(wr_data),
          .ram_rdata(macro_rdata[macro])
      );
    end
  endgenerate

  // ===========================================================================
  // Read data
  // ===========================================================================

  // One select flop per macro, without reset, because each steers 256 bits.
  // Idle cycles select nothing and read zero.
  reg [BUF_MACROS-1:0] buf_rd_pick_s2;
  reg [SX_WORD_BITS-1:0] buf_rd_data_s3;
  reg [SX_WORD_BITS-1:0] rd_gather;

  integer pick_idx;
  always @(posedge clk) begin
    for (pick_idx = 0; pick_idx < BUF_MACROS; pick_idx = pick_idx + 1) begin
      buf_rd_pick_s2[pick_idx] <= rd_valid && (rd_macro == pick_idx[BUF_MACRO_W-1:0]);
    end
  end

  integer gather_idx;
  always @(*) begin
    rd_gather = {SX_WORD_BITS{1'b0}};
    for (gather_idx = 0; gather_idx < BUF_MACROS; gather_idx = gather_idx + 1) begin
      rd_gather = rd_gather | ({SX_WORD_BITS{buf_rd_pick_s2[gather_idx]}} & macro_rdata[gather_idx]);
    end
  end

  always @(posedge clk) begin
    buf_rd_data_s3 <= rd_gather;
  end

  assign buf_out_data = buf_rd_data_s3;

endmodule
