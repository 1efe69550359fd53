// =============================================================================
// sx_lif_afifo_chk.sv : asynchronous FIFO pointers, order and count
// =============================================================================

module sx_lif_afifo_chk #(
    parameter WIDTH  = 64,
    parameter ADDR_W = 4
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             afifo_wr_en,
    input logic [WIDTH-1:0] afifo_wr_data,
    input logic             afifo_wr_full,
    input logic [ ADDR_W:0] afifo_wr_level,
    input logic             afifo_wr_accept,
    input logic [ ADDR_W:0] afifo_wr_bin_q,
    input logic [ ADDR_W:0] afifo_wr_gray_q,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             afifo_rd_en,
    input logic [WIDTH-1:0] afifo_rd_data,
    input logic             afifo_rd_empty,
    input logic [ ADDR_W:0] afifo_rd_level,
    input logic             afifo_rd_accept,
    input logic [ ADDR_W:0] afifo_rd_bin_q,
    input logic [ ADDR_W:0] afifo_rd_gray_q
);

  localparam int DEPTH = 1 << ADDR_W;
  localparam int SHADOW_DEPTH = 4 * DEPTH;

  // ===========================================================================
  // Shadow of the stored words
  // ===========================================================================

  // Both counts restart once both sides have been in reset together. A lane
  // reset takes the lane side at once and the clk side two or three clk
  // edges later, and the clk side may take undefined words in between, so
  // the checks that compare the two sides are off from the first side's
  // reset until both are in reset.
  logic        [WIDTH-1:0] shadow      [SHADOW_DEPTH];
  bit                      apart = 1'b0;
  int unsigned             write_count;
  int unsigned             read_count;
  int                      stored;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      write_count <= 0;
    end else if (afifo_wr_accept) begin
      shadow[write_count%SHADOW_DEPTH] <= afifo_wr_data;
      write_count                      <= write_count + 1;
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_count <= 0;
    end else if (afifo_rd_accept) begin
      read_count <= read_count + 1;
    end
  end

  always @(negedge wr_rst_n) if (rd_rst_n) apart = 1'b1;
  always @(negedge rd_rst_n) if (wr_rst_n) apart = 1'b1;
  always @(wr_rst_n or rd_rst_n) if (!wr_rst_n && !rd_rst_n) apart = 1'b0;

  assign stored = int'(write_count - read_count);

  // ===========================================================================
  // Write side
  // ===========================================================================

  a_wr_accept :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      afifo_wr_accept == (afifo_wr_en && !afifo_wr_full))
  else
    $error(
        "a_wr_accept: write accepted %0b with enable %0b, full %0b",
        afifo_wr_accept,
        afifo_wr_en,
        afifo_wr_full
    );

  a_wr_full_holds :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      (afifo_wr_en && afifo_wr_full) |=> (afifo_wr_bin_q == $past(
      afifo_wr_bin_q
  )))
  else $error("a_wr_full_holds: write pointer moved on a write into a full FIFO");

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) $countones(
      afifo_wr_gray_q ^ $past(afifo_wr_gray_q)
  ) <= 1)
  else
    $error(
        "a_wr_gray_step: write gray pointer %0h after %0h", afifo_wr_gray_q, $past(afifo_wr_gray_q)
    );

  a_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      afifo_wr_gray_q == (afifo_wr_bin_q ^ (afifo_wr_bin_q >> 1)))
  else $error("a_wr_gray_code: gray pointer does not encode the write pointer");

  a_wr_no_excess :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || apart) stored <= DEPTH)
  else $error("a_wr_no_excess: %0d words stored in %0d entries", stored, DEPTH);

  a_wr_level_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || apart)
      int'(afifo_wr_level) >= stored && int'(afifo_wr_level) <= DEPTH)
  else $error("a_wr_level_bound: write level %0d with %0d stored", afifo_wr_level, stored);

  a_wr_empty_after_reset :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || apart)
      (write_count == 0) |-> (afifo_wr_level == 0 && !afifo_wr_full))
  else $error("a_wr_empty_after_reset: write level %0d before the first write", afifo_wr_level);

  // ===========================================================================
  // Read side
  // ===========================================================================

  a_rd_accept :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      afifo_rd_accept == (afifo_rd_en && !afifo_rd_empty))
  else
    $error(
        "a_rd_accept: read accepted %0b with enable %0b, empty %0b",
        afifo_rd_accept,
        afifo_rd_en,
        afifo_rd_empty
    );

  a_rd_empty_holds :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      (afifo_rd_en && afifo_rd_empty) |=> (afifo_rd_bin_q == $past(
      afifo_rd_bin_q
  )))
  else $error("a_rd_empty_holds: read pointer moved on a read from an empty FIFO");

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) $countones(
      afifo_rd_gray_q ^ $past(afifo_rd_gray_q)
  ) <= 1)
  else
    $error(
        "a_rd_gray_step: read gray pointer %0h after %0h", afifo_rd_gray_q, $past(afifo_rd_gray_q)
    );

  a_rd_gray_code :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      afifo_rd_gray_q == (afifo_rd_bin_q ^ (afifo_rd_bin_q >> 1)))
  else $error("a_rd_gray_code: gray pointer does not encode the read pointer");

  a_rd_stored :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || apart) afifo_rd_accept |-> stored > 0)
  else $error("a_rd_stored: read of word %0d with none stored", read_count);

  a_rd_level_bound :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || apart) int'(afifo_rd_level) <= stored)
  else $error("a_rd_level_bound: read level %0d with %0d stored", afifo_rd_level, stored);

  // The write count is taken across the crossing, which is safe here because
  // the read side cannot see a write earlier than two read-clock edges later.
  a_rd_empty_after_reset :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || apart)
      (write_count == 0) |-> (afifo_rd_empty && afifo_rd_level == 0))
  else $error("a_rd_empty_after_reset: read side not empty before the first write");

  a_rd_order :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || apart)
      afifo_rd_accept |-> afifo_rd_data == shadow[read_count%SHADOW_DEPTH])
  else
    $error(
        "a_rd_order: word %0d read as %0h, written as %0h",
        read_count,
        afifo_rd_data,
        shadow[read_count%SHADOW_DEPTH]
    );

endmodule

bind sx_lif_afifo sx_lif_afifo_chk #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_sx_lif_afifo_chk (
    .wr_clk         (wr_clk),
    .wr_rst_n       (wr_rst_n),
    .afifo_wr_en    (afifo_wr_en),
    .afifo_wr_data  (afifo_wr_data),
    .afifo_wr_full  (afifo_wr_full),
    .afifo_wr_level (afifo_wr_level),
    .afifo_wr_accept(afifo_wr_accept),
    .afifo_wr_bin_q (afifo_wr_bin_q),
    .afifo_wr_gray_q(afifo_wr_gray_q),
    .rd_clk         (rd_clk),
    .rd_rst_n       (rd_rst_n),
    .afifo_rd_en    (afifo_rd_en),
    .afifo_rd_data  (afifo_rd_data),
    .afifo_rd_empty (afifo_rd_empty),
    .afifo_rd_level (afifo_rd_level),
    .afifo_rd_accept(afifo_rd_accept),
    .afifo_rd_bin_q (afifo_rd_bin_q),
    .afifo_rd_gray_q(afifo_rd_gray_q)
);
