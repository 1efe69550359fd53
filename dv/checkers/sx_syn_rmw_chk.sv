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
  // A cross update or write-back reaches the register file two edges after
  // its request, so a set is seeded only when its ports were idle this long
  localparam int SEED_QUIET  = 8;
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
  // Accumulation result
  // ===========================================================================

  // Horner writes are not visible at the ports, so the result is taken from
  // the register file models by hierarchical name. Bits 32 to 45 of the
  // macro word are padding.
  logic [SYN_W-1:0] image[SETS][LANES][WORDS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_image
    for (genvar addr = 0; addr < WORDS; addr++) begin : g_addr
      assign image[0][lane][addr] = g_lane[lane].u_lane.g_set[0].u_ram.g_tiles.g_row[0].g_col[0]
          .g_32x46.u_macro.mem_array[addr][SYN_W-1:0];
      assign image[1][lane][addr] = g_lane[lane].u_lane.g_set[1].u_ram.g_tiles.g_row[0].g_col[0]
          .g_32x46.u_macro.mem_array[addr][SYN_W-1:0];
    end
  end

  // ===========================================================================
  // Shadow words
  // ===========================================================================

  // Every segment starts a new epoch of its set, in which no word is known.
  // When the Horner writes of a set have landed, the new epoch is seeded
  // with every word of the register files, so cross updates that arrive
  // before the first read are checked as well. A word that was not seeded
  // is known from a write-back or from its first read, and until then it
  // holds the deltas added since the last Horner write.
  logic     [SYN_W-1:0] shadow_word [         SETS] [LANES] [WORDS];
  logic                 shadow_known[         SETS] [LANES] [WORDS];
  logic     [     31:0] shadow_epoch[         SETS] [LANES] [WORDS];
  logic     [     31:0] epoch       [         SETS];
  int                   horner_left [         SETS];
  int                   port_quiet  [         SETS];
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
        port_quiet[set]  = 0;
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
        if ((syn_wb_req | syn_xu_req) != '0 && syn_set == set) port_quiet[set] = 0;
        else if (port_quiet[set] < SEED_QUIET) port_quiet[set]++;
        if (ilv_seg_valid && ilv_seg_set == set) begin
          horner_left[set] = HORNER_HOLD;
          epoch[set]++;
        end else if (horner_left[set] != 0) begin
          horner_left[set]--;
          epoch[set]++;
          if (horner_left[set] == 0 && port_quiet[set] >= SEED_QUIET) begin
            for (int lane = 0; lane < LANES; lane++) begin
              for (int addr = 0; addr < WORDS; addr++) begin
                shadow_word[set][lane][addr]  = image[set][lane][addr];
                shadow_known[set][lane][addr] = 1'b1;
                shadow_epoch[set][lane][addr] = epoch[set];
              end
            end
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */


  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read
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
