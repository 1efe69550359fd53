// =============================================================================
// sx_dat_chk.sv : bound assertions for the receive data buffer
// =============================================================================

// =============================================================================
// Failure count
// =============================================================================

// Testbenches read the count to fail the running test, because a simulator
// set to continue after $error would otherwise only print the message.
package sx_dat_chk_pkg;
  int unsigned failures = 0;
endpackage

// =============================================================================
// Bank port rules
// =============================================================================

module sx_dat_bank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       bank_rdout_req,
    input logic       bank_direct_req,
    input logic       bank_buffer_req,
    input logic       bank_flip_req,
    input logic [2:0] bank_op_q
);

  localparam logic [2:0] OP_RDFLIP = 3'd2;

  logic bank_stream_req;

  assign bank_stream_req = bank_rdout_req || bank_direct_req || bank_buffer_req;

  // Write buffer never needs a second entry
  a_direct_meets_rdout :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_direct_req && bank_rdout_req))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_direct_meets_rdout");
  end

  a_buffer_meets_rdout :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_buffer_req && bank_rdout_req))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_buffer_meets_rdout");
  end

  a_buffer_meets_direct :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_buffer_req && bank_direct_req))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_buffer_meets_direct");
  end

  // Flips never meet the stream
  a_flip_read_meets_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_flip_req && bank_stream_req))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_read_meets_stream");
  end

  a_flip_write_meets_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !((bank_op_q == OP_RDFLIP) && bank_stream_req))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_write_meets_stream");
  end

  a_flip_meets_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !((bank_op_q == OP_RDFLIP) && bank_flip_req))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_meets_flip");
  end

endmodule

// =============================================================================
// Flip queue limits
// =============================================================================

module sx_dat_fq_chk #(
    parameter DEPTH   = 20,
    parameter LEVEL_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        4:0] fq_push_count,
    input logic [LEVEL_W-1:0] fq_level_q,
    input logic               fq_pop,
    input logic [LEVEL_W-1:0] fq_stored_q
);

  int fq_level_next;

  assign fq_level_next = int'(fq_level_q) + int'(fq_push_count) - int'(fq_pop);

  // Pushes of a cycle fit the room left by the level and the pushes of the
  // cycle before, which is what admission checks
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fq_push_count != 0 |->
                   int'($past(fq_level_q)) + int'($past(fq_push_count)) + int'(fq_push_count) <=
                   DEPTH)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_push_room: %0d pushes after level %0d and %0d pushes", fq_push_count,
           $past(fq_level_q), $past(fq_push_count));
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fq_level_next <= DEPTH)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_no_overflow");
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fq_pop |-> (fq_level_q != 0))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_no_underflow");
  end

  a_storage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fq_stored_q <= fq_level_q)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_storage_bound");
  end

endmodule

// =============================================================================
// Stream delay, write buffer and flip landing
// =============================================================================

