// =============================================================================
// sx_dat_bank_word_chk.sv : macro words after stream writes and flips
// =============================================================================

module sx_dat_bank_word_chk #(
    parameter WORD_W = 256,
    parameter ROW_W  = 6,
    parameter BIT_W  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              bank_rdout_req,
    input logic [ ROW_W-1:0] bank_rdout_row,
    input logic              bank_direct_req,
    input logic [ ROW_W-1:0] bank_direct_row,
    input logic [WORD_W-1:0] bank_direct_data,
    input logic              bank_buffer_req,
    input logic [ ROW_W-1:0] bank_buffer_row,
    input logic [WORD_W-1:0] bank_buffer_data,
    input logic              bank_flip_req,
    input logic [ ROW_W-1:0] bank_flip_row,
    input logic [ BIT_W-1:0] bank_flip_bit,
    input logic [WORD_W-1:0] bank_rdout_data,
    input logic              bank_flip_land
);

  // verilog_format: off
  localparam int ROWS = 1 << ROW_W;
  // A stream write takes its data one cycle after the request, a flip
  // inverts its bit two cycles after its read, and a read-out returns two
  // cycles after its request the word as it was after the request edge.
  localparam int FLIP_LAT = 2;
  // verilog_format: on

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Shadow words
  // ===========================================================================

  // A word is known once the stream has written it after reset
  logic [  WORD_W-1:0] shadow_word    [    ROWS];
  logic                shadow_known   [    ROWS];
  logic                direct_q;
  logic                buffer_q;
  logic [   ROW_W-1:0] direct_row_q;
  logic [   ROW_W-1:0] buffer_row_q;
  logic [FLIP_LAT-1:0] flip_q;
  logic [   ROW_W-1:0] flip_row_q     [FLIP_LAT];
  logic [   BIT_W-1:0] flip_bit_q     [FLIP_LAT];
  logic                rdout_q;
  logic [   ROW_W-1:0] rdout_row_q;
  logic                expect_valid_q;
  logic [  WORD_W-1:0] expect_word_q;

  // The shadow is private to this process and updated in place after the
  // read-out has taken the word of the previous edge
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < ROWS; row++) shadow_known[row] = 1'b0;
      direct_q       <= 1'b0;
      buffer_q       <= 1'b0;
      flip_q         <= '0;
      rdout_q        <= 1'b0;
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= rdout_q && shadow_known[rdout_row_q];
      expect_word_q  <= shadow_word[rdout_row_q];

      if (direct_q) begin
        shadow_word[direct_row_q]  = bank_direct_data;
        shadow_known[direct_row_q] = 1'b1;
      end
      if (buffer_q) begin
        shadow_word[buffer_row_q]  = bank_buffer_data;
        shadow_known[buffer_row_q] = 1'b1;
      end
      if (flip_q[FLIP_LAT-1]) begin
        shadow_word[flip_row_q[FLIP_LAT-1]][flip_bit_q[FLIP_LAT-1]] =
            !shadow_word[flip_row_q[FLIP_LAT-1]][flip_bit_q[FLIP_LAT-1]];
      end

      direct_q      <= bank_direct_req;
      direct_row_q  <= bank_direct_row;
      buffer_q      <= bank_buffer_req;
      buffer_row_q  <= bank_buffer_row;
      flip_q        <= {flip_q[FLIP_LAT-2:0], bank_flip_req};
      flip_row_q[0] <= bank_flip_row;
      flip_bit_q[0] <= bank_flip_bit;
      for (int step = 1; step < FLIP_LAT; step++) begin
        flip_row_q[step] <= flip_row_q[step-1];
        flip_bit_q[step] <= flip_bit_q[step-1];
      end
      rdout_q     <= bank_rdout_req;
      rdout_row_q <= bank_rdout_row;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A read-out returns the last stream write with every landed flip applied
  a_bank_word :
  assert property (expect_valid_q |-> bank_rdout_data == expect_word_q)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_bank_word: read-out of row %0d differs from the written word with its flips",
           $past(rdout_row_q));
  end

  // A flip is written, and reported, two cycles after its read
  a_bank_flip_land :
  assert property (bank_flip_req |-> ##FLIP_LAT bank_flip_land)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_bank_flip_land: flip not written two cycles after its read");
  end

endmodule

bind sx_dat_bank sx_dat_bank_word_chk #(
    .WORD_W(WORD_W),
    .ROW_W (ROW_W),
    .BIT_W (BIT_W)
) u_sx_dat_bank_word_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bank_rdout_req  (bank_rdout_req),
    .bank_rdout_row  (bank_rdout_row),
    .bank_direct_req (bank_direct_req),
    .bank_direct_row (bank_direct_row),
    .bank_direct_data(bank_direct_data),
    .bank_buffer_req (bank_buffer_req),
    .bank_buffer_row (bank_buffer_row),
    .bank_buffer_data(bank_buffer_data),
    .bank_flip_req   (bank_flip_req),
    .bank_flip_row   (bank_flip_row),
    .bank_flip_bit   (bank_flip_bit),
    .bank_rdout_data (bank_rdout_data),
    .bank_flip_land  (bank_flip_land)
);
