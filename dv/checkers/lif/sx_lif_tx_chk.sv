// =============================================================================
// sx_lif_tx_chk.sv : transmit requests, entries and lane fill
// =============================================================================

module sx_lif_tx_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         txq_core_rst_n,
    input logic         tx_valid,
    input logic         tx_req,
    input logic         tx_lane_clk,
    input logic         tx_lane_rst_n,
    input logic [255:0] tx_lane_data,
    input logic         txf_wr_en,
    input logic         txq_wr_en,
    input logic         txq_lane_ready,
    input logic         txq_rd_en,
    input logic         txq_rd_empty
);

  // verilog_format: off
  // The first entry of a word taken at edge E is written at edge E + 5
  localparam int ENTRY_LAT = 5;
  // A lane cycle is requested at most two synchronizer edges, the gray and
  // request registers and one clk phase after it, about 3.4 lane cycles
  localparam int REQ_LAG_MAX = 5;
  localparam logic [255:0] FILL_ENTRY = {256{1'b1}};
  // verilog_format: on

  // ===========================================================================
  // Request credit
  // ===========================================================================

  // The lane count restarts at the fall of the lane reset and the request
  // count two or three clk edges later, when the core side takes it. Requests
  // may go on in between, so the credit is not checked while the lane reset
  // is low.
  int unsigned lane_cycles;
  int unsigned requests;
  int          outstanding;

  always @(posedge tx_lane_clk or negedge tx_lane_rst_n) begin
    if (!tx_lane_rst_n) begin
      lane_cycles <= 0;
    end else begin
      lane_cycles <= lane_cycles + 1;
    end
  end

  always @(posedge clk or negedge txq_core_rst_n) begin
    if (!txq_core_rst_n) begin
      requests <= 0;
    end else if (tx_req) begin
      requests <= requests + 1;
    end
  end

  assign outstanding = int'(lane_cycles - requests);

  a_req_in_reset :
  assert property (@(posedge clk) !txq_core_rst_n |-> !tx_req)
  else $error("a_req_in_reset: tx_req during the reset of the FIFO core side");

  a_req_not_ahead :
  assert property (@(posedge clk) disable iff (!txq_core_rst_n || !tx_lane_rst_n)
      tx_req |-> outstanding > 0)
  else $error("a_req_not_ahead: request %0d with %0d lane cycles", requests, lane_cycles);

  a_req_lag :
  assert property (@(posedge clk) disable iff (!txq_core_rst_n) outstanding <= REQ_LAG_MAX)
  else $error("a_req_lag: %0d lane cycles not requested", outstanding);

  // ===========================================================================
  // One entry per valid word
  // ===========================================================================

  // The entries of a sent pair are written once its odd word is known, so an
  // even word may wait for its partner. Every other entry leaves within
  // ENTRY_LAT + 1 edges of its word.
  int unsigned core_cycles;
  longint      words;
  longint      entries;
  longint      words_now;
  longint      entries_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_cycles <= 0;
      words       <= 0;
      entries     <= 0;
    end else begin
      if (core_cycles <= ENTRY_LAT) core_cycles <= core_cycles + 1;
      words   <= words_now;
      entries <= entries_now;
    end
  end

  assign words_now   = words + longint'(tx_valid);
  assign entries_now = entries + longint'(txf_wr_en);

  a_entry_after_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_cycles > ENTRY_LAT |-> entries_now <= $past(
      words_now, ENTRY_LAT
  ))
  else
    $error(
        "a_entry_after_word: %0d entries for %0d words", entries_now, $past(words_now, ENTRY_LAT)
    );

  a_entry_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) core_cycles > ENTRY_LAT |-> $past(
      words_now, ENTRY_LAT + 1
  ) - entries_now <= 1)
  else
    $error(
        "a_entry_per_word: %0d entries for %0d words", entries_now, $past(words_now, ENTRY_LAT + 1)
    );

  a_entry_gate :
  assert property (@(posedge clk) disable iff (!txq_core_rst_n)
      txq_wr_en == (txf_wr_en && txq_lane_ready))
  else $error("a_entry_gate: entry written while the lane side is in reset");

  // ===========================================================================
  // Lane fill
  // ===========================================================================

  a_fill_in_reset :
  assert property (@(posedge tx_lane_clk) !tx_lane_rst_n |-> tx_lane_data == FILL_ENTRY)
  else $error("a_fill_in_reset: lane data not fill in reset");

  a_fill_unless_read :
  assert property (@(posedge tx_lane_clk) disable iff (!tx_lane_rst_n) !$past(
      txq_rd_en && !txq_rd_empty
  ) |-> tx_lane_data == FILL_ENTRY)
  else $error("a_fill_unless_read: lane data not fill without an entry read");

endmodule

bind sx_lif_tx sx_lif_tx_chk u_sx_lif_tx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .txq_core_rst_n(txq_core_rst_n),
    .tx_valid      (tx_valid),
    .tx_req        (tx_req),
    .tx_lane_clk   (tx_lane_clk),
    .tx_lane_rst_n (tx_lane_rst_n),
    .tx_lane_data  (tx_lane_data),
    .txf_wr_en     (txf_wr_en),
    .txq_wr_en     (txq_wr_en),
    .txq_lane_ready(txq_lane_ready),
    .txq_rd_en     (txq_rd_en),
    .txq_rd_empty  (txq_rd_empty)
);
