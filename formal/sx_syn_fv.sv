// =============================================================================
// sx_syn_fv.sv : syndrome read-modify-write and bypass proof
// =============================================================================

module sx_syn_fv #(
    parameter ROWS = 32,
    parameter LANE = 21
) (
    input logic         clk,
    input logic         seg_valid,
    input logic         seg_set,
    input logic [  4:0] seg_group,
    input logic         seg_first,
    input logic         seg_last,
    input logic [  8:0] seg_hor_row,
    input logic [511:0] seg_hor_data,
    input logic [  8:0] seg_slp_row,
    input logic [511:0] seg_slp_data,
    input logic         itr_set,
    input logic         rd_req,
    input logic [  4:0] rd_row,
    input logic         wb_req,
    input logic [  4:0] wb_row,
    input logic [ 31:0] wb_data,
    input logic         xu_req,
    input logic [  4:0] xu_row,
    input logic [ 31:0] xu_delta,
    input logic         track_set,
    input logic [  4:0] track_row
);

  // verilog_format: off
  localparam SYN_W  = 32;
  localparam ROW_W  = 9;
  localparam BANK_W = 4;
  localparam [BANK_W-1:0] BANK = LANE % 16;
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Only the proved lane is driven. Lanes share the set select and the
  // segment inputs and nothing else.
  logic [    31:0] syn_rd_req;
  logic [32*9-1:0] syn_rd_row;
  logic [    31:0] syn_wb_req;
  logic [32*9-1:0] syn_wb_row;
  logic [  1023:0] syn_wb_data;
  logic [    31:0] syn_xu_req;
  logic [32*9-1:0] syn_xu_row;
  logic [  1023:0] syn_xu_delta;
  logic [  1023:0] syn_rd_data;
  logic            syn_done;
  logic            syn_done_set;

  always @* begin
    syn_rd_req                      = 32'd0;
    syn_rd_row                      = {(32 * ROW_W) {1'b0}};
    syn_wb_req                      = 32'd0;
    syn_wb_row                      = {(32 * ROW_W) {1'b0}};
    syn_wb_data                     = 1024'd0;
    syn_xu_req                      = 32'd0;
    syn_xu_row                      = {(32 * ROW_W) {1'b0}};
    syn_xu_delta                    = 1024'd0;
    syn_rd_req[LANE]                = rd_req;
    syn_rd_row[ROW_W*LANE+:ROW_W]   = {4'd0, rd_row};
    syn_wb_req[LANE]                = wb_req;
    syn_wb_row[ROW_W*LANE+:ROW_W]   = {4'd0, wb_row};
    syn_wb_data[SYN_W*LANE+:SYN_W]  = wb_data;
    syn_xu_req[LANE]                = xu_req;
    syn_xu_row[ROW_W*LANE+:ROW_W]   = {4'd0, xu_row};
    syn_xu_delta[SYN_W*LANE+:SYN_W] = xu_delta;
  end

  sx_syn #(
      .MODE(0),
      .ROWS(ROWS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ilv_seg_valid   (seg_valid),
      .ilv_seg_set     (seg_set),
      .ilv_seg_group   (seg_group),
      .ilv_seg_first   (seg_first),
      .ilv_seg_last    (seg_last),
      .ilv_seg_hor_row (seg_hor_row),
      .ilv_seg_hor_data(seg_hor_data),
      .ilv_seg_slp_row (seg_slp_row),
      .ilv_seg_slp_data(seg_slp_data),
      .syn_done        (syn_done),
      .syn_done_set    (syn_done_set),
      .syn_set         (itr_set),
      .syn_rd_req      (syn_rd_req),
      .syn_rd_row      (syn_rd_row),
      .syn_rd_data     (syn_rd_data),
      .syn_wb_req      (syn_wb_req),
      .syn_wb_row      (syn_wb_row),
      .syn_wb_data     (syn_wb_data),
      .syn_xu_req      (syn_xu_req),
      .syn_xu_row      (syn_xu_row),
      .syn_xu_delta    (syn_xu_delta)
  );

  logic [SYN_W-1:0] rd_data;

  assign rd_data = syn_rd_data[SYN_W*LANE+:SYN_W];

  // ===========================================================================
  // Legal inputs
  // ===========================================================================

  // Rows lie in the bank of the lane, a cross update never shares its cycle
  // with a read or a write-back of the lane, and the Horner port works on
  // the other set while the tracked set is iterated.
  logic       track_set_q;
  logic [4:0] track_row_q;

  always @(posedge clk) begin
    track_set_q <= track_set;
    track_row_q <= track_row;
  end

  always @* begin
    assume (rd_row[BANK_W-1:0] == BANK);
    assume (wb_row[BANK_W-1:0] == BANK);
    assume (xu_row[BANK_W-1:0] == BANK);
    assume (track_row[BANK_W-1:0] == BANK);
    assume (!(xu_req && (rd_req || wb_req)));
    if (seg_valid) begin
      assume (seg_set != track_set);
    end
    if (rst_n) begin
      assume (track_set == track_set_q);
      assume (track_row == track_row_q);
    end
  end

  // ===========================================================================
  // Reference word
  // ===========================================================================

  // The tracked word starts from a symbolic value held by the RAM after
  // reset. A write-back replaces it and a cross update adds its delta, each
  // at its own edge, and a read returns the word as it was before its edge.
  logic [SYN_W-1:0] initial_word_q;
  logic [SYN_W-1:0] ram_word;
  logic             hit_rd;
  logic             hit_wb;
  logic             hit_xu;
  logic [SYN_W-1:0] word_q;
  logic [SYN_W-1:0] word_prev_q;
  logic             exp_a_valid_q;
  logic [SYN_W-1:0] exp_a_word_q;
  logic             exp_b_valid_q;
  logic [SYN_W-1:0] exp_b_word_q;

  assign ram_word = track_set ?
      u_dut.g_lane[LANE].u_lane.g_set[1].u_ram.g_flops.ram_array[track_row[BANK_W]] :
      u_dut.g_lane[LANE].u_lane.g_set[0].u_ram.g_flops.ram_array[track_row[BANK_W]];

  assign hit_rd = rd_req && itr_set == track_set && rd_row == track_row;
  assign hit_wb = wb_req && itr_set == track_set && wb_row == track_row;
  assign hit_xu = xu_req && itr_set == track_set && xu_row == track_row;

  always @(posedge clk) begin
    initial_word_q <= initial_word_q;
  end

  always @* begin
    if (!rst_n) begin
      assume (ram_word == initial_word_q);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      word_q        <= initial_word_q;
      word_prev_q   <= initial_word_q;
      exp_a_valid_q <= 1'b0;
      exp_b_valid_q <= 1'b0;
    end else begin
      if (hit_wb) begin
        word_q <= wb_data;
      end else if (hit_xu) begin
        word_q <= word_q ^ xu_delta;
      end
      word_prev_q   <= word_q;

      exp_a_valid_q <= hit_rd;
      exp_a_word_q  <= word_q;
      exp_b_valid_q <= exp_a_valid_q;
      exp_b_word_q  <= exp_a_word_q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      a_read : assert (!exp_b_valid_q || rd_data == exp_b_word_q);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // The RAM word, or the write in its last stage, holds the reference as it
  // was two edges ago.
  logic b_write;

  assign b_write = u_dut.g_lane[LANE].u_lane.itr_b_wr_q &&
      u_dut.g_lane[LANE].u_lane.itr_b_set_q == track_set &&
      u_dut.g_lane[LANE].u_lane.itr_b_wr_addr_q == track_row[BANK_W];

  always @* begin
    if (rst_n) begin
      a_stored_word : assert (b_write || ram_word == word_prev_q);
      a_written_word : assert (!b_write || u_dut.g_lane[LANE].u_lane.itr_b_new == word_prev_q);
      a_expect_a : assert (!exp_a_valid_q || exp_a_word_q == word_prev_q);
    end
  end

  // Reachability of a read after back-to-back updates of the row
  logic hit_xu_prev_q;
  logic back_to_back_q;

  always @(posedge clk) begin
    hit_xu_prev_q  <= rst_n && hit_xu;
    back_to_back_q <= rst_n && (back_to_back_q || (hit_xu && hit_xu_prev_q));
  end

  always @* begin
    if (rst_n) begin
      c_back_to_back : cover (exp_b_valid_q && back_to_back_q && exp_b_word_q != initial_word_q);
    end
  end

endmodule
