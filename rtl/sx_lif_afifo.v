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
  localparam SLICE_W = 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam [DEPTH-1:0] SEL_FIRST = 1;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  wire                afifo_wr_accept;
  wire                afifo_rd_accept;
  wire    [PTR_W-1:0] afifo_wr_bin_next;
  wire    [PTR_W-1:0] afifo_rd_bin_next;
  wire    [PTR_W-1:0] afifo_wr_gray_next;
  wire    [PTR_W-1:0] afifo_rd_gray_next;
  wire    [PTR_W-1:0] afifo_wr_rd_gray;
  wire    [PTR_W-1:0] afifo_rd_wr_gray;
  reg     [PTR_W-1:0] afifo_wr_rd_bin;
  reg     [PTR_W-1:0] afifo_rd_wr_bin;
  reg     [PTR_W-1:0] afifo_wr_bin_q;
  reg     [PTR_W-1:0] afifo_wr_gray_q;
  reg     [PTR_W-1:0] afifo_rd_bin_q;
  reg     [PTR_W-1:0] afifo_rd_gray_q;
  integer             bit_index;

  assign afifo_wr_bin_next  = afifo_wr_bin_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign afifo_rd_bin_next  = afifo_rd_bin_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
  assign afifo_wr_gray_next = afifo_wr_bin_next ^ (afifo_wr_bin_next >> 1);
  assign afifo_rd_gray_next = afifo_rd_bin_next ^ (afifo_rd_bin_next >> 1);

  // Gray to binary on each side
  always @(*) begin
    afifo_wr_rd_bin[PTR_W-1] = afifo_wr_rd_gray[PTR_W-1];
    afifo_rd_wr_bin[PTR_W-1] = afifo_rd_wr_gray[PTR_W-1];
    for (bit_index = PTR_W - 2; bit_index >= 0; bit_index = bit_index - 1) begin
      afifo_wr_rd_bin[bit_index] = afifo_wr_rd_bin[bit_index+1] ^ afifo_wr_rd_gray[bit_index];
      afifo_rd_wr_bin[bit_index] = afifo_rd_wr_bin[bit_index+1] ^ afifo_rd_wr_gray[bit_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  sx_sync #(
      .WIDTH(PTR_W)
  ) u_sync_rd_ptr (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .sync_in (afifo_rd_gray_q),
      .sync_out(afifo_wr_rd_gray)
  );

  assign afifo_wr_level  = afifo_wr_bin_q - afifo_wr_rd_bin;
  assign afifo_wr_full   = (afifo_wr_level == DEPTH[PTR_W-1:0]);
  assign afifo_wr_accept = afifo_wr_en && !afifo_wr_full;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      afifo_wr_bin_q  <= {PTR_W{1'b0}};
      afifo_wr_gray_q <= {PTR_W{1'b0}};
    end else if (afifo_wr_accept) begin
      afifo_wr_bin_q  <= afifo_wr_bin_next;
      afifo_wr_gray_q <= afifo_wr_gray_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  sx_sync #(
      .WIDTH(PTR_W)
  ) u_sync_wr_ptr (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .sync_in (afifo_wr_gray_q),
      .sync_out(afifo_rd_wr_gray)
  );

  assign afifo_rd_level  = afifo_rd_wr_bin - afifo_rd_bin_q;
  assign afifo_rd_empty  = (afifo_rd_wr_gray == afifo_rd_gray_q);
  assign afifo_rd_accept = afifo_rd_en && !afifo_rd_empty;

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      afifo_rd_bin_q  <= {PTR_W{1'b0}};
      afifo_rd_gray_q <= {PTR_W{1'b0}};
    end else if (afifo_rd_accept) begin
      afifo_rd_bin_q  <= afifo_rd_bin_next;
      afifo_rd_gray_q <= afifo_rd_gray_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage, one slice of 64 bits at a time
  // ---------------------------------------------------------------------------

  // Entries are not reset. An entry is written on the edge that advances its
  // pointer, and the pointer takes two read-clock edges to cross, so the
  // entry has settled before the read side selects it.
  genvar slice;
  genvar entry;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice

      localparam LSB = slice * SLICE_W;
      localparam BITS = (WIDTH - LSB < SLICE_W) ? WIDTH - LSB : SLICE_W;

      // Every slice keeps its own one-hot copy of both entry selects, which
      // rotate with the pointers. A shared select would drive every bit.
      reg [DEPTH-1:0] wr_sel_q;
      reg [DEPTH-1:0] rd_sel_q;

      (* keep *)
      always @(posedge wr_clk or negedge wr_rst_n) begin
        if (!wr_rst_n) begin
          wr_sel_q <= SEL_FIRST;
        end else if (afifo_wr_accept) begin
          wr_sel_q <= {wr_sel_q[DEPTH-2:0], wr_sel_q[DEPTH-1]};
        end
      end

      (* keep *)
      always @(posedge rd_clk or negedge rd_rst_n) begin
        if (!rd_rst_n) begin
          rd_sel_q <= SEL_FIRST;
        end else if (afifo_rd_accept) begin
          rd_sel_q <= {rd_sel_q[DEPTH-2:0], rd_sel_q[DEPTH-1]};
        end
      end

      wire [DEPTH*BITS-1:0] rd_pick;

      for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry

        reg [BITS-1:0] word_q;

        always @(posedge wr_clk) begin
          if (afifo_wr_accept && wr_sel_q[entry]) begin
            word_q <= afifo_wr_data[LSB+:BITS];
          end
        end

        if (entry == 0) begin : g_first
          assign rd_pick[0+:BITS] = word_q & {BITS{rd_sel_q[entry]}};
        end else begin : g_next
          assign rd_pick[entry*BITS+:BITS] = rd_pick[(entry-1)*BITS+:BITS] |
              (word_q & {BITS{rd_sel_q[entry]}});
        end
      end

      assign afifo_rd_data[LSB+:BITS] = rd_pick[(DEPTH-1)*BITS+:BITS];
    end
  endgenerate

endmodule
