// =============================================================================
// sx_bdc.vh : decoder widths and GF(2^10) arithmetic
// =============================================================================

// verilog_format: off
localparam                  BDC_STAGES       = 12;
localparam                  BDC_LOC_STAGES   = 7;
localparam                  BDC_SLOTS        = 3;
localparam                  BDC_GF_W         = SX_GF_M;
localparam                  BDC_RES_W        = SX_SYN_W - SX_RES_LSB;
localparam                  BDC_CNT_W        = 2;
localparam [2*BDC_GF_W-2:0] BDC_POLY_WIDE    = {{(BDC_GF_W - 2){1'b0}}, SX_GF_POLY};
// verilog_format: on

// -----------------------------------------------------------------------------
// Field arithmetic
// -----------------------------------------------------------------------------

function automatic [BDC_GF_W-1:0] bdc_gf_reduce;
  input [2*BDC_GF_W-2:0] product;
  reg     [2*BDC_GF_W-2:0] work;
  integer                  i;
  begin
    work = product;
    for (i = 2 * BDC_GF_W - 2; i >= BDC_GF_W; i = i - 1) begin
      work = work ^ ({(2 * BDC_GF_W - 1) {work[i]}} & (BDC_POLY_WIDE << (i - BDC_GF_W)));
    end
    bdc_gf_reduce = work[BDC_GF_W-1:0];
  end
endfunction

function automatic [BDC_GF_W-1:0] bdc_gf_mul;
  input [BDC_GF_W-1:0] a;
  input [BDC_GF_W-1:0] b;
  reg     [2*BDC_GF_W-2:0] product;
  integer                  i;
  begin
    product = {(2 * BDC_GF_W - 1) {1'b0}};
    for (i = 0; i < BDC_GF_W; i = i + 1) begin
      product = product ^ ({(2 * BDC_GF_W - 1) {b[i]}} & ({{(BDC_GF_W - 1) {1'b0}}, a} << i));
    end
    bdc_gf_mul = bdc_gf_reduce(product);
  end
endfunction

function automatic [BDC_GF_W-1:0] bdc_gf_sq;
  input [BDC_GF_W-1:0] a;
  reg     [2*BDC_GF_W-2:0] spread;
  integer                  i;
  begin
    spread = {(2 * BDC_GF_W - 1) {1'b0}};
    for (i = 0; i < BDC_GF_W; i = i + 1) begin
      spread[2*i] = a[i];
    end
    bdc_gf_sq = bdc_gf_reduce(spread);
  end
endfunction

// -----------------------------------------------------------------------------
// Logarithm arithmetic modulo 1023
// -----------------------------------------------------------------------------

// Sum modulo 1023 with end-around carry. All ones stands for zero, which
// the exp table accepts, so the result is never folded to 0.
function automatic [BDC_GF_W-1:0] bdc_log_add;
  input [BDC_GF_W-1:0] a;
  input [BDC_GF_W-1:0] b;
  reg [BDC_GF_W:0] sum;
  begin
    sum         = {1'b0, a} + {1'b0, b};
    bdc_log_add = sum[BDC_GF_W-1:0] + {{(BDC_GF_W - 1) {1'b0}}, sum[BDC_GF_W]};
  end
endfunction

function automatic [BDC_GF_W-1:0] bdc_log_sub;
  input [BDC_GF_W-1:0] a;
  input [BDC_GF_W-1:0] b;
  begin
    bdc_log_sub = bdc_log_add(a, ~b);
  end
endfunction

function automatic [BDC_GF_W-1:0] bdc_log_x2;
  input [BDC_GF_W-1:0] a;
  begin
    bdc_log_x2 = {a[BDC_GF_W-2:0], a[BDC_GF_W-1]};
  end
endfunction

function automatic [BDC_GF_W-1:0] bdc_log_x4;
  input [BDC_GF_W-1:0] a;
  begin
    bdc_log_x4 = {a[BDC_GF_W-3:0], a[BDC_GF_W-1:BDC_GF_W-2]};
  end
endfunction

// Halving modulo 1023 is multiplication by 512
function automatic [BDC_GF_W-1:0] bdc_log_half;
  input [BDC_GF_W-1:0] a;
  begin
    bdc_log_half = {a[0], a[BDC_GF_W-1:1]};
  end
endfunction
