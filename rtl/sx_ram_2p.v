// =============================================================================
// sx_ram_2p.v : 1R1W RAM wrapper, flops or tiled register files
// =============================================================================

module sx_ram_2p #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 32,
    parameter ADDR_W = 5
) (
    input  wire              clk,
    input  wire              ram_wr_en,
    input  wire [ADDR_W-1:0] ram_wr_addr,
    input  wire [ WIDTH-1:0] ram_wr_data,
    input  wire              ram_rd_en,
    input  wire [ADDR_W-1:0] ram_rd_addr,
    output wire [ WIDTH-1:0] ram_rd_data
);

  // Flops or register files
  localparam FLOP_MAX_BITS = 4096;
  localparam DEEP_DEPTH = 32;
  localparam FLOP_MAX_DEEP_BITS = 512;
  localparam SHAPE_OK = (DEPTH >= 2) && ((1 << ADDR_W) >= DEPTH);
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS) &&
      ((DEPTH < DEEP_DEPTH) || (DEPTH * WIDTH <= FLOP_MAX_DEEP_BITS));

  // Macro choice and tiling
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam MACRO_ADDR_W = (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : 7;
  localparam TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam TILE_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam TILE_ROW_W = ((ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 0) + 1;
  localparam PAD_ADDR_W = MACRO_ADDR_W + TILE_ROW_W;
  localparam PAD_WIDTH = TILE_COLS * MACRO_WIDTH;

  generate
    if (!SHAPE_OK) begin : g_unsupported

      // Address too narrow for the depth, so elaboration stops on a missing module
      sx_ram_2p_shape_not_supported u_shape_not_supported ();

    end else if (USE_FLOPS) begin : g_flops

      // ---------------------------------------------------------------------
      // Flop array
      // ---------------------------------------------------------------------

      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_data_q;

      always @(posedge clk) begin
        if (ram_wr_en) begin
          ram_array[ram_wr_addr] <= ram_wr_data;
        end
      end

      always @(posedge clk) begin
        if (ram_rd_en) begin
          ram_rd_data_q <= ram_array[ram_rd_addr];
        end
      end

      assign ram_rd_data = ram_rd_data_q;

    end else begin : g_tiles

      // ---------------------------------------------------------------------
      // Address and data padding
      // ---------------------------------------------------------------------

      wire [PAD_ADDR_W-1:0] ram_wr_addr_pad;
      wire [PAD_ADDR_W-1:0] ram_rd_addr_pad;
      wire [ PAD_WIDTH-1:0] ram_wr_data_pad;
      wire [ PAD_WIDTH-1:0] ram_wr_mask;
      wire [TILE_ROW_W-1:0] ram_wr_row;
      wire [TILE_ROW_W-1:0] ram_rd_row;
      reg  [TILE_ROW_W-1:0] ram_rd_row_q;

      assign ram_wr_addr_pad = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, ram_wr_addr};
      assign ram_rd_addr_pad = {{(PAD_ADDR_W - ADDR_W) {1'b0}}, ram_rd_addr};
      assign ram_wr_data_pad[WIDTH-1:0] = ram_wr_data;
      assign ram_wr_mask = {PAD_WIDTH{1'b1}};
      assign ram_wr_row = ram_wr_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];
      assign ram_rd_row = ram_rd_addr_pad[PAD_ADDR_W-1:MACRO_ADDR_W];

      if (PAD_WIDTH > WIDTH) begin : g_data_pad
        assign ram_wr_data_pad[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
      end

      always @(posedge clk) begin
        if (ram_rd_en) begin
          ram_rd_row_q <= ram_rd_row;
        end
      end

      // ---------------------------------------------------------------------
      // Macro tiles
      // ---------------------------------------------------------------------

      // The register file Liberty states no read-during-write behaviour. The
      // old word on a read of the address being written comes from the
      // simulation model and must be confirmed for the macro at sign-off.
      wire [TILE_ROWS*PAD_WIDTH-1:0] ram_tile_data;

      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row

        wire ram_tile_wen;
        wire ram_tile_ren;

        assign ram_tile_wen = ram_wr_en && (ram_wr_row == row);
        assign ram_tile_ren = ram_rd_en && (ram_rd_row == row);

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col

          localparam DATA_LSB = row * PAD_WIDTH + col * MACRO_WIDTH;
          localparam PAD_LSB = col * MACRO_WIDTH;

          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_tile_ren),
                .wen_in   (ram_tile_wen),
                .raddr_in (ram_rd_addr_pad[MACRO_ADDR_W-1:0]),
                .waddr_in (ram_wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (ram_wr_data_pad[PAD_LSB+:MACRO_WIDTH]),
                .wmask_in (ram_wr_mask[PAD_LSB+:MACRO_WIDTH]),
                .rdata_out(ram_tile_data[DATA_LSB+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_tile_ren),
                .wen_in   (ram_tile_wen),
                .raddr_in (ram_rd_addr_pad[MACRO_ADDR_W-1:0]),
                .waddr_in (ram_wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (ram_wr_data_pad[PAD_LSB+:MACRO_WIDTH]),
                .wmask_in (ram_wr_mask[PAD_LSB+:MACRO_WIDTH]),
                .rdata_out(ram_tile_data[DATA_LSB+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (ram_tile_ren),
                .wen_in   (ram_tile_wen),
                .raddr_in (ram_rd_addr_pad[MACRO_ADDR_W-1:0]),
                .waddr_in (ram_wr_addr_pad[MACRO_ADDR_W-1:0]),
                .wdata_in (ram_wr_data_pad[PAD_LSB+:MACRO_WIDTH]),
                .wmask_in (ram_wr_mask[PAD_LSB+:MACRO_WIDTH]),
                .rdata_out(ram_tile_data[DATA_LSB+:MACRO_WIDTH])
            );
          end

        end
      end

      // ---------------------------------------------------------------------
      // Read row select
      // ---------------------------------------------------------------------

      // Padding columns of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [PAD_WIDTH-1:0] ram_rd_data_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                 tile;

      always @(*) begin
        ram_rd_data_pad = ram_tile_data[0+:PAD_WIDTH];
        for (tile = 1; tile < TILE_ROWS; tile = tile + 1) begin
          if (ram_rd_row_q == tile[TILE_ROW_W-1:0]) begin
            ram_rd_data_pad = ram_tile_data[tile*PAD_WIDTH+:PAD_WIDTH];
          end
        end
      end

      assign ram_rd_data = ram_rd_data_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
