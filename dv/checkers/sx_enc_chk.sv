// =============================================================================
// sx_enc_chk.sv : encoder assertions and parity timing monitors
// =============================================================================

// =============================================================================
// Delay buffer
// =============================================================================

module sx_enc_buf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enc_in_valid,
    input logic        rd_valid,
    input logic        wr_blocked,
    input logic        wr_direct,
    input logic        buf_pend_valid_q,
    input logic [ 3:0] wr_macro,
    input logic [ 3:0] rd_macro,
    input logic [ 3:0] pend_macro,
    input logic [11:0] buf_wr_ptr_q,
    input logic [11:0] buf_rd_ptr_q
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  int unsigned in_flight;
  int unsigned waits;
  int unsigned wait_runs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
      waits     <= 0;
      wait_runs <= 0;
    end else begin
      in_flight <= in_flight + int'(enc_in_valid) - int'(rd_valid);
      if (wr_blocked) waits <= waits + 1;
      if (wr_blocked && buf_pend_valid_q) wait_runs <= wait_runs + 1;
    end
  end

  final begin
    $display("ENC_BUF_CHK write_waits=%0d back_to_back=%0d", waits, wait_runs);
  end

  // Write buffer
  a_pend_free_of_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_pend_valid_q |-> !(rd_valid && (rd_macro == pend_macro)));

  a_pend_free_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_pend_valid_q && wr_direct) |-> (wr_macro != pend_macro));

  a_pend_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_pend_valid_q |=> (!buf_pend_valid_q || $past(
      wr_blocked
  )));

  // Occupancy
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> (in_flight > 0));

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= SX_ENC_WORDS - SX_ENC_MACRO_WORDS);

  a_pointer_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      12'(buf_wr_ptr_q - buf_rd_ptr_q) == 12'(in_flight));

  c_write_waits :
  cover property (@(posedge clk) disable iff (!rst_n) wr_blocked);

  c_write_waits_twice :
  cover property (@(posedge clk) disable iff (!rst_n) wr_blocked ##1 wr_blocked);

endmodule

// =============================================================================
// Solver
// =============================================================================

module sx_enc_solve_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       syn_done,
    input logic       solve_valid_s2,
    input logic [8:0] solve_index_s2
);

  localparam int SOLVE_BUDGET = 576;

  int unsigned busy_cycles;
  logic        busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      busy_cycles <= 0;
    end else if (syn_done) begin
      busy        <= 1'b1;
      busy_cycles <= 0;
    end else if (busy) begin
      busy_cycles <= busy_cycles + 1;
      if (solve_valid_s2 && (solve_index_s2 == 9'd511)) busy <= 1'b0;
    end
  end

  a_one_solve :
  assert property (@(posedge clk) disable iff (!rst_n) syn_done |-> !busy);

  a_solve_budget :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= SOLVE_BUDGET);

  // Rows leave in order, one per cycle, with no gap inside a superframe
  a_row_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      (solve_valid_s2 && (solve_index_s2 != 9'd511)) |=>
      (solve_valid_s2 && (solve_index_s2 == $past(
      solve_index_s2
  ) + 9'd1)));

  a_row_first :
  assert property (@(posedge clk) disable iff (!rst_n) (solve_valid_s2 && !$past(
      solve_valid_s2
  )) |-> (solve_index_s2 == 9'd0));

endmodule

// =============================================================================
// FEC mux
// =============================================================================

module sx_enc_mux_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       buf_out_valid,
    input logic       buf_out_sfs,
    input logic       mux_active_q,
    input logic [7:0] mux_pos_q,
    input logic       mux_rd_hi_en,
    input logic       mux_rd_lo_en
);

  a_pos_range :
  assert property (@(posedge clk) disable iff (!rst_n) mux_pos_q <= 8'd254);

  // Superframes never overlap on this path
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) buf_out_sfs |-> !mux_active_q);

  a_fec_in_superframe :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mux_rd_hi_en || mux_rd_lo_en) |-> (buf_out_valid && mux_active_q));

endmodule

// =============================================================================
// Parity readiness
// =============================================================================

module sx_enc_chk (
    input logic clk,
    input logic rst_n,
    input logic aln_tx_valid,
    input logic line_tx_valid,
    input logic enc_in_valid_s0,
    input logic enc_in_sfs_s0,
    input logic syn_done,
    input logic solve_row_valid,
    input logic [8:0] solve_row_index,
    input logic solve_page,
    input logic mux_rd_hi_en,
    input logic mux_rd_lo_en,
    input logic mux_rd_page,
    input logic buf_out_sfs,
    input logic mux_active,
    input logic mux_page
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  longint       now;
  logic   [1:0] page_ready;
  logic         page_first_read;
  longint       ready_at        [2];

  // Input side of the superframe in progress
  int           in_words;
  longint       in_last_at;
  logic         in_ended;
  longint       tail;
  longint       tail_max;
  longint       slack_min;
  int           solves;
  longint       solve_start;
  longint       solve_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now             <= 0;
      page_ready      <= 2'b00;
      page_first_read <= 1'b0;
      in_words        <= -1;
      in_last_at      <= 0;
      in_ended        <= 1'b0;
      tail_max        <= 0;
      slack_min       <= 1 << 30;
      solves          <= 0;
      solve_max       <= 0;
    end else begin
      now <= now + 1;

      if (enc_in_valid_s0) begin
        if (enc_in_sfs_s0) begin
          in_words <= 1;
          in_ended <= 1'b0;
        end else if (in_words > 0) begin
          in_words <= in_words + 1;
          if (in_words + 1 == SX_SF_WORDS) begin
            in_last_at <= now;
            in_ended   <= 1'b1;
          end
        end
      end

      if (syn_done) begin
        if (tail > tail_max) tail_max <= tail;
        page_ready[~solve_page] <= 1'b0;
        solve_start             <= now;
      end

      if (solve_row_valid && (solve_row_index == 9'd511)) begin
        page_ready[solve_page] <= 1'b1;
        ready_at[solve_page]   <= now;
        solves                 <= solves + 1;
        if (now - solve_start > solve_max) solve_max <= now - solve_start;
      end

      if (buf_out_sfs) begin
        page_first_read <= 1'b1;
      end else if (page_first_read && (mux_rd_hi_en || mux_rd_lo_en)) begin
        page_first_read <= 1'b0;
        if (now - ready_at[mux_rd_page] < slack_min) begin
          slack_min <= now - ready_at[mux_rd_page];
        end
      end
    end
  end

  // Valid delay line
  logic [SX_ENC_DELAY-1:0] valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[SX_ENC_DELAY-2:0], aln_tx_valid};
    end
  end

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) line_tx_valid == valid_line[SX_ENC_DELAY-1]);

  // Remainders can be final before the last word, which is a FEC word
  assign tail = in_ended ? now - in_last_at : 0;

  // The syndrome tail and the read deadline are what SX_D_ENC is built on
  a_tail :
  assert property (@(posedge clk) disable iff (!rst_n) syn_done |-> (tail <= SX_SYN_TAIL));

  a_page_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mux_rd_hi_en || mux_rd_lo_en) |-> page_ready[mux_rd_page]);

  // A late superframe reads nothing from its page, so the solve may refill
  // it. Only a page that has been read since the superframe start is held.
  logic page_reading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_reading <= 1'b0;
    end else if (buf_out_sfs) begin
      page_reading <= 1'b0;
    end else if (mux_rd_hi_en || mux_rd_lo_en) begin
      page_reading <= 1'b1;
    end
  end

  a_page_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_row_valid |-> !(mux_active && page_reading && (mux_page == solve_page)));

  final begin
    $display("ENC_CHK solves=%0d tail_max=%0d solve_max=%0d parity_slack_min=%0d", solves,
             tail_max, solve_max, slack_min);
  end

