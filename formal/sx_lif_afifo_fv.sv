// =============================================================================
// sx_lif_afifo_fv.sv : asynchronous FIFO crossing, order and reset proof
// =============================================================================

module sx_lif_afifo_fv #(
    parameter WIDTH     = 2,
    parameter ADDR_W    = 2,
    parameter LANE_SIDE = 0
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             reset_request,
    input logic             lane_request,
    input logic             wr_release,
    input logic             rd_release,
    input logic             wr_follow,
    input logic             rd_follow,
    input logic             afifo_wr_en,
    input logic [WIDTH-1:0] afifo_wr_data,
    input logic             afifo_rd_en,
    input logic             track_pick
);

  // verilog_format: off
  localparam DEPTH = 1 << ADDR_W;
  localparam PTR_W = ADDR_W + 1;
  localparam SYNC_W = 2 * PTR_W;
  localparam SUM_W = PTR_W + 2;
  localparam SLICE_W = 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  // verilog_format: on

  function automatic [PTR_W-1:0] gray_to_bin(input [PTR_W-1:0] gray);
    integer i;
    begin
      gray_to_bin[PTR_W-1] = gray[PTR_W-1];
      for (i = PTR_W - 2; i >= 0; i = i - 1) begin
        gray_to_bin[i] = gray_to_bin[i+1] ^ gray[i];
      end
    end
  endfunction

  // Distance from one pointer forward to another, widened for sums
  function automatic [SUM_W-1:0] ahead(input [PTR_W-1:0] from, input [PTR_W-1:0] to);
    logic [PTR_W-1:0] diff;
    begin
      diff  = to - from;
      ahead = {2'b00, diff};
    end
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // The core request asserts both resets at once. The lane request asserts
  // the lane side at once (the write side of a receive FIFO, LANE_SIDE 0,
  // or the read side of the transmit FIFO, LANE_SIDE 1), and the core side
  // follows on an edge of its own clock that the solver picks. The lane
  // reset is held until the core side is in reset, which the minimum lane
  // reset width guarantees. Every change is made on a falling edge of the
  // side's own clock or asynchronously, so no change meets a rising edge,
  // and the releases are independent.
  logic wr_rst_n;
  logic rd_rst_n;
  logic lane_q;
  logic wr_lane;
  logic rd_lane;
  logic any_request;
  logic wr_async;
  logic rd_async;

  assign wr_lane     = lane_q && LANE_SIDE == 0;
  assign rd_lane     = lane_q && LANE_SIDE == 1;
  assign any_request = reset_request || lane_q;
  assign wr_async    = reset_request || wr_lane;
  assign rd_async    = reset_request || rd_lane;

  initial lane_q = 1'b0;
  initial wr_rst_n = 1'b0;
  initial rd_rst_n = 1'b0;

  if (LANE_SIDE == 0) begin : g_lane_wr
    always @(negedge rd_clk or posedge lane_request) begin
      if (lane_request) begin
        lane_q <= 1'b1;
      end else if (!rd_rst_n) begin
        lane_q <= 1'b0;
      end
    end
  end else begin : g_lane_rd
    always @(negedge wr_clk or posedge lane_request) begin
      if (lane_request) begin
        lane_q <= 1'b1;
      end else if (!wr_rst_n) begin
        lane_q <= 1'b0;
      end
    end
  end

  always @(negedge wr_clk or posedge wr_async) begin
    if (wr_async) begin
      wr_rst_n <= 1'b0;
    end else if (rd_lane && wr_follow) begin
      wr_rst_n <= 1'b0;
    end else if (!any_request && wr_release) begin
      wr_rst_n <= 1'b1;
    end
  end

  always @(negedge rd_clk or posedge rd_async) begin
    if (rd_async) begin
      rd_rst_n <= 1'b0;
    end else if (wr_lane && rd_follow) begin
      rd_rst_n <= 1'b0;
    end else if (!any_request && rd_release) begin
      rd_rst_n <= 1'b1;
    end
  end

  // While the core side has not yet followed a lane reset, it runs against
  // a lane side in reset: the read side may take undefined words and words
  // written may be lost. No property is checked in that window.
  logic window;

  assign window = (wr_lane && rd_rst_n) || (rd_lane && wr_rst_n);

  // ===========================================================================
  // Design
  // ===========================================================================

  logic             afifo_wr_full;
  logic [ ADDR_W:0] afifo_wr_level;
  logic [WIDTH-1:0] afifo_rd_data;
  logic             afifo_rd_empty;
  logic [ ADDR_W:0] afifo_rd_level;

  sx_lif_afifo #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .wr_clk        (wr_clk),
      .wr_rst_n      (wr_rst_n),
      .afifo_wr_en   (afifo_wr_en),
      .afifo_wr_data (afifo_wr_data),
      .afifo_wr_full (afifo_wr_full),
      .afifo_wr_level(afifo_wr_level),
      .rd_clk        (rd_clk),
      .rd_rst_n      (rd_rst_n),
      .afifo_rd_en   (afifo_rd_en),
      .afifo_rd_data (afifo_rd_data),
      .afifo_rd_empty(afifo_rd_empty),
      .afifo_rd_level(afifo_rd_level)
  );

  // ===========================================================================
  // Reference counts and tracked word
  // ===========================================================================

  // Accepts are taken from the ports. The counts have the pointer width, so
  // a count of words in flight above DEPTH is an overflow and a wrap below
  // zero is an underflow.
  logic             wr_accept;
  logic             rd_accept;
  logic [PTR_W-1:0] wr_count_q;
  logic [PTR_W-1:0] rd_count_q;
  logic             wrote_q;
  logic             track_armed_q;
  logic [PTR_W-1:0] track_index_q;
  logic [WIDTH-1:0] track_data_q;
  logic             track_done_q;
  logic [SUM_W-1:0] in_flight;
  logic             track_head;

  assign wr_accept = afifo_wr_en && !afifo_wr_full;
  assign rd_accept = afifo_rd_en && !afifo_rd_empty;
  assign in_flight = ahead(rd_count_q, wr_count_q);

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_count_q    <= {PTR_W{1'b0}};
      wrote_q       <= 1'b0;
      track_armed_q <= 1'b0;
      track_index_q <= {PTR_W{1'b0}};
      track_data_q  <= {WIDTH{1'b0}};
    end else if (wr_accept) begin
      wr_count_q <= wr_count_q + 1'b1;
      wrote_q    <= 1'b1;
      if (!track_armed_q && track_pick) begin
        track_armed_q <= 1'b1;
        track_index_q <= wr_count_q;
        track_data_q  <= afifo_wr_data;
      end
    end
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_count_q   <= {PTR_W{1'b0}};
      track_done_q <= 1'b0;
    end else if (rd_accept) begin
      rd_count_q <= rd_count_q + 1'b1;
      if (track_head) begin
        track_done_q <= 1'b1;
      end
    end
  end

  assign track_head = track_armed_q && !track_done_q && rd_count_q == track_index_q;

  // ===========================================================================
  // Internal state
  // ===========================================================================

  logic [ PTR_W-1:0] wr_bin;
  logic [ PTR_W-1:0] rd_bin;
  logic [SYNC_W-1:0] wr_side_chain;
  logic [SYNC_W-1:0] rd_side_chain;
  logic [ PTR_W-1:0] rd_seen_0;
  logic [ PTR_W-1:0] rd_seen_1;
  logic [ PTR_W-1:0] wr_seen_0;
  logic [ PTR_W-1:0] wr_seen_1;
  logic [ DEPTH-1:0] wr_sel        [SLICES];
  logic [ DEPTH-1:0] rd_sel        [SLICES];
  wire  [ WIDTH-1:0] entry         [ DEPTH];

  assign wr_bin        = u_dut.afifo_wr_bin_q;
  assign rd_bin        = u_dut.afifo_rd_bin_q;
  assign wr_side_chain = u_dut.u_sync_rd_ptr.sync_chain_q;
  assign rd_side_chain = u_dut.u_sync_wr_ptr.sync_chain_q;
  assign rd_seen_0     = gray_to_bin(wr_side_chain[PTR_W-1:0]);
  assign rd_seen_1     = gray_to_bin(wr_side_chain[SYNC_W-1:PTR_W]);
  assign wr_seen_0     = gray_to_bin(rd_side_chain[PTR_W-1:0]);
  assign wr_seen_1     = gray_to_bin(rd_side_chain[SYNC_W-1:PTR_W]);

  for (genvar s = 0; s < SLICES; s = s + 1) begin : g_slice
    localparam LSB = s * SLICE_W;
    localparam BITS = (WIDTH - LSB < SLICE_W) ? WIDTH - LSB : SLICE_W;

    assign wr_sel[s] = u_dut.g_slice[s].wr_sel_q;
    assign rd_sel[s] = u_dut.g_slice[s].rd_sel_q;

    for (genvar e = 0; e < DEPTH; e = e + 1) begin : g_entry
      assign entry[e][LSB+:BITS] = u_dut.g_slice[s].g_entry[e].word_q;
    end

    // Entry selects follow the pointers
    always @* begin
      a_wr_sel : assert (wr_sel[s] == (1 << wr_bin[ADDR_W-1:0]));
      a_rd_sel : assert (rd_sel[s] == (1 << rd_bin[ADDR_W-1:0]));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @* begin
    if (!window) begin
    // No overflow and no underflow
    a_in_flight : assert (in_flight <= DEPTH);
    a_rd_has_word : assert (afifo_rd_empty || in_flight != 0);
    a_wr_level : assert (afifo_wr_level >= in_flight && afifo_wr_level <= DEPTH);
    a_rd_level : assert (afifo_rd_level <= in_flight);

    // Tracked word read at its index with its data
    if (track_head && !afifo_rd_empty) begin
      a_track_data : assert (afifo_rd_data == track_data_q);
    end

    // Empty after reset until the first write
    if (wr_rst_n && rd_rst_n && !wrote_q) begin
      a_rst_empty :
      assert (afifo_rd_empty && afifo_rd_level == 0 && !afifo_wr_full && afifo_wr_level == 0);
    end
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  // Pointer distances along each crossing, read pointer to write pointer
  logic [SUM_W-1:0] rd_chain_low;
  logic [SUM_W-1:0] rd_chain_sum;
  logic [SUM_W-1:0] wr_chain_sum;
  logic [SUM_W-1:0] wr_window;

  assign rd_chain_low = ahead(rd_bin, wr_seen_1) + ahead(wr_seen_1, wr_seen_0);
  assign rd_chain_sum = rd_chain_low + ahead(wr_seen_0, wr_bin);
  assign wr_chain_sum = ahead(rd_seen_1, rd_seen_0) + ahead(rd_seen_0, rd_bin) + in_flight;
  assign wr_window = ahead(rd_seen_1, wr_bin);

  always @* begin
    // Pointers follow the accepted words
    a_wr_ptr : assert (wr_bin == wr_count_q);
    a_rd_ptr : assert (rd_bin == rd_count_q);
    a_wr_gray : assert (u_dut.afifo_wr_gray_q == (wr_bin ^ (wr_bin >> 1)));
    a_rd_gray : assert (u_dut.afifo_rd_gray_q == (rd_bin ^ (rd_bin >> 1)));

    if (!window) begin

    // Synchronizer stages hold older pointers in order
    a_rd_chain : assert (rd_chain_sum == in_flight);
    a_wr_chain : assert (wr_chain_sum == wr_window);
    a_wr_window : assert (wr_window <= DEPTH);

    // A side in reset holds the other side still
    if (!wr_rst_n) begin
      a_wr_rst_rd : assert (rd_bin == 0 && rd_side_chain == 0);
    end
    if (!rd_rst_n) begin
      a_rd_rst_wr : assert (wr_side_chain == 0);
    end
    if (!wrote_q) begin
      a_unwritten : assert (wr_count_q == 0 && rd_count_q == 0);
    end

    // Tracked word waits in its entry
    if (track_armed_q && !track_done_q) begin
      a_track_window : assert (ahead(rd_count_q, track_index_q) < in_flight);
      a_track_entry : assert (entry[track_index_q[ADDR_W-1:0]] == track_data_q);
    end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  // Set once the FIFO has been full, and once reset after that
  logic was_full_q;
  logic reset_after_full_q;

  initial was_full_q = 1'b0;
  initial reset_after_full_q = 1'b0;

  always @(posedge wr_clk) begin
    if (afifo_wr_full) begin
      was_full_q <= 1'b1;
    end
  end

  always @(posedge reset_request) begin
    if (was_full_q) begin
      reset_after_full_q <= 1'b1;
    end
  end

  logic lane_after_full_q;

  initial lane_after_full_q = 1'b0;

  always @(posedge lane_request) begin
    if (was_full_q) begin
      lane_after_full_q <= 1'b1;
    end
  end

  always @* begin
    c_full : cover (wr_rst_n && rd_rst_n && afifo_wr_full);
    c_track_wrapped :
    cover (track_head && !afifo_rd_empty && afifo_rd_en && track_index_q == DEPTH + 1);
    c_write_in_rd_reset : cover (!rd_rst_n && wr_rst_n && in_flight == 2);
    c_reset_when_full : cover (was_full_q && reset_request);
    c_read_after_reset :
    cover (reset_after_full_q && track_head && afifo_rd_en && !afifo_rd_empty && wr_rst_n && rd_rst_n);
    c_lane_window : cover (window && (LANE_SIDE == 0 ? !afifo_rd_empty : !afifo_wr_full && in_flight != 0));
    c_after_lane_reset :
    cover (lane_after_full_q && track_head && afifo_rd_en && !afifo_rd_empty && wr_rst_n && rd_rst_n);
  end

endmodule
