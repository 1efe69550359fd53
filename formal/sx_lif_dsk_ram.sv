// =============================================================================
// sx_lif_dsk_ram.sv : RAM wrapper with free read data
// =============================================================================

// Stands in for sx_ram_2p in the deskew proof. The read data is left
// undriven and made a free input by setundef, because the proved properties
// are of the buffer control only and the read data feeds nothing but
// dsk_data.
module sx_ram_2p #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 32,
    parameter ADDR_W = 5
) (
    input  logic              clk,
    input  logic              ram_wr_en,
    input  logic [ADDR_W-1:0] ram_wr_addr,
    input  logic [ WIDTH-1:0] ram_wr_data,
    input  logic              ram_rd_en,
    input  logic [ADDR_W-1:0] ram_rd_addr,
    output logic [ WIDTH-1:0] ram_rd_data
);

endmodule
