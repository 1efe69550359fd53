// =============================================================================
// sx_ilv_rd.v : interleaver sub-block reads and segment output
// =============================================================================

module sx_ilv_rd #(
    parameter TX = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [1:0] wr_tokens,
    input wire       wr_set,

    output wire [ 15:0] rd_info_en,
    output wire [ 15:0] rd_fec_en,
    output wire [ 95:0] rd_addr,
    input  wire [511:0] rd_info_data,
    input  wire [511:0] rd_fec_data,

    output wire         ilv_seg_valid,
    output wire         ilv_seg_set,
    output wire [  4:0] ilv_seg_group,
    output wire         ilv_seg_first,
    output wire         ilv_seg_last,
    output wire [  8:0] ilv_seg_hor_row,
    output wire [511:0] ilv_seg_hor_data,
    output wire [  8:0] ilv_seg_slp_row,
    output wire [511:0] ilv_seg_slp_data
);

  `include "sx_geom.vh"

  localparam ENTRY_W = 32;
  localparam PAGE_ADDR_W = 6;
  localparam TOKEN_W = 3;
  localparam HALF_W = SX_LANES * ENTRY_W;
  localparam BLOCK_W = SX_GROUP_COLS * ENTRY_W;
  localparam [SX_GROUP_W-1:0] GROUP_FIRST = 5'd31;
  localparam [SX_GROUP_W-1:0] PARITY_GROUP_TOP = 5'd1;
  localparam [SX_SBLK_W-1:0] SBLK_LAST = 4'd15;

  // ===========================================================================
  // Group sequencer
  // ===========================================================================

  // Two pages suffice because a group is read in 32 cycles and written in 64
  // or more. The tight spot is the superframe boundary at full rate, where
  // groups 2, 1, 0 and the next 31 must be read before group 29 starts to
  // overwrite page 1, which leaves 8 cycles. A group therefore starts in the
  // cycle after the previous one ends, with no bubble.

  reg                   rd_active_q;
  reg  [SX_GROUP_W-1:0] rd_group_q;
  reg  [ SX_SBLK_W-1:0] rd_sblk_q;
  reg                   rd_half_q;
  reg  [   TOKEN_W-1:0] rd_tokens_q;
  reg                   rd_set_q;

  wire                  rd_end;
  wire                  rd_go;
  wire                  rd_active_next;
  wire [SX_GROUP_W-1:0] rd_group_next;
  wire [ SX_SBLK_W-1:0] rd_sblk_next;
  wire                  rd_half_next;
  wire                  rd_parity_next;

  assign rd_end = rd_active_q & (rd_sblk_q == SBLK_LAST) & rd_half_q;
  assign rd_go = (rd_tokens_q != {TOKEN_W{1'b0}}) & (~rd_active_q | rd_end);
  assign rd_active_next = rd_go | (rd_active_q & ~rd_end);
  assign rd_group_next = rd_end ? rd_group_q - 1'b1 : rd_group_q;
  assign {rd_sblk_next, rd_half_next} = rd_go ? {(SX_SBLK_W + 1) {1'b0}} :
                                        rd_active_q ? {rd_sblk_q, rd_half_q} + 1'b1 :
                                        {rd_sblk_q, rd_half_q};
  assign rd_parity_next = (rd_group_next <= PARITY_GROUP_TOP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q <= 1'b0;
      rd_group_q  <= GROUP_FIRST;
      rd_sblk_q   <= {SX_SBLK_W{1'b0}};
      rd_half_q   <= 1'b0;
      rd_tokens_q <= {TOKEN_W{1'b0}};
      rd_set_q    <= 1'b0;
    end else begin
      rd_tokens_q <= rd_tokens_q + {1'b0, wr_tokens} - {{(TOKEN_W - 1) {1'b0}}, rd_go};
      rd_group_q  <= rd_group_next;
      rd_active_q <= rd_active_next;
      rd_sblk_q   <= rd_sblk_next;
      rd_half_q   <= rd_half_next;
      if (rd_go & (rd_group_next == GROUP_FIRST)) begin
        rd_set_q <= wr_set;
      end
    end
  end

  // ===========================================================================
  // Bank addresses
  // ===========================================================================

  wire rd_parity;

  assign rd_parity = (rd_group_q <= PARITY_GROUP_TOP);

  // The stores register the request, so it is presented from the sequencer
  // next state.
  genvar bank;
  generate
    for (bank = 0; bank < SX_BANKS; bank = bank + 1) begin : g_addr
      // Bank k holds column c of sub-block b where c = b - k mod 16
      assign rd_info_en[bank] = rd_active_next & ~rd_parity_next;
      assign rd_fec_en[bank] = rd_active_next & rd_parity_next & (TX == 0);
      assign rd_addr[PAGE_ADDR_W*bank+:PAGE_ADDR_W] = {
        rd_group_next[0], rd_half_next, rd_sblk_next - bank[SX_SBLK_W-1:0]
      };
    end
  endgenerate

  // ===========================================================================
  // Read data stage
  // ===========================================================================

  reg                  r1_valid_q;
  reg [SX_GROUP_W-1:0] r1_group_q;
  reg [ SX_SBLK_W-1:0] r1_sblk_q;
  reg                  r1_half_q;
  reg                  r1_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_group_q <= {SX_GROUP_W{1'b0}};
      r1_sblk_q  <= {SX_SBLK_W{1'b0}};
      r1_half_q  <= 1'b0;
      r1_set_q   <= 1'b0;
    end else begin
      r1_valid_q <= rd_active_q;
      r1_group_q <= rd_group_q;
      r1_sblk_q  <= rd_sblk_q;
      r1_half_q  <= rd_half_q;
      r1_set_q   <= rd_set_q;
    end
  end

  // Column select and load enables, registered with the read. Column c takes
  // bank (b - c) mod 16, held as one-hot picks, and each column owns its picks,
  // parity selects and enables so that no flop drives more than about 64 loads.
  wire [SX_LANES*SX_BANKS-1:0] r1_pick;
  wire [         SX_BANKS-1:0] r1_parity;
  wire [         SX_LANES-1:0] r1_low_load;
  wire [         SX_LANES-1:0] r1_blk_load;

  genvar sel_col;
  generate
    for (sel_col = 0; sel_col < SX_LANES; sel_col = sel_col + 1) begin : g_r1_sel
      reg     [SX_BANKS-1:0] pick_q;
      reg                    parity_q;
      reg                    low_load_q;
      reg                    blk_load_q;

      integer                pick_bank;

      (* keep *)
      always @(posedge clk) begin
        for (pick_bank = 0; pick_bank < SX_BANKS; pick_bank = pick_bank + 1) begin
          pick_q[pick_bank] <= ((rd_sblk_q - sel_col[SX_SBLK_W-1:0]) == pick_bank[SX_SBLK_W-1:0]);
        end
        parity_q <= rd_parity;
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_load_q <= 1'b0;
          blk_load_q <= 1'b0;
        end else begin
          low_load_q <= rd_active_q & ~rd_half_q;
          blk_load_q <= rd_active_q & rd_half_q;
        end
      end

      assign r1_pick[SX_BANKS*sel_col+:SX_BANKS] = pick_q;
      assign r1_parity[sel_col] = parity_q;
      assign r1_low_load[sel_col] = low_load_q;
      assign r1_blk_load[sel_col] = blk_load_q;
    end
  endgenerate

  // Parity groups come from the FEC store, or are zero on transmit
  wire    [HALF_W-1:0] r1_bank_data;
  reg     [HALF_W-1:0] r1_cols;
  integer              col;
  integer              src;

  genvar data_bank;
  generate
    for (data_bank = 0; data_bank < SX_BANKS; data_bank = data_bank + 1) begin : g_bank_data
      if (TX == 0) begin : g_rx
        assign r1_bank_data[ENTRY_W*data_bank+:ENTRY_W] =
            r1_parity[data_bank] ? rd_fec_data[ENTRY_W*data_bank+:ENTRY_W] :
            rd_info_data[ENTRY_W*data_bank+:ENTRY_W];
      end else begin : g_tx
        assign r1_bank_data[ENTRY_W*data_bank+:ENTRY_W] =
            {ENTRY_W{~r1_parity[data_bank]}} & rd_info_data[ENTRY_W*data_bank+:ENTRY_W];

        // The transmit instance has no FEC store
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_fec;
        assign unused_fec = ^rd_fec_data[ENTRY_W*data_bank+:ENTRY_W];
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  always @(*) begin
    r1_cols = {HALF_W{1'b0}};
    for (col = 0; col < SX_LANES; col = col + 1) begin
      for (src = 0; src < SX_BANKS; src = src + 1) begin
        r1_cols[ENTRY_W*col+:ENTRY_W] = r1_cols[ENTRY_W*col+:ENTRY_W] |
            ({ENTRY_W{r1_pick[SX_BANKS*col+src]}} & r1_bank_data[ENTRY_W*src+:ENTRY_W]);
      end
    end
  end

  // ===========================================================================
  // Sub-block register
  // ===========================================================================

  reg     [    HALF_W-1:0] low_cols_q;
  reg     [   BLOCK_W-1:0] blk_cols_q;
  reg                      blk_live_q;
  reg                      blk_second_q;
  reg     [SX_GROUP_W-1:0] blk_group_q;
  reg     [ SX_SBLK_W-1:0] blk_sblk_q;
  reg                      blk_set_q;

  integer                  load_col;

  always @(posedge clk) begin
    for (load_col = 0; load_col < SX_LANES; load_col = load_col + 1) begin
      if (r1_low_load[load_col]) begin
        low_cols_q[ENTRY_W*load_col+:ENTRY_W] <= r1_cols[ENTRY_W*load_col+:ENTRY_W];
      end
      if (r1_blk_load[load_col]) begin
        blk_cols_q[ENTRY_W*load_col+:ENTRY_W] <= low_cols_q[ENTRY_W*load_col+:ENTRY_W];
        blk_cols_q[HALF_W+ENTRY_W*load_col+:ENTRY_W] <= r1_cols[ENTRY_W*load_col+:ENTRY_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_live_q   <= 1'b0;
      blk_second_q <= 1'b0;
      blk_group_q  <= {SX_GROUP_W{1'b0}};
      blk_sblk_q   <= {SX_SBLK_W{1'b0}};
      blk_set_q    <= 1'b0;
    end else begin
      blk_live_q   <= r1_valid_q & r1_half_q;
      blk_second_q <= blk_live_q;
      if (r1_valid_q & r1_half_q) begin
        blk_group_q <= r1_group_q;
        blk_sblk_q  <= r1_sblk_q;
        blk_set_q   <= r1_set_q;
      end
    end
  end

  // Lane copies of the half select and the output load enable
  wire [SX_LANES-1:0] blk_half;
  wire [SX_LANES-1:0] blk_out_load;

  genvar copy_lane;
  generate
    for (copy_lane = 0; copy_lane < SX_LANES; copy_lane = copy_lane + 1) begin : g_blk_sel
      reg half_q;
      reg out_load_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          half_q     <= 1'b0;
          out_load_q <= 1'b0;
        end else begin
          half_q     <= blk_live_q;
          out_load_q <= (r1_valid_q & r1_half_q) | blk_live_q;
        end
      end

      assign blk_half[copy_lane] = half_q;
      assign blk_out_load[copy_lane] = out_load_q;
    end
  endgenerate

  // ===========================================================================
  // Segment select
  // ===========================================================================

  // Horizontal lane k takes row 16h+k of every column. Slope lane k takes
  // row 16h+k+j+1 of column j, which lands in slope sub-block b - g/2.
  wire                 out_half;
  wire    [       3:0] out_slp_sblk;
  reg     [HALF_W-1:0] out_hor_data;
  reg     [HALF_W-1:0] out_slp_data;
  reg     [       4:0] out_hor_bit;
  reg     [       4:0] out_slp_bit;
  integer              lane;
  integer              colj;

  assign out_half     = blk_second_q;
  assign out_slp_sblk = blk_sblk_q - blk_group_q[4:1];

  always @(*) begin
    for (lane = 0; lane < SX_LANES; lane = lane + 1) begin
      for (colj = 0; colj < SX_GROUP_COLS; colj = colj + 1) begin
        out_hor_bit = {blk_half[lane], lane[3:0]};
        out_slp_bit = out_hor_bit + colj[4:0] + 5'd1;
        out_hor_data[ENTRY_W*lane+colj] = blk_cols_q[ENTRY_W*colj+{27'd0, out_hor_bit}];
        out_slp_data[ENTRY_W*lane+colj] = blk_cols_q[ENTRY_W*colj+{27'd0, out_slp_bit}];
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  reg                   seg_valid_q;
  reg                   seg_set_q;
  reg  [SX_GROUP_W-1:0] seg_group_q;
  reg                   seg_first_q;
  reg                   seg_last_q;
  reg  [  SX_ROW_W-1:0] seg_hor_row_q;
  reg  [  SX_ROW_W-1:0] seg_slp_row_q;
  reg  [    HALF_W-1:0] seg_hor_data_q;
  reg  [    HALF_W-1:0] seg_slp_data_q;

  wire                  out_valid;

  assign out_valid = blk_live_q | blk_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q   <= 1'b0;
      seg_set_q     <= 1'b0;
      seg_group_q   <= {SX_GROUP_W{1'b0}};
      seg_first_q   <= 1'b0;
      seg_last_q    <= 1'b0;
      seg_hor_row_q <= {SX_ROW_W{1'b0}};
      seg_slp_row_q <= {SX_ROW_W{1'b0}};
    end else begin
      seg_valid_q <= out_valid;
      if (out_valid) begin
        seg_set_q <= blk_set_q;
        seg_group_q <= blk_group_q;
        seg_first_q <= (blk_group_q == GROUP_FIRST) & (blk_sblk_q == {SX_SBLK_W{1'b0}}) & ~out_half;
        seg_last_q <= (blk_group_q == {SX_GROUP_W{1'b0}}) & (blk_sblk_q == SBLK_LAST) & out_half;
        seg_hor_row_q <= {blk_sblk_q, out_half, 4'b0000};
        seg_slp_row_q <= {out_slp_sblk, out_half, 4'b0000};
      end else begin
        seg_first_q <= 1'b0;
        seg_last_q  <= 1'b0;
      end
    end
  end

  integer out_lane;

  always @(posedge clk) begin
    for (out_lane = 0; out_lane < SX_LANES; out_lane = out_lane + 1) begin
      if (blk_out_load[out_lane]) begin
        seg_hor_data_q[ENTRY_W*out_lane+:ENTRY_W] <= out_hor_data[ENTRY_W*out_lane+:ENTRY_W];
        seg_slp_data_q[ENTRY_W*out_lane+:ENTRY_W] <= out_slp_data[ENTRY_W*out_lane+:ENTRY_W];
      end
    end
  end

  assign ilv_seg_valid    = seg_valid_q;
  assign ilv_seg_set      = seg_set_q;
  assign ilv_seg_group    = seg_group_q;
  assign ilv_seg_first    = seg_first_q;
  assign ilv_seg_last     = seg_last_q;
  assign ilv_seg_hor_row  = seg_hor_row_q;
  assign ilv_seg_hor_data = seg_hor_data_q;
  assign ilv_seg_slp_row  = seg_slp_row_q;
  assign ilv_seg_slp_data = seg_slp_data_q;

endmodule