module sx_dat_chk #(
    parameter NF = 12
) (
    input logic             clk,
    input logic             rst_n,
    input logic             aln_rx_valid,
    input logic             aln_rx_sof,
    input logic             sys_rx_valid,
    input logic             sys_rx_sof,
    input logic             dat_rd_valid_q0,
    input logic [     12:0] dat_rd_addr,
    input logic [     95:0] dat_bk_buffer_req_q1,
    input logic [      5:0] dat_wr_row_q1,
    input logic [   NF-1:0] itr_flip_valid,
    input logic [NF*11-1:0] itr_flip_word,
    input logic [ 32*5-1:0] dat_fq_level,
    input logic [     31:0] dat_done_valid,
    input logic             dat_sf_start,
    input logic [      5:0] dat_sf_base,
    input logic [     12:0] dat_wr_addr,
    input logic [      5:0] itr_flip_base,
    input logic [     31:0] dat_fq_rd_req,
    input logic [ 32*6-1:0] dat_fq_rd_pair,
    input logic [ 32*6-1:0] dat_fq_rd_row
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam int QUEUES = 32;

  // ---------------------------------------------------------------------------
  // Output valid is input valid delayed
  // ---------------------------------------------------------------------------

  int unsigned chk_edges;
  int unsigned chk_slot;
  logic [1:0] chk_history[SX_DAT_DELAY];
  logic [1:0] chk_expect;

  // Circular history of valid and sof, one entry per edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_edges <= 0;
      chk_slot  <= 0;
    end else begin
      if (chk_edges <= SX_DAT_DELAY) chk_edges <= chk_edges + 1;
      chk_slot <= (chk_slot == SX_DAT_DELAY - 1) ? 0 : chk_slot + 1;
    end
  end

  always_ff @(posedge clk) begin
    chk_history[chk_slot] <= {aln_rx_sof, aln_rx_valid};
  end

  assign chk_expect = chk_history[chk_slot];

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chk_edges >= SX_DAT_DELAY) |-> (sys_rx_valid == chk_expect[0]))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_valid_delay");
  end

  a_sof_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chk_edges >= SX_DAT_DELAY) |-> (sys_rx_sof == chk_expect[1]))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_sof_delay");
  end

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chk_edges < SX_DAT_DELAY) |-> !sys_rx_valid && !sys_rx_sof)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_quiet_after_reset");
  end

  // ---------------------------------------------------------------------------
  // Buffered word is never read
  // ---------------------------------------------------------------------------

  // The buffered word was written a cycle ago and is read out a full delay
  // later, which is why the buffer has no read forwarding.
  a_buffer_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(dat_rd_valid_q0 &&
                     dat_bk_buffer_req_q1[{dat_rd_addr[12:7], dat_rd_addr[0]}] &&
                     (dat_rd_addr[6:1] == dat_wr_row_q1)))
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_buffer_not_read");
  end

  // ---------------------------------------------------------------------------
  // Flip landing bound
  // ---------------------------------------------------------------------------

  int unsigned chk_cycle;
  int unsigned chk_due        [QUEUES][$];
  logic        chk_late;
  logic        chk_unexpected;

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned rank  [QUEUES];
    int          queue;
    int unsigned level;
    if (!rst_n) begin
      chk_cycle <= 0;
      chk_late <= 1'b0;
      chk_unexpected <= 1'b0;
      for (int q = 0; q < QUEUES; q++) chk_due[q].delete();
    end else begin
      chk_cycle <= chk_cycle + 1;
      chk_late <= 1'b0;
      chk_unexpected <= 1'b0;

      // Reports seen now landed at the previous edge
      for (int q = 0; q < QUEUES; q++) begin
        if (dat_done_valid[q]) begin
          if (chk_due[q].size() == 0) begin
            chk_unexpected <= 1'b1;
          end else begin
            if (chk_cycle - 1 > chk_due[q][0]) chk_late <= 1'b1;
            void'(chk_due[q].pop_front());
          end
        end
        if (chk_due[q].size() != 0 && chk_due[q][0] < chk_cycle) chk_late <= 1'b1;
        rank[q] = 0;
      end

      // Deadlines of new pushes
      for (int lane = 0; lane < NF; lane++) begin
        if (itr_flip_valid[lane]) begin
          queue = 2 * int'(itr_flip_word[lane*11+7+:4]) + int'(itr_flip_word[lane*11]);
          level = int'(dat_fq_level[queue*5+:5]);
          chk_due[queue].push_back(
              chk_cycle + SX_FLIP_LAT + SX_FLIP_CYCLES * (level + rank[queue]));
          rank[queue]++;
        end
      end
    end
  end

  a_flip_late :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_late)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_late");
  end

  a_flip_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_unexpected)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_unexpected");
  end

  // ---------------------------------------------------------------------------
  // Flips land on live words of their own superframe
  // ---------------------------------------------------------------------------

  localparam int LAND_STAGES = 2;

  int unsigned live_due       [QUEUES][$];
  int unsigned live_base      [3];
  logic        [2:0] live_base_valid;
  logic        live_foreign;
  logic        live_dead_push;
  logic        live_order;
  logic        live_dead_land;
  int unsigned live_address;
  logic        [LAND_STAGES-1:0] land_valid;
  int unsigned land_address [LAND_STAGES];

  // Written and not yet read: from the read pointer up to the write pointer
  function automatic logic live(input int unsigned address);
    int unsigned distance;
    int unsigned span;
    distance = (address + SX_DAT_WORDS - int'(dat_rd_addr)) % SX_DAT_WORDS;
    span     = (int'(dat_wr_addr) + SX_DAT_WORDS - int'(dat_rd_addr)) % SX_DAT_WORDS;
    return distance < span;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned word;
    int unsigned address;
    int          queue;
    logic        known;
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) live_due[q].delete();
      live_base_valid <= '0;
      live_foreign    <= 1'b0;
      live_dead_push  <= 1'b0;
      live_order      <= 1'b0;
      live_dead_land  <= 1'b0;
      land_valid      <= '0;
    end else begin
      live_foreign   <= 1'b0;
      live_dead_push <= 1'b0;
      live_order     <= 1'b0;
      live_dead_land <= 1'b0;

      // Bases of the superframes that can still be in the buffer
      if (dat_sf_start) begin
        live_base[0]    <= int'(dat_sf_base);
        live_base[1]    <= live_base[0];
        live_base[2]    <= live_base[1];
        live_base_valid <= {live_base_valid[1:0], 1'b1};
      end

      // Pushed flips, at word base * 128 + word
      for (int lane = 0; lane < NF; lane++) begin
        if (itr_flip_valid[lane]) begin
          word  = int'(itr_flip_word[lane*11+:11]);
          known = 1'b0;
          for (int index = 0; index < 3; index++)
            if (live_base_valid[index] && live_base[index] == int'(itr_flip_base)) known = 1'b1;
          address = (int'(itr_flip_base) * SX_DAT_PAIR_WORDS + word) % SX_DAT_WORDS;
          if (!known || word >= SX_SF_WORDS) live_foreign <= 1'b1;
          if (!live(address)) begin
            live_dead_push <= 1'b1;
            live_address   <= address;
          end
          queue = 2 * int'(word / SX_DAT_PAIR_WORDS) + int'(word % 2);
          live_due[queue].push_back(address);
        end
      end

      // Flip reads leave each queue in order and write two edges later
      land_valid <= land_valid << 1;
      for (int s = 1; s < LAND_STAGES; s++) land_address[s] <= land_address[s-1];
      for (int q = 0; q < QUEUES; q++) begin
        if (dat_fq_rd_req[q]) begin
          address = int'(dat_fq_rd_pair[q*6+:6]) * SX_DAT_PAIR_WORDS +
              2 * int'(dat_fq_rd_row[q*6+:6]) + (q % 2);
          if (live_due[q].size() == 0 || live_due[q][0] != address) live_order <= 1'b1;
          if (live_due[q].size() != 0) void'(live_due[q].pop_front());
          land_valid[0]   <= 1'b1;
          land_address[0] <= address;
        end
      end
      if (land_valid[LAND_STAGES-1] && !live(land_address[LAND_STAGES-1])) begin
        live_dead_land <= 1'b1;
        live_address   <= land_address[LAND_STAGES-1];
      end
    end
  end

  a_flip_own_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) !live_foreign)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_own_pairs: flip base or word outside a superframe in the buffer");
  end

  a_flip_pushed_live :
  assert property (@(posedge clk) disable iff (!rst_n) !live_dead_push)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_pushed_live: address %0d not between read %0d and write pointers",
           live_address, dat_rd_addr);
  end

  a_flip_queue_address :
  assert property (@(posedge clk) disable iff (!rst_n) !live_order)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_queue_address: flip read of an address that was not pushed next");
  end

  a_flip_lands_live :
  assert property (@(posedge clk) disable iff (!rst_n) !live_dead_land)
  else begin
    sx_dat_chk_pkg::failures++;
    $error("a_flip_lands_live: flip lands on address %0d outside the live words", live_address);
  end

