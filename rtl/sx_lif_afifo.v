// =============================================================================
// sx_lif_afifo.v : asynchronous flop FIFO, gray-coded pointers
// =============================================================================

module sx_lif_afifo #(
    parameter WIDTH  = 64,
    parameter ADDR_W = 4
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             afifo_wr_en,
    input  wire [WIDTH-1:0] afifo_wr_data,
    output wire             afifo_wr_full,
    output wire [ ADDR_W:0] afifo_wr_level,
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             afifo_rd_en,
    output wire [WIDTH-1:0] afifo_rd_data,
    output wire             afifo_rd_empty,
    output wire [ ADDR_W:0] afifo_rd_level
);

  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Pointer codes
  // ---------------------------------------------------------------------------

  function [PTR_W-1:0] afifo_to_gray;
    input [PTR_W-1:0] bin;
    begin
      afifo_to_gray = bin ^ (bin >> 1);
    end
  endfunction

  function [PTR_W-1:0] afifo_to_bin;
    input [PTR_W-1:0] gray;
    integer bit_index;
    begin
      afifo_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
        afifo_to_bin[bit_index] = afifo_to_bin[bit_index+1] ^ gray[bit_index];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Entries are not reset. An entry is written on the edge that advances its
  // pointer, and the pointer takes two read-clock edges to cross, so the
  // entry has settled before the read side selects it.
  reg  [WIDTH-1:0] afifo_mem       [0:DEPTH-1];

  wire             afifo_wr_accept;
  wire             afifo_rd_accept;
  reg  [PTR_W-1:0] afifo_wr_bin_q;
  reg  [PTR_W-1:0] afifo_wr_gray_q;
  reg  [PTR_W-1:0] afifo_rd_bin_q;
  reg  [PTR_W-1:0] afifo_rd_gray_q;

  always @(posedge wr_clk) begin
    if (afifo_wr_accept) begin
      afifo_mem[afifo_wr_bin_q[ADDR_W-1:0]] <= afifo_wr_data;
    end
  end

  assign afifo_rd_data = afifo_mem[afifo_rd_bin_q[ADDR_W-1:0]];

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  wire [PTR_W-1:0] afifo_wr_bin_next;
  wire [PTR_W-1:0] afifo_wr_rd_gray;
  wire [PTR_W-1:0] afifo_wr_rd_bin;

  sx_sync #(
      .WIDTH(PTR_W)
  ) u_sync_rd_ptr (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .sync_in (afifo_rd_gray_q),
      .sync_out(afifo_wr_rd_gray)
  );

  assign afifo_wr_rd_bin   = afifo_to_bin(afifo_wr_rd_gray);
  assign afifo_wr_level    = afifo_wr_bin_q - afifo_wr_rd_bin;
  assign afifo_wr_full     = (afifo_wr_level == DEPTH[PTR_W-1:0]);
  assign afifo_wr_accept   = afifo_wr_en && !afifo_wr_full;
  assign afifo_wr_bin_next = afifo_wr_bin_q + {{(PTR_W - 1) {1'b0}}, 1'b1};

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      afifo_wr_bin_q  <= {PTR_W{1'b0}};
      afifo_wr_gray_q <= {PTR_W{1'b0}};
    end else if (afifo_wr_accept) begin
      afifo_wr_bin_q  <= afifo_wr_bin_next;
      afifo_wr_gray_q <= afifo_to_gray(afifo_wr_bin_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  wire [PTR_W-1:0] afifo_rd_bin_next;
  wire [PTR_W-1:0] afifo_rd_wr_gray;
  wire [PTR_W-1:0] afifo_rd_wr_bin;

  sx_sync #(
      .WIDTH(PTR_W)
  ) u_sync_wr_ptr (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .sync_in (afifo_wr_gray_q),
      .sync_out(afifo_rd_wr_gray)
  );

  assign afifo_rd_wr_bin   = afifo_to_bin(afifo_rd_wr_gray);
  assign afifo_rd_level    = afifo_rd_wr_bin - afifo_rd_bin_q;
  assign afifo_rd_empty    = (afifo_rd_wr_gray == afifo_rd_gray_q);
  assign afifo_rd_accept   = afifo_rd_en && !afifo_rd_empty;
  assign afifo_rd_bin_next = afifo_rd_bin_q + {{(PTR_W - 1) {1'b0}}, 1'b1};

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      afifo_rd_bin_q  <= {PTR_W{1'b0}};
      afifo_rd_gray_q <= {PTR_W{1'b0}};
    end else if (afifo_rd_accept) begin
      afifo_rd_bin_q  <= afifo_rd_bin_next;
      afifo_rd_gray_q <= afifo_to_gray(afifo_rd_bin_next);
    end
  end

endmodule
