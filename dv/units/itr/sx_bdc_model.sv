// =============================================================================
// sx_bdc_model.sv : behavioural decoder for the sx_itr testbench
// =============================================================================

module sx_bdc #(
    parameter TAG_W = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             bdc_in_valid,
    input  logic             bdc_in_code,
    input  logic [     31:0] bdc_in_syn,
    input  logic [TAG_W-1:0] bdc_in_tag,
    output logic             bdc_out_valid,
    output logic [TAG_W-1:0] bdc_out_tag,
    output logic             bdc_out_code,
    output logic             bdc_out_fail,
    output logic [      1:0] bdc_out_cnt,
    output logic [     29:0] bdc_out_pos,
    output logic [     95:0] bdc_out_own,
    output logic [     95:0] bdc_out_cross
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam RES_W = 1 + TAG_W + 1 + 1 + 2 + 30 + 96 + 96;

  // ===========================================================================
  // Field tables
  // ===========================================================================

  int gf_exp[0:2045];
  int gf_log[0:1023];

  initial begin
    int x;
    x = 1;
    for (int i = 0; i < 1023; i++) begin
      gf_exp[i] = x;
      gf_exp[i+1023] = x;
      gf_log[x] = i;
      x = x << 1;
      if (x & 1024) x = x ^ 'h409;
    end
    gf_log[0] = 0;
  end

  function automatic int mul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic int inv(int a);
    return gf_exp[(1023-gf_log[a])%1023];
  endfunction

  function automatic int pw(int j);
    return gf_exp[j%1023];
  endfunction

  // Syndrome word of a single bit at position j of a row of the given code
  function automatic logic [31:0] contrib(int code, int j);
    logic [1:0] res;
    if (code == 0) res = (j % 3 == 0) ? 2'b01 : (j % 3 == 1) ? 2'b10 : 2'b11;
    else res = (j % 2 == 0) ? 2'b01 : 2'b10;
    return {res, 10'(pw(5 * j)), 10'(pw(3 * j)), 10'(pw(j))};
  endfunction

  // ===========================================================================
  // Decoding rule
  // ===========================================================================

  function automatic logic [RES_W-1:0] decode(logic valid, logic code, logic [31:0] syn,
                                              logic [TAG_W-1:0] tag);
    int s1, s3, s5, res, dd, s2, sg3, nu, nroots;
    int roots[3];
    int cols [3];
    int c1, c2, c3, val, tmp;
    logic fail;
    logic [1:0] rsum;
    logic [29:0] pos;
    logic [95:0] own;
    logic [95:0] crs;
    s1 = syn[9:0];
    s3 = syn[19:10];
    s5 = syn[29:20];
    res = syn[31:30];
    fail = 0;
    nu = 0;
    nroots = 0;
    c1 = 0;
    c2 = 0;
    c3 = 0;
    if (s1 == 0 && s3 == 0 && s5 == 0) begin
      nu = 0;
    end else begin
      dd = mul(mul(s1, s1), s1) ^ s3;
      if (dd == 0) begin
        if (s1 != 0 && s5 == mul(mul(mul(s1, s1), mul(s1, s1)), s1)) begin
          nu = 1;
          c2 = 1;
          c3 = s1;
        end else begin
          fail = 1;
        end
      end else begin
        s2  = mul(s5 ^ mul(mul(s1, s1), s3), inv(dd));
        sg3 = dd ^ mul(s1, s2);
        if (sg3 != 0) begin
          nu = 3;
          c1 = s1;
          c2 = s2;
          c3 = sg3;
        end else begin
          nu = 2;
          c2 = s1;
          c3 = s2;
        end
      end
    end
    if (!fail && nu > 0) begin
      for (int x = 1; x < 1024; x++) begin
        int x2, x3;
        x2 = mul(x, x);
        x3 = mul(x2, x);
        if (nu == 3) val = x3 ^ mul(c1, x2) ^ mul(c2, x) ^ c3;
        else if (nu == 2) val = x2 ^ mul(c2, x) ^ c3;
        else val = x ^ c3;
        if (val == 0) begin
          if (nroots < 3) roots[nroots] = gf_log[x];
          nroots++;
        end
      end
      if (nroots != nu) fail = 1;
    end
    rsum = 0;
    if (!fail) begin
      for (int i = 0; i < nu; i++) begin
        logic [31:0] cw;
        if (roots[i] >= 1020) fail = 1;
        cw = contrib(code, roots[i]);
        rsum ^= cw[31:30];
      end
      if (rsum != res[1:0]) fail = 1;
    end
    if (fail) nu = 0;
    for (int i = 0; i < nu; i++) cols[i] = (code == 0) ? roots[i] : 1019 - roots[i];
    for (int a = 0; a < nu; a++) begin
      for (int b = a + 1; b < nu; b++) begin
        if (cols[b] < cols[a]) begin
          tmp = cols[a];
          cols[a] = cols[b];
          cols[b] = tmp;
        end
      end
    end
    pos = '0;
    own = '0;
    crs = '0;
    for (int i = 0; i < nu; i++) begin
      pos[10*i+:10] = 10'(cols[i]);
      if (code == 0) begin
        own[32*i+:32] = contrib(0, cols[i]);
        crs[32*i+:32] = contrib(1, 1019 - cols[i]);
      end else begin
        own[32*i+:32] = contrib(1, 1019 - cols[i]);
        crs[32*i+:32] = contrib(0, cols[i]);
      end
    end
    return {valid, tag, code, fail, 2'(nu), pos, own, crs};
  endfunction

  // ===========================================================================
  // Fixed-latency pipeline
  // ===========================================================================

  logic [RES_W-1:0] pipe_q[SX_BDC_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SX_BDC_LAT; i++) pipe_q[i] <= '0;
    end else begin
      pipe_q[0] <= bdc_in_valid ? decode(1'b1, bdc_in_code, bdc_in_syn, bdc_in_tag) : '0;
      for (int i = 1; i < SX_BDC_LAT; i++) pipe_q[i] <= pipe_q[i-1];
    end
  end

  assign {bdc_out_valid, bdc_out_tag, bdc_out_code, bdc_out_fail, bdc_out_cnt, bdc_out_pos,
          bdc_out_own, bdc_out_cross} = pipe_q[SX_BDC_LAT-1];

endmodule
