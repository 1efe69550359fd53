// =============================================================================
// sx_dat_bank.v : one data buffer macro and its port control
// =============================================================================

module sx_dat_bank #(
    parameter WORD_W = 256,
    parameter ROW_W  = 6,
    parameter BIT_W  = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              bank_rdout_req,
    input  wire [ ROW_W-1:0] bank_rdout_row,
    input  wire              bank_direct_req,
    input  wire [ ROW_W-1:0] bank_direct_row,
    input  wire [WORD_W-1:0] bank_direct_data,
    input  wire              bank_buffer_req,
    input  wire [ ROW_W-1:0] bank_buffer_row,
    input  wire [WORD_W-1:0] bank_buffer_data,
    input  wire              bank_flip_req,
    input  wire [ ROW_W-1:0] bank_flip_row,
    input  wire [ BIT_W-1:0] bank_flip_bit,
    output wire [WORD_W-1:0] bank_rdout_data,
    output wire              bank_flip_land,
    output wire              bank_flip_old
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // Port operations
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_IDLE = 3'd0;
  localparam [OP_W-1:0] OP_RDOUT = 3'd1;
  localparam [OP_W-1:0] OP_RDFLIP = 3'd2;
  localparam [OP_W-1:0] OP_WRDIRECT = 3'd3;
  localparam [OP_W-1:0] OP_WRBUFFER = 3'd4;
  localparam [OP_W-1:0] OP_WRFLIP = 3'd5;

  // Flip mask, decoded as two halves of the bit index
  localparam LOW_W = (BIT_W + 1) / 2;
  localparam LOW_SEL = 1 << LOW_W;
  localparam HIGH_SEL = WORD_W / LOW_SEL;
  localparam [BIT_W-1:0] LOW_MASK = LOW_SEL - 1;
  localparam [LOW_SEL-1:0] LOW_ONE = 1;
  localparam [HIGH_SEL-1:0] HIGH_ONE = 1;

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------

  reg [ OP_W-1:0] bank_op_q;
  reg [ROW_W-1:0] bank_row_q;
  reg [BIT_W-1:0] bank_bit_q;
  reg             bank_rdout_q;

  // Read-out never waits. A flip that loses the port to a read-out or a
  // stream write is dropped, and its write phase is dropped with it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_op_q    <= OP_IDLE;
      bank_row_q   <= {ROW_W{1'b0}};
      bank_bit_q   <= {BIT_W{1'b0}};
      bank_rdout_q <= 1'b0;
    end else begin
      bank_rdout_q <= (bank_op_q == OP_RDOUT);
      if (bank_rdout_req) begin
        bank_op_q  <= OP_RDOUT;
        bank_row_q <= bank_rdout_row;
      end else if (bank_direct_req) begin
        bank_op_q  <= OP_WRDIRECT;
        bank_row_q <= bank_direct_row;
      end else if (bank_buffer_req) begin
        bank_op_q  <= OP_WRBUFFER;
        bank_row_q <= bank_buffer_row;
      end else if (bank_op_q == OP_RDFLIP) begin
        bank_op_q <= OP_WRFLIP;
      end else if (bank_flip_req) begin
        bank_op_q  <= OP_RDFLIP;
        bank_row_q <= bank_flip_row;
        bank_bit_q <= bank_flip_bit;
      end else begin
        bank_op_q <= OP_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Macro
  // ---------------------------------------------------------------------------

  wire              bank_ce;
  wire              bank_we;
  wire [WORD_W-1:0] bank_flip_mask;
  wire [WORD_W-1:0] bank_rd_word;
  reg  [WORD_W-1:0] bank_wr_word;

  assign bank_ce = (bank_op_q != OP_IDLE);
  assign bank_we = (bank_op_q == OP_WRDIRECT) || (bank_op_q == OP_WRBUFFER) || (bank_op_q == OP_WRFLIP);

  // The mask is decoded from the bit register in the read cycle of the flip
  // and is only used in the write cycle that follows, when the bit register
  // still holds the same bit. Decoded from the register itself, the bit drove
  // more than 250 inputs and missed the clock by about 1 ns as mapped.
  reg [ LOW_SEL-1:0] bank_mask_low_q;
  reg [HIGH_SEL-1:0] bank_mask_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_mask_low_q  <= {LOW_SEL{1'b0}};
      bank_mask_high_q <= {HIGH_SEL{1'b0}};
    end else begin
      bank_mask_low_q  <= LOW_ONE << (bank_bit_q & LOW_MASK);
      bank_mask_high_q <= HIGH_ONE << (bank_bit_q >> LOW_W);
    end
  end

  genvar mask_bit;
  generate
    for (mask_bit = 0; mask_bit < WORD_W; mask_bit = mask_bit + 1) begin : g_mask
      assign bank_flip_mask[mask_bit] = bank_mask_high_q[mask_bit/LOW_SEL] &&
          bank_mask_low_q[mask_bit%LOW_SEL];
    end
  endgenerate

  // The flip write data comes straight from the macro output of the read in
  // the previous cycle. This path from clock to write data is the critical
  // one of the bank and must not gain logic.
  always @(*) begin
    case (bank_op_q)
      OP_WRFLIP:   bank_wr_word = bank_rd_word ^ bank_flip_mask;
      OP_WRBUFFER: bank_wr_word = bank_buffer_data;
      default:     bank_wr_word = bank_direct_data;
    endcase
  end

  sx_ram_sp #(
      .DEPTH (SX_DAT_MACRO_WORDS),
      .WIDTH (WORD_W),
      .ADDR_W(ROW_W)
  ) u_ram (
      .clk      (clk),
      .ram_en   (bank_ce),
      .ram_we   (bank_we),
      .ram_addr (bank_row_q),
      .ram_wdata(bank_wr_word),
      .ram_rdata(bank_rd_word)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  assign bank_rdout_data = bank_rd_word & {WORD_W{bank_rdout_q}};
  assign bank_flip_land  = (bank_op_q == OP_WRFLIP);
  assign bank_flip_old   = |(bank_rd_word & bank_flip_mask);

endmodule
