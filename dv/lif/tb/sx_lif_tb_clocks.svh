// =============================================================================
// sx_lif_tb_clocks.svh : core and lane clocks, lane resets and lane data
// =============================================================================

// ---------------------------------------------------------------------------
// Settings
// ---------------------------------------------------------------------------
real    rx_period;
real    tx_period;
real    jitter;
real    rx_phase         [4];
real    tx_phase;
bit     clocks_go;
bit     tx_feeds_rx;
sx_rng  jitter_rng       [5];

// Lane state seen by the tests
bit     lane_stopped     [4];
bit     rx_rst_req       [4];
bit     rx_rst_now       [4];
longint rx_release_k     [4];
longint rx_k             [4];
real    rx_side_end      [4];
bit     tx_rst_req;
longint tx_release_k;
longint tx_k;
real    tx_side_end;
longint tx_lane_cycles;
longint tx_fill_in_reset;
longint tx_data_in_reset;
longint tx_pushed;
longint tx_gaps_seen;
bit     tx_rst_now;
bit     tx_edge_log_on;
real    tx_edge_log      [$];

// Every clock starts a few nanoseconds into the reset
initial begin
  clk = 1'b0;
  wait (clocks_go);
  #(5000.0);
  forever #(CORE_PERIOD / 2.0) clk = ~clk;
end

