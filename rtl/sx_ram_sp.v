// =============================================================================
// sx_ram_sp.v : single-port RAM wrapper, flops or macro
// =============================================================================

module sx_ram_sp #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  localparam FLOP_MAX_BITS = 4096;
  localparam SHAPE_OK = (DEPTH >= 2) && ((1 << ADDR_W) >= DEPTH);
  localparam USE_FLOPS = SHAPE_OK && (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam USE_64X256 = SHAPE_OK && (DEPTH == 64) && (WIDTH == 256) && (ADDR_W == 6);
  localparam USE_256X256 = SHAPE_OK && (DEPTH == 256) && (WIDTH == 256) && (ADDR_W == 8);

  generate
    if (USE_FLOPS) begin : g_flops

      // ---------------------------------------------------------------------
      // Flop array
      // ---------------------------------------------------------------------

      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_en && ram_we) begin
          ram_array[ram_addr] <= ram_wdata;
        end
      end

      always @(posedge clk) begin
        if (ram_en && !ram_we) begin
          ram_rdata_q <= ram_array[ram_addr];
        end
      end

      assign ram_rdata = ram_rdata_q;

    end else if (USE_64X256) begin : g_64x256

      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );

    end else if (USE_256X256) begin : g_256x256

      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata),
          .rd_out (ram_rdata)
      );

    end else begin : g_unsupported

      // No macro of this shape exists, so elaboration stops on a missing module
      sx_ram_sp_shape_not_supported u_shape_not_supported ();

    end
  endgenerate

endmodule
