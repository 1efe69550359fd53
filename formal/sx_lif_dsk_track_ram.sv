// =============================================================================
// sx_lif_dsk_track_ram.sv : RAM wrapper holding one tracked word
// =============================================================================

// Stands in for sx_ram_2p in the deskew frame proof. Only the word at
// ram_track_addr is stored, and a read of any other address returns free
// data. The tracked address is the low part of the tracked index of the
// harness, reached by an upward reference. The free data wire is left
// undriven and made a free input by setundef.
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

  logic [ADDR_W-1:0] ram_track_addr;
  logic [ WIDTH-1:0] ram_free_data;
  logic [ WIDTH-1:0] ram_track_word_q;
  logic [ WIDTH-1:0] ram_rd_data_q;

  assign ram_track_addr = sx_lif_dsk_frame_fv.track_index[ADDR_W-1:0];

  // A read of the address being written returns the old word, as the
  // register file model does
  always @(posedge clk) begin
    if (ram_wr_en && ram_wr_addr == ram_track_addr) begin
      ram_track_word_q <= ram_wr_data;
    end
    if (ram_rd_en) begin
      ram_rd_data_q <= (ram_rd_addr == ram_track_addr) ? ram_track_word_q : ram_free_data;
    end
  end

  assign ram_rd_data = ram_rd_data_q;

endmodule
