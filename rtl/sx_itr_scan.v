// =============================================================================
// sx_itr_scan.v : final scan, nonzero syndrome words per code
// =============================================================================

module sx_itr_scan (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [32*32-1:0] scan_data,
    input  wire             scan_valid,
    input  wire             scan_end,
    output wire [      9:0] scan_uncorr_h,
    output wire [      9:0] scan_uncorr_s
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sx_geom.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 2 * SX_BANKS;

  // ===========================================================================
  // Nonzero flags, then counts
  // ===========================================================================

  reg [LANES-1:0] nonzero_n;
  reg [LANES-1:0] nonzero_q;
  reg             nonzero_valid_q;
  reg [      4:0] hor_sum;
  reg [      4:0] slp_sum;
  reg [      9:0] hor_count_q;
  reg [      9:0] slp_count_q;

  always @* begin : p_count
    integer l;

    hor_sum = 5'd0;
    slp_sum = 5'd0;
    for (l = 0; l < LANES; l = l + 1) begin
      nonzero_n[l] = (scan_data[SX_SYN_W*l+:SX_SYN_W] != {SX_SYN_W{1'b0}});
    end
    for (l = 0; l < SX_BANKS; l = l + 1) begin
      hor_sum = hor_sum + {4'd0, nonzero_q[l]};
      slp_sum = slp_sum + {4'd0, nonzero_q[SX_BANKS+l]};
    end
  end

  // Counts are cleared as they are reported
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonzero_q       <= {LANES{1'b0}};
      nonzero_valid_q <= 1'b0;
      hor_count_q     <= 10'd0;
      slp_count_q     <= 10'd0;
    end else begin
      nonzero_valid_q <= scan_valid;
      if (scan_valid) begin
        nonzero_q <= nonzero_n;
      end
      if (scan_end) begin
        hor_count_q <= 10'd0;
        slp_count_q <= 10'd0;
      end else if (nonzero_valid_q) begin
        hor_count_q <= hor_count_q + {5'd0, hor_sum};
        slp_count_q <= slp_count_q + {5'd0, slp_sum};
      end
    end
  end

  assign scan_uncorr_h = hor_count_q;
  assign scan_uncorr_s = slp_count_q;

endmodule
