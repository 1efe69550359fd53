// =============================================================================
// sx_ilv_store.v : sixteen skewed interleaver page banks
// =============================================================================

module sx_ilv_store (
    input wire clk,
    input wire rst_n,

    input wire [ 15:0] store_wr_en,
    input wire [ 95:0] store_wr_addr,
    input wire [511:0] store_wr_data,

    input  wire [ 15:0] store_rd_en,
    input  wire [ 95:0] store_rd_addr,
    output wire [511:0] store_rd_data
);

  `include "sx_geom.vh"

  localparam PAGES = 2;
  localparam PAGE_DEPTH = 32;
  localparam PAGE_ADDR_W = 5;
  localparam BANK_ADDR_W = 6;
  localparam ENTRY_W = 32;

  // Each bank is one 32-word RAM per page, and every RAM port is driven
  // from registers of its own, because a shared address bit fans out to
  // hundreds of read mux inputs. The read request is therefore presented
  // one cycle ahead of the RAM read. Writes are registered as well and land
  // one cycle after the demux presents them, which the reader tolerates
  // because a group is read at least two cycles after its last word.
  genvar bank;
  genvar page;
  generate
    for (bank = 0; bank < SX_BANKS; bank = bank + 1) begin : g_bank

      wire [  BANK_ADDR_W-1:0] wr_addr;
      wire [  BANK_ADDR_W-1:0] rd_addr;
      wire [        PAGES-1:0] rd_en;
      wire [PAGES*ENTRY_W-1:0] page_rd_data;
      reg                      rd_page_q;

      assign wr_addr = store_wr_addr[BANK_ADDR_W*bank+:BANK_ADDR_W];
      assign rd_addr = store_rd_addr[BANK_ADDR_W*bank+:BANK_ADDR_W];

      // Page of the word on the RAM outputs
      (* keep *)
      always @(posedge clk) begin
        if (|rd_en) begin
          rd_page_q <= rd_en[1];
        end
      end

      assign store_rd_data[ENTRY_W*bank+:ENTRY_W] = page_rd_data[ENTRY_W*rd_page_q+:ENTRY_W];

      for (page = 0; page < PAGES; page = page + 1) begin : g_page

        reg                   rd_en_q;
        reg [PAGE_ADDR_W-1:0] rd_addr_q;
        reg                   wr_en_q;
        reg [PAGE_ADDR_W-1:0] wr_addr_q;
        reg [    ENTRY_W-1:0] wr_data_q;

        // Every bank reads the same page at once, so these registers are
        // identical across banks and must be kept apart as well
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rd_en_q <= 1'b0;
            wr_en_q <= 1'b0;
          end else begin
            rd_en_q <= store_rd_en[bank] & (rd_addr[PAGE_ADDR_W] == page);
            wr_en_q <= store_wr_en[bank] & (wr_addr[PAGE_ADDR_W] == page);
          end
        end

        // Keep one copy per page so that each drives a single RAM
        (* keep *)
        always @(posedge clk) begin
          rd_addr_q <= rd_addr[PAGE_ADDR_W-1:0];
          wr_addr_q <= wr_addr[PAGE_ADDR_W-1:0];
          wr_data_q <= store_wr_data[ENTRY_W*bank+:ENTRY_W];
        end

        assign rd_en[page] = rd_en_q;

        sx_ram_2p #(
            .DEPTH (PAGE_DEPTH),
            .WIDTH (ENTRY_W),
            .ADDR_W(PAGE_ADDR_W)
        ) u_ram (
            .clk        (clk),
            .ram_wr_en  (wr_en_q),
            .ram_wr_addr(wr_addr_q),
            .ram_wr_data(wr_data_q),
            .ram_rd_en  (rd_en_q),
            .ram_rd_addr(rd_addr_q),
            .ram_rd_data(page_rd_data[ENTRY_W*page+:ENTRY_W])
        );

      end

    end
  endgenerate

endmodule
