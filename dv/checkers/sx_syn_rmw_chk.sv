// =============================================================================
// sx_syn_rmw_chk.sv : syndrome read-modify-write and bypass value
// =============================================================================

module sx_syn_rmw_chk (
    input logic             clk,
    input logic             rst_n,
    input logic             ilv_seg_valid,
    input logic             ilv_seg_set,
    input logic             syn_set,
    input logic [     31:0] syn_rd_req,
    input logic [ 32*9-1:0] syn_rd_row,
    input logic [32*32-1:0] syn_rd_data,
    input logic [     31:0] syn_wb_req,
    input logic [ 32*9-1:0] syn_wb_row,
    input logic [32*32-1:0] syn_wb_data,
    input logic [     31:0] syn_xu_req,
    input logic [ 32*9-1:0] syn_xu_row,
    input logic [32*32-1:0] syn_xu_delta
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  // verilog_format: off
  localparam int LANES  = 32;
  localparam int SETS   = 2;
  localparam int WORDS  = 32;
  localparam int SYN_W  = 32;
  localparam int ROW_W  = 9;
  // A segment writes its rows up to three edges after it is sampled, so a
  // set stays unknown for one edge more than that
  localparam int HORNER_HOLD = 4;
  // verilog_format: on

  typedef struct packed {
    logic             valid;
    logic             known;
    logic             set;
    logic [4:0]       addr;
    logic [31:0]      epoch;
    logic [SYN_W-1:0] word;
  } capture_t;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ===========================================================================
  // Shadow words
  // ===========================================================================

  // Each word is known from a write-back or from its first read. Until then
  // it holds the deltas added since the last Horner write, and the first
  // read fixes its base. A Horner write is not visible at the ports, so
  // every segment starts a new epoch of its set, in which no word is known.
  logic     [SYN_W-1:0] shadow_word [         SETS] [LANES] [WORDS];
  logic                 shadow_known[         SETS] [LANES] [WORDS];
  logic     [     31:0] shadow_epoch[         SETS] [LANES] [WORDS];
  logic     [     31:0] epoch       [         SETS];
  int                   horner_left [         SETS];
  capture_t             stage       [SX_SYN_RD_LAT] [LANES];

  function automatic capture_t lookup(input logic set, input int lane, input logic [ROW_W-1:0] row);
    capture_t entry;
    entry       = '0;
    entry.set   = set;
    entry.addr  = row[ROW_W-1:4];
    entry.epoch = epoch[set];
    if (shadow_epoch[set][lane][entry.addr] == epoch[set]) begin
      entry.known = shadow_known[set][lane][entry.addr];
      entry.word  = shadow_word[set][lane][entry.addr];
    end
    return entry;
  endfunction

  // The shadow is private to this process and updated in place, in the
  // order learn, capture, write. Only the read stages are seen elsewhere.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    capture_t entry;
    capture_t current;
    if (!rst_n) begin
      for (int set = 0; set < SETS; set++) begin
        epoch[set]       = 0;
        horner_left[set] = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int addr = 0; addr < WORDS; addr++) shadow_epoch[set][lane][addr] = '1;
        end
      end
      for (int step = 0; step < SX_SYN_RD_LAT; step++) begin
        for (int lane = 0; lane < LANES; lane++) stage[step][lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin

        // First read of an unknown word fixes its base
        entry = stage[SX_SYN_RD_LAT-1][lane];
        if (entry.valid && !entry.known && entry.epoch == epoch[entry.set]) begin
          current = lookup(entry.set, lane, {entry.addr, 4'd0});
          if (!current.known) begin
            shadow_word[entry.set][lane][entry.addr] =
                syn_rd_data[SYN_W*lane+:SYN_W] ^ entry.word ^ current.word;
            shadow_known[entry.set][lane][entry.addr] = 1'b1;
            shadow_epoch[entry.set][lane][entry.addr] = epoch[entry.set];
          end
        end

        // Reads return the word as it was before their edge
        for (int step = SX_SYN_RD_LAT - 1; step > 0; step--) begin
          stage[step][lane] <= stage[step-1][lane];
        end
        entry = '0;
        if (syn_rd_req[lane]) begin
          entry       = lookup(syn_set, lane, syn_rd_row[ROW_W*lane+:ROW_W]);
          entry.valid = 1'b1;
        end
        stage[0][lane] <= entry;

        // Write-back replaces the word, a cross update adds its delta
        if (syn_wb_req[lane]) begin
          current = lookup(syn_set, lane, syn_wb_row[ROW_W*lane+:ROW_W]);
          shadow_word[syn_set][lane][current.addr] = syn_wb_data[SYN_W*lane+:SYN_W];
          shadow_known[syn_set][lane][current.addr] = 1'b1;
          shadow_epoch[syn_set][lane][current.addr] = epoch[syn_set];
        end else if (syn_xu_req[lane]) begin
          current = lookup(syn_set, lane, syn_xu_row[ROW_W*lane+:ROW_W]);
          shadow_word[syn_set][lane][current.addr] = current.word ^ syn_xu_delta[SYN_W*lane+:SYN_W];
          shadow_known[syn_set][lane][current.addr] = current.known;
          shadow_epoch[syn_set][lane][current.addr] = epoch[syn_set];
        end
      end

      // Horner accumulation starts a new epoch after this edge
      for (int set = 0; set < SETS; set++) begin
        if (ilv_seg_valid && ilv_seg_set == set) begin
          horner_left[set] = HORNER_HOLD;
          epoch[set]++;
        end else if (horner_left[set] != 0) begin
          horner_left[set]--;
          epoch[set]++;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    capture_t expect_read;

    assign expect_read = stage[SX_SYN_RD_LAT-1][lane];

    a_syn_read_value :
    assert property (expect_read.valid && expect_read.known |->
                     syn_rd_data[SYN_W*lane+:SYN_W] == expect_read.word)
    else
      $error(
          "a_syn_read_value: lane %0d set %0d word %0d read %08h, expected %08h",
          lane,
          expect_read.set,
          expect_read.addr,
          syn_rd_data[SYN_W*lane+:SYN_W],
          expect_read.word
      );
  end

endmodule

bind sx_syn sx_syn_rmw_chk u_sx_syn_rmw_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ilv_seg_valid(ilv_seg_valid),
    .ilv_seg_set  (ilv_seg_set),
    .syn_set      (syn_set),
    .syn_rd_req   (syn_rd_req),
    .syn_rd_row   (syn_rd_row),
    .syn_rd_data  (syn_rd_data),
    .syn_wb_req   (syn_wb_req),
    .syn_wb_row   (syn_wb_row),
    .syn_wb_data  (syn_wb_data),
    .syn_xu_req   (syn_xu_req),
    .syn_xu_row   (syn_xu_row),
    .syn_xu_delta (syn_xu_delta)
);
