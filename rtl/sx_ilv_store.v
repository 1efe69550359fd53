// =============================================================================
// sx_ilv_store.v : sixteen skewed interleaver page banks
// =============================================================================

module sx_ilv_store (
    input wire clk,

    input wire [ 15:0] store_wr_en,
    input wire [ 95:0] store_wr_addr,
    input wire [511:0] store_wr_data,

    input  wire [ 15:0] store_rd_en,
    input  wire [ 95:0] store_rd_addr,
    output wire [511:0] store_rd_data
);

  `include "sx_geom.vh"

  localparam PAGE_DEPTH = 64;
  localparam PAGE_ADDR_W = 6;
  localparam ENTRY_W = 32;

  genvar bank;
  generate
    for (bank = 0; bank < SX_BANKS; bank = bank + 1) begin : g_bank
      sx_ram_2p #(
          .DEPTH (PAGE_DEPTH),
          .WIDTH (ENTRY_W),
          .ADDR_W(PAGE_ADDR_W)
      ) u_ram (
          .clk        (clk),
          .ram_wr_en  (store_wr_en[bank]),
          .ram_wr_addr(store_wr_addr[PAGE_ADDR_W*bank+:PAGE_ADDR_W]),
          .ram_wr_data(store_wr_data[ENTRY_W*bank+:ENTRY_W]),
          .ram_rd_en  (store_rd_en[bank]),
          .ram_rd_addr(store_rd_addr[PAGE_ADDR_W*bank+:PAGE_ADDR_W]),
          .ram_rd_data(store_rd_data[ENTRY_W*bank+:ENTRY_W])
      );
    end
  endgenerate

endmodule