endmodule

// =============================================================================
// Binds
// =============================================================================

bind sx_dat sx_dat_chk #(
    .NF(NF)
) u_sx_dat_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .aln_rx_valid        (aln_rx_valid),
    .aln_rx_sof          (aln_rx_sof),
    .sys_rx_valid        (sys_rx_valid),
    .sys_rx_sof          (sys_rx_sof),
    .dat_rd_valid_q0     (dat_rd_valid_q0),
    .dat_rd_addr         (dat_rd_addr),
    .dat_bk_buffer_req_q1(dat_bk_buffer_req_q1),
    .dat_wr_row_q1       (dat_wr_row_q1),
    .itr_flip_valid      (itr_flip_valid),
    .itr_flip_word       (itr_flip_word),
    .dat_fq_level        (dat_fq_level),
    .dat_done_valid      (dat_done_valid),
    .dat_sf_start        (dat_sf_start),
    .dat_sf_base         (dat_sf_base),
    .dat_wr_addr         (dat_wr_addr),
    .itr_flip_base       (itr_flip_base),
    .dat_fq_rd_req       (dat_fq_rd_req),
    .dat_fq_rd_pair      (dat_fq_rd_pair),
    .dat_fq_rd_row       (dat_fq_rd_row)
);

bind sx_dat_fq sx_dat_fq_chk #(
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_sx_dat_fq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fq_push_count(fq_push_count),
    .fq_level_q   (fq_level_q),
    .fq_pop       (fq_pop),
    .fq_stored_q  (fq_stored_q)
);

bind sx_dat_bank sx_dat_bank_chk u_sx_dat_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bank_rdout_req (bank_rdout_req),
    .bank_direct_req(bank_direct_req),
    .bank_buffer_req(bank_buffer_req),
    .bank_flip_req  (bank_flip_req),
    .bank_op_q      (bank_op_q)
);