function automatic real jitter_at(int index);
  if (jitter == 0.0) return 0.0;
  return jitter * (real'(jitter_rng[index].below(2001)) - 1000.0) / 1000.0;
endfunction

// ---------------------------------------------------------------------------
// Receive lanes
// ---------------------------------------------------------------------------
// The word of edge k + 1 is presented at the falling edge before it. A
// stopped lane keeps counting its edges, so that it resumes at the channel
// position that real time has reached. rx_rst_now pulls the lane reset low
// at any time, ahead of the lane's own falling edge.
//
// The lock model takes every word from the fourth lane edge after a reset,
// because the specification lets the FIFO take the third or the fourth
// first. No test places a marker where the two differ.
for (genvar lane = 0; lane < 4; lane++) begin : g_rx_lane
  logic        lane_clk;
  logic [63:0] lane_word;
  logic        lane_rst_n;
  assign rx_lane_clk[lane]          = lane_clk;
  assign rx_lane_data[64*lane+:64]  = lane_word;
  assign rx_lane_rst_n[lane]        = lane_rst_n && !rx_rst_now[lane];

  initial begin
    real    base;
    real    t_edge;
    real    t_next;
    longint k;
    int     edges_out;
    int     edges_taken;
    lane_clk    = 1'b0;
    lane_word   = '0;
    lane_rst_n  = 1'b1;
    edges_out   = 0;
    edges_taken = 0;

    // The lane reset falls with the core reset, so that the asynchronous
    // resets see an edge before the first clock edge
    wait (clocks_go);
    lane_rst_n = 1'b0;
    base   = $realtime + 5000.0 + rx_phase[lane];
    k      = 0;
    t_edge = base;
    forever begin
      #(t_edge - $realtime);
      if (!lane_stopped[lane]) begin
        lane_clk = 1'b1;
        if (rst_n && lane_rst_n) edges_out++;
        else edges_out = 0;
        if (edges_out == 3) rx_side_end[lane] = t_edge;

        // Lock model
        if (rst_n && rx_lane_rst_n[lane]) edges_taken++;
        else begin
          if (edges_taken > 0) lif_l_restart(lane);
          edges_taken = 0;
        end
        if (edges_taken >= 4) lif_l_word(lane, k, lane_word, t_edge);
      end
      rx_k[lane] = k;
      t_next = base + real'(k + 1) * rx_period + jitter_at(lane);
      #((t_edge + t_next) / 2.0 - $realtime);
      lane_clk = 1'b0;
      if (rx_rst_req[lane]) lane_rst_n = 1'b0;
      else if (!lane_rst_n && k + 1 >= rx_release_k[lane]) lane_rst_n = 1'b1;
      if (!lane_stopped[lane]) lane_word = 64'(lif_c_pop(lane, k + 1, t_next));
      k++;
      t_edge = t_next;
    end
  end
end

// ---------------------------------------------------------------------------
// Transmit lane clock
// ---------------------------------------------------------------------------
// The lane words of each edge are checked against the model at the falling
// edge after it and, in the loop, handed to the channel.
logic tx_rst_drive;
assign tx_lane_rst_n = tx_rst_drive && !tx_rst_now;

initial begin
  real        base;
  real        t_edge;
  real        t_next;
  longint     k;
  longint     meta;
  int         edges_out;
  bit         in_reset;
  tx_lane_clk  = 1'b0;
  tx_rst_drive = 1'b1;
  edges_out    = 0;
  wait (clocks_go);
  tx_rst_drive = 1'b0;
  base   = $realtime + 5000.0 + tx_phase;
  k      = 0;
  t_edge = base;
  forever begin
    #(t_edge - $realtime);
    tx_lane_clk = 1'b1;
    in_reset    = !(rst_n && tx_lane_rst_n);
    if (tx_edge_log_on) tx_edge_log.push_back($realtime);
    if (!in_reset) edges_out++;
    else edges_out = 0;
    if (edges_out == 3) tx_side_end = t_edge;
    if (edges_out >= 3) tx_lane_cycles++;
    tx_k   = k;
    t_next = base + real'(k + 1) * tx_period + jitter_at(4);
    #((t_edge + t_next) / 2.0 - $realtime);
    tx_lane_clk = 1'b0;

    // Lane words of this edge
    if (in_reset || edges_out < 3) begin
      if (tx_lane_data == {256{1'b1}}) tx_fill_in_reset++;
      else tx_data_in_reset++;
    end
    meta = txc.lane_word(tx_lane_data);
    if (tx_feeds_rx) begin
      // A gap in the transmit lanes moves every later lane word
      if (txc.gap_runs != tx_gaps_seen) rxc.disturb(tx_pushed);
      tx_gaps_seen = txc.gap_runs;
      lif_c_push(longint'(tx_lane_data[63:0]), longint'(tx_lane_data[127:64]),
                 longint'(tx_lane_data[191:128]), longint'(tx_lane_data[255:192]), meta);
      tx_pushed++;
    end

    if (tx_rst_req) tx_rst_drive = 1'b0;
    else if (!tx_rst_drive && k + 1 >= tx_release_k) tx_rst_drive = 1'b1;
    k++;
    t_edge = t_next;
  end
end

// ---------------------------------------------------------------------------
// Setup
// ---------------------------------------------------------------------------
task automatic clocks_setup(int rx_ppm, int tx_ppm, real jitter_ps);
  rx_period = LANE_NOMINAL * (1.0 + real'(rx_ppm) * 1.0e-6);
  tx_period = LANE_NOMINAL * (1.0 + real'(tx_ppm) * 1.0e-6);
  if (tx_feeds_rx) rx_period = tx_period;
  jitter = jitter_ps;
  for (int index = 0; index < 5; index++) jitter_rng[index] = new(seed + 64'(17 * index + 5));
  for (int lane = 0; lane < 4; lane++) begin
    rx_phase[lane]     = real'(rng.below(1000)) * rx_period / 1000.0;
    rx_rst_req[lane]   = 1'b0;
    rx_release_k[lane] = 0;
    rx_side_end[lane]  = 0.0;
    rx_rst_now[lane]   = 1'b0;
  end
  tx_rst_now = 1'b0;
  tx_phase     = real'(rng.below(1000)) * tx_period / 1000.0;
  tx_rst_req   = 1'b0;
  tx_release_k = 0;
  $display("clocks: core %0.1f ps, receive lanes %0.4f ps (%0d ppm), transmit lane %0.4f ps (%0d ppm), jitter %0.0f ps peak",
           CORE_PERIOD, rx_period, tx_feeds_rx ? tx_ppm : rx_ppm, tx_period, tx_ppm, jitter_ps);
endtask
