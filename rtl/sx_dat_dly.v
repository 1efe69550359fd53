// =============================================================================
// sx_dat_dly.v : long control delay line through a 1R1W RAM
// =============================================================================

module sx_dat_dly #(
    parameter WIDTH = 3,
    parameter DELAY = 4793,
    parameter GROUP = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] dly_in,
    output wire [WIDTH-1:0] dly_out
);

  // Constant ceiling log2
  function integer clog2;
    input integer value;
    integer remain;
    begin
      clog2  = 0;
      remain = value - 1;
      while (remain > 0) begin
        clog2  = clog2 + 1;
        remain = remain >> 1;
      end
    end
  endfunction

  // Geometry
  localparam LAG = DELAY - 1;
  localparam TRIM = LAG % GROUP;
  localparam LOOP = LAG - TRIM;
  localparam WORDS = LOOP / GROUP - 1;
  localparam ADDR_W = clog2(WORDS);
  localparam PHASE_W = clog2(GROUP);
  localparam WORD_W = WIDTH * GROUP;
  localparam integer PHASE_LAST = GROUP - 1;
  localparam integer PHASE_READ = GROUP - 2;
  localparam integer ADDR_LAST = WORDS - 1;

  // ---------------------------------------------------------------------------
  // Trim stages
  // ---------------------------------------------------------------------------

  wire [WIDTH-1:0] dly_trim_out;

  generate
    if (TRIM > 0) begin : g_trim
      reg [WIDTH*TRIM-1:0] dly_trim_q;

      if (TRIM == 1) begin : g_single
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            dly_trim_q <= {WIDTH{1'b0}};
          end else begin
            dly_trim_q <= dly_in;
          end
        end
      end else begin : g_chain
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            dly_trim_q <= {(WIDTH * TRIM) {1'b0}};
          end else begin
            dly_trim_q <= {dly_in, dly_trim_q[WIDTH*TRIM-1:WIDTH]};
          end
        end
      end

      assign dly_trim_out = dly_trim_q[WIDTH-1:0];
    end else begin : g_no_trim
      assign dly_trim_out = dly_in;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Word packing and write
  // ---------------------------------------------------------------------------

  reg  [PHASE_W-1:0] dly_phase_q;
  reg  [ WORD_W-1:0] dly_pack_q;
  reg  [ ADDR_W-1:0] dly_addr_q;
  reg                dly_filled_q;

  wire               dly_wr_en;

  assign dly_wr_en = (dly_phase_q == {PHASE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_phase_q  <= {PHASE_W{1'b0}};
      dly_pack_q   <= {WORD_W{1'b0}};
      dly_addr_q   <= {ADDR_W{1'b0}};
      dly_filled_q <= 1'b0;
    end else begin
      dly_phase_q <= (dly_phase_q == PHASE_LAST[PHASE_W-1:0]) ? {PHASE_W{1'b0}} : dly_phase_q + 1'b1;
      dly_pack_q[dly_phase_q*WIDTH+:WIDTH] <= dly_trim_out;
      if (dly_wr_en) begin
        dly_addr_q <= (dly_addr_q == ADDR_LAST[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : dly_addr_q + 1'b1;
        if (dly_addr_q == ADDR_LAST[ADDR_W-1:0]) begin
          dly_filled_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read and unpack
  // ---------------------------------------------------------------------------

  reg               dly_rd_done_q;
  reg  [WORD_W-1:0] dly_hold_q;
  reg  [ WIDTH-1:0] dly_out_q;

  wire              dly_rd_en;
  wire [WORD_W-1:0] dly_rd_word;

  // The word read is the one the next write replaces. Until every word has
  // been written once the read is skipped and zeros are unpacked instead.
  assign dly_rd_en = dly_filled_q && (dly_phase_q == PHASE_READ[PHASE_W-1:0]);

  sx_ram_2p #(
      .DEPTH (WORDS),
      .WIDTH (WORD_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk        (clk),
      .ram_wr_en  (dly_wr_en),
      .ram_wr_addr(dly_addr_q),
      .ram_wr_data(dly_pack_q),
      .ram_rd_en  (dly_rd_en),
      .ram_rd_addr(dly_addr_q),
      .ram_rd_data(dly_rd_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_rd_done_q <= 1'b0;
      dly_hold_q    <= {WORD_W{1'b0}};
      dly_out_q     <= {WIDTH{1'b0}};
    end else begin
      dly_rd_done_q <= dly_rd_en;
      if (dly_phase_q == PHASE_LAST[PHASE_W-1:0]) begin
        dly_hold_q <= dly_rd_done_q ? dly_rd_word : {WORD_W{1'b0}};
      end
      dly_out_q <= dly_hold_q[dly_phase_q*WIDTH+:WIDTH];
    end
  end

  assign dly_out = dly_out_q;

endmodule
