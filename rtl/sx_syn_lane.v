// =============================================================================
// sx_syn_lane.v : one syndrome bank with Horner and iteration ports
// =============================================================================

module sx_syn_lane #(
    parameter MODE   = 0,
    parameter CODE   = 0,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire              seg_valid,
    input wire              seg_set,
    input wire              seg_start,
    input wire              seg_fold,
    input wire [ADDR_W-1:0] seg_addr,
    input wire [      31:0] seg_data,

    input  wire              itr_set,
    input  wire              itr_rd_req,
    input  wire [ADDR_W-1:0] itr_rd_addr,
    input  wire              itr_wb_req,
    input  wire [ADDR_W-1:0] itr_wb_addr,
    input  wire [      31:0] itr_wb_data,
    input  wire              itr_xu_req,
    input  wire [ADDR_W-1:0] itr_xu_addr,
    input  wire [      31:0] itr_xu_delta,
    output wire [      31:0] lane_rd_data
);

  `include "sx_syn_tables.vh"

  localparam SYN_W = 32;
  localparam SETS = 2;
  localparam MATRIX_W = SYN_W * SYN_W;

  localparam [MATRIX_W-1:0] STEP_MAT =
      (MODE != 0) ? ((CODE != 0) ? SX_REM_S_STEP : SX_REM_H_STEP) :
      (CODE != 0) ? SX_SYN_S_STEP : SX_SYN_H_STEP;
  localparam [MATRIX_W-1:0] SEG_MAT = (CODE != 0) ? SX_SYN_S_SEG : SX_SYN_H_SEG;
  localparam FOLD_USED = (MODE == 0) && (CODE != 0);

  function [SYN_W-1:0] mat_apply;
    input [MATRIX_W-1:0] mat;
    input [SYN_W-1:0] vec;
    integer k;
    begin
      for (k = 0; k < SYN_W; k = k + 1) begin
        mat_apply[k] = ^(mat[SYN_W*k+:SYN_W] & vec);
      end
    end
  endfunction

  // ===========================================================================
  // Horner pipeline
  // ===========================================================================

  reg               hor_a_valid_q;
  reg               hor_a_set_q;
  reg               hor_a_start_q;
  reg               hor_a_fold_q;
  reg  [ADDR_W-1:0] hor_a_addr_q;
  reg  [ SYN_W-1:0] hor_a_term_q;
  reg               hor_b_set_q;
  reg               hor_b_start_q;
  reg               hor_b_fold_q;
  reg  [ SYN_W-1:0] hor_b_term_q;

  // Segment term. Both forms are registered and the fold picks one a stage
  // later, because the group decode is shared by all lanes and cannot drive
  // 512 selects in the cycle.
  wire [ SYN_W-1:0] hor_term;
  wire [ SYN_W-1:0] hor_term_last;
  reg  [ SYN_W-1:0] hor_a_last_q;

  assign hor_term      = (MODE != 0) ? seg_data : mat_apply(SEG_MAT, seg_data);
  assign hor_term_last = mat_apply(SX_SYN_S_LAST_SEG, seg_data);

  // Every lane keeps its own copy of these registers. Merged, one flop would
  // drive the selects of all 32 lanes, a fanout of more than a thousand.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hor_a_valid_q <= 1'b0;
      hor_a_set_q   <= 1'b0;
      hor_a_start_q <= 1'b0;
      hor_a_fold_q  <= 1'b0;
      hor_a_addr_q  <= {ADDR_W{1'b0}};
      hor_b_set_q   <= 1'b0;
      hor_b_start_q <= 1'b0;
      hor_b_fold_q  <= 1'b0;
    end else begin
      hor_a_valid_q <= seg_valid;
      hor_a_set_q   <= seg_set;
      hor_a_start_q <= seg_start;
      hor_a_fold_q  <= seg_fold & FOLD_USED;
      hor_a_addr_q  <= seg_addr;
      hor_b_set_q   <= hor_a_set_q;
      hor_b_start_q <= hor_a_start_q;
      hor_b_fold_q  <= hor_a_fold_q;
    end
  end

  always @(posedge clk) begin
    hor_a_term_q <= hor_term;
    hor_a_last_q <= FOLD_USED ? hor_term_last : {SYN_W{1'b0}};
    hor_b_term_q <= hor_a_fold_q ? hor_a_last_q : hor_a_term_q;
  end

  // ===========================================================================
  // Iteration pipeline
  // ===========================================================================

  reg               itr_a_set_q;
  reg               itr_b_set_q;
  reg               itr_a_rd_q;
  reg               itr_a_wr_q;
  reg               itr_a_xu_q;
  reg  [ADDR_W-1:0] itr_a_rd_addr_q;
  reg  [ADDR_W-1:0] itr_a_wr_addr_q;
  reg  [ SYN_W-1:0] itr_a_word_q;
  reg               itr_b_wr_q;
  reg               itr_b_xu_q;
  reg  [ADDR_W-1:0] itr_b_wr_addr_q;
  reg  [ SYN_W-1:0] itr_b_word_q;
  reg               fwd_hit_q;
  reg  [ SYN_W-1:0] fwd_word_q;

  wire              itr_rd;
  wire [ADDR_W-1:0] itr_rd_row;
  wire [ SYN_W-1:0] itr_b_rd_word;
  wire [ SYN_W-1:0] itr_b_new;
  wire              fwd_hit;

  assign itr_rd = itr_rd_req | itr_xu_req;
  assign itr_rd_row = itr_xu_req ? itr_xu_addr : itr_rd_addr;

  // A write and a read of one row at one edge would return the old word, so
  // the written word is kept and replaces the read data. This gives the
  // one-cycle write-back visibility and lets back-to-back updates add up.
  assign fwd_hit = itr_a_rd_q & itr_b_wr_q & (itr_a_set_q == itr_b_set_q) &
                   (itr_a_rd_addr_q == itr_b_wr_addr_q);
  assign itr_b_new = itr_b_xu_q ? itr_b_rd_word ^ itr_b_word_q : itr_b_word_q;

  // Per-lane copies, for the same reason as the Horner controls
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_a_set_q <= 1'b0;
      itr_b_set_q <= 1'b0;
    end else begin
      itr_a_set_q <= itr_set;
      itr_b_set_q <= itr_a_set_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_a_rd_q      <= 1'b0;
      itr_a_wr_q      <= 1'b0;
      itr_a_xu_q      <= 1'b0;
      itr_a_rd_addr_q <= {ADDR_W{1'b0}};
      itr_a_wr_addr_q <= {ADDR_W{1'b0}};
      itr_b_wr_q      <= 1'b0;
      itr_b_xu_q      <= 1'b0;
      itr_b_wr_addr_q <= {ADDR_W{1'b0}};
      fwd_hit_q       <= 1'b0;
    end else begin
      itr_a_rd_q      <= itr_rd;
      itr_a_wr_q      <= itr_wb_req | itr_xu_req;
      itr_a_xu_q      <= itr_xu_req;
      itr_a_rd_addr_q <= itr_rd_row;
      itr_a_wr_addr_q <= itr_xu_req ? itr_xu_addr : itr_wb_addr;
      itr_b_wr_q      <= itr_a_wr_q;
      itr_b_xu_q      <= itr_a_xu_q;
      itr_b_wr_addr_q <= itr_a_wr_addr_q;
      fwd_hit_q       <= fwd_hit;
    end
  end

  always @(posedge clk) begin
    itr_a_word_q <= itr_xu_req ? itr_xu_delta : itr_wb_data;
    itr_b_word_q <= itr_a_word_q;
    fwd_word_q   <= itr_b_new;
  end

  // ===========================================================================
  // Syndrome banks
  // ===========================================================================

  wire [SETS*SYN_W-1:0] ram_rd_data;
  wire [     SYN_W-1:0] hor_b_old;
  wire [     SYN_W-1:0] hor_b_step;
  wire [     SYN_W-1:0] hor_b_step_plain;
  wire [     SYN_W-1:0] hor_b_step_last;
  wire [     SYN_W-1:0] hor_b_new;

  assign hor_b_old        = ram_rd_data[SYN_W*hor_b_set_q+:SYN_W];

  assign hor_b_step_plain = mat_apply(STEP_MAT, hor_b_old);
  assign hor_b_step_last  = mat_apply(SX_SYN_S_LAST_STEP, hor_b_old);
  assign hor_b_step       = hor_b_fold_q ? hor_b_step_last : hor_b_step_plain;

  assign hor_b_new        = (hor_b_start_q ? {SYN_W{1'b0}} : hor_b_step) ^ hor_b_term_q;

  // Every RAM address and enable comes straight from a register of its own,
  // one stage ahead of the old combinational select. The flop RAM fans each
  // address bit out to hundreds of mux inputs, which a gate cannot drive in
  // the cycle.
  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set

      wire              hor_rd;
      wire              hor_wr;
      reg               ram_rd_en_q;
      reg  [ADDR_W-1:0] ram_rd_addr_q;
      reg               ram_wr_en_q;
      reg               ram_wr_hor_q;
      reg  [ADDR_W-1:0] ram_wr_addr_q;
      wire [ SYN_W-1:0] ram_wr_data;

      wire              itr_rd_set;

      // Horner owns a set while it accumulates it. The read address is
      // selected by the lane's own iteration request, which never hits the
      // set under accumulation, so that no shared decode drives the select.
      assign hor_rd     = seg_valid & (seg_set == set) & ~seg_start;
      assign hor_wr     = hor_a_valid_q & (hor_a_set_q == set);
      assign itr_rd_set = itr_rd & (itr_set == set);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_rd_en_q <= 1'b0;
          ram_wr_en_q <= 1'b0;
        end else begin
          ram_rd_en_q <= hor_rd | itr_rd_set;
          ram_wr_en_q <= hor_wr | (itr_a_wr_q & (itr_a_set_q == set));
        end
      end

      (* keep *)
      always @(posedge clk) begin
        ram_rd_addr_q <= itr_rd_set ? itr_rd_row : seg_addr;
        ram_wr_hor_q  <= hor_wr;
        ram_wr_addr_q <= hor_wr ? hor_a_addr_q : itr_a_wr_addr_q;
      end

      assign ram_wr_data = ram_wr_hor_q ? hor_b_new : itr_b_new;

      sx_ram_2p #(
          .DEPTH (DEPTH),
          .WIDTH (SYN_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk        (clk),
          .ram_wr_en  (ram_wr_en_q),
          .ram_wr_addr(ram_wr_addr_q),
          .ram_wr_data(ram_wr_data),
          .ram_rd_en  (ram_rd_en_q),
          .ram_rd_addr(ram_rd_addr_q),
          .ram_rd_data(ram_rd_data[SYN_W*set+:SYN_W])
      );

    end
  endgenerate

  assign itr_b_rd_word = fwd_hit_q ? fwd_word_q : ram_rd_data[SYN_W*itr_b_set_q+:SYN_W];
  assign lane_rd_data  = itr_b_rd_word;

endmodule