endmodule

bind sx_enc_buf sx_enc_buf_chk u_enc_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .enc_in_valid    (enc_in_valid),
    .rd_valid        (rd_valid),
    .wr_blocked      (wr_blocked),
    .wr_direct       (wr_direct),
    .buf_pend_valid_q(buf_pend_valid_q),
    .wr_macro        (wr_macro),
    .rd_macro        (rd_macro),
    .pend_macro      (pend_macro),
    .buf_wr_ptr_q    (buf_wr_ptr_q),
    .buf_rd_ptr_q    (buf_rd_ptr_q)
);

bind sx_enc_solve sx_enc_solve_chk u_enc_solve_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .syn_done      (syn_done),
    .solve_valid_s2(solve_valid_s2),
    .solve_index_s2(solve_index_s2)
);

bind sx_enc_mux sx_enc_mux_chk u_enc_mux_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .buf_out_valid(buf_out_valid),
    .buf_out_sfs  (buf_out_sfs),
    .mux_active_q (mux_active_q),
    .mux_pos_q    (mux_pos_q),
    .mux_rd_hi_en (mux_rd_hi_en),
    .mux_rd_lo_en (mux_rd_lo_en)
);

bind sx_enc sx_enc_chk u_enc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .aln_tx_valid   (aln_tx_valid),
    .line_tx_valid  (line_tx_valid),
    .enc_in_valid_s0(enc_in_valid_s0),
    .enc_in_sfs_s0  (enc_in_sfs_s0),
    .syn_done       (syn_done),
    .solve_row_valid(solve_row_valid),
    .solve_row_index(solve_row_index),
    .solve_page     (solve_page),
    .mux_rd_hi_en   (mux_rd_hi_en),
    .mux_rd_lo_en   (mux_rd_lo_en),
    .mux_rd_page    (mux_rd_page),
    .buf_out_sfs    (buf_out_sfs),
    .mux_active     (u_mux.mux_active_q),
    .mux_page       (u_mux.mux_page_q)
);
