// =============================================================================
// sx_ilv_wr.v : interleaver word decode and page writes
// =============================================================================

module sx_ilv_wr #(
    parameter TX = 0
) (
    input wire clk,
    input wire rst_n,

    input wire         ilv_in_valid,
    input wire [255:0] ilv_in_data,
    input wire         ilv_in_sfs,
    input wire         ilv_in_sf_end,
    input wire         ilv_in_sf_ok,

    output wire wr_sf_start,
    output wire wr_set,

    output wire [ 15:0] wr_info_en,
    output wire [ 95:0] wr_info_addr,
    output wire [511:0] wr_info_data,
    output wire [ 15:0] wr_fec_en,
    output wire [ 95:0] wr_fec_addr,
    output wire [511:0] wr_fec_data,

    output wire [1:0] wr_tokens
);

  `include "sx_geom.vh"

  localparam POS_W = 8;
  localparam ENTRY_W = 32;
  localparam PAGE_ADDR_W = 6;
  localparam [POS_W-1:0] POS_LAST_WORD = 8'd253;
  localparam [POS_W-1:0] POS_FILL_END = 8'd16;
  localparam [SX_COL_W-1:0] COL_FIRST = 10'd1019;
  localparam [4:0] FILL_COL_BASE = 5'd28;
  localparam [1:0] TOKENS_GROUP_2 = (TX != 0) ? 2'd3 : 2'd2;

  // ===========================================================================
  // Superframe set rule
  // ===========================================================================

  reg  set_q;
  reg  opened_q;
  reg  toggle_q;
  reg  sf_start_q;

  wire word_sfs;
  wire decision_ok;
  wire set_next;

  assign word_sfs    = ilv_in_valid & ilv_in_sfs;
  assign decision_ok = ilv_in_valid & ilv_in_sf_end & ilv_in_sf_ok & opened_q;
  assign set_next    = opened_q & (set_q ^ (toggle_q | decision_ok));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q      <= 1'b0;
      opened_q   <= 1'b0;
      toggle_q   <= 1'b0;
      sf_start_q <= 1'b0;
    end else begin
      sf_start_q <= word_sfs;
      if (word_sfs) begin
        set_q    <= set_next;
        opened_q <= 1'b1;
        toggle_q <= 1'b0;
      end else if (decision_ok) begin
        toggle_q <= 1'b1;
      end
    end
  end

  assign wr_sf_start = sf_start_q;
  assign wr_set      = set_q;

  // ===========================================================================
  // Position in the superframe
  // ===========================================================================

  reg                 sf_open_q;
  reg  [   POS_W-1:0] pos_q;
  reg  [         3:0] otu_row_q;
  reg  [SX_COL_W-1:0] info_col_q;
  reg  [         1:0] info_quarter_q;

  wire                word_take;
  wire [   POS_W-1:0] pos_cur;
  wire [         3:0] otu_row_cur;
  wire [SX_COL_W-1:0] info_col_cur;
  wire [         1:0] info_quarter_cur;

  assign word_take        = ilv_in_valid & (ilv_in_sfs | sf_open_q);
  assign pos_cur          = ilv_in_sfs ? {POS_W{1'b0}} : pos_q;
  assign otu_row_cur      = ilv_in_sfs ? 4'd0 : otu_row_q;
  assign info_col_cur     = ilv_in_sfs ? COL_FIRST : info_col_q;
  assign info_quarter_cur = ilv_in_sfs ? 2'd0 : info_quarter_q;

  // Half-word slots
  wire             slot0_info;
  wire             slot1_info;
  wire [POS_W-1:0] slot1_pos;
  wire [      3:0] slot1_row;
  wire             row_wrap;

  assign row_wrap   = (pos_cur == SX_OTU_ROW_HALVES[POS_W-1:0] - 1'b1);
  assign slot1_pos  = row_wrap ? {POS_W{1'b0}} : pos_cur + 1'b1;
  assign slot1_row  = row_wrap ? otu_row_cur + 1'b1 : otu_row_cur;
  assign slot0_info = (pos_cur < SX_INFO_HALVES[POS_W-1:0]);
  assign slot1_info = (slot1_pos < SX_INFO_HALVES[POS_W-1:0]);

  // Information columns. An even slot always holds an even information
  // half-word, so the odd slot never needs a column borrow.
  wire [         1:0] slot0_quarter;
  wire [SX_COL_W-1:0] slot1_col;
  wire [         1:0] slot1_quarter;

  assign slot0_quarter = info_quarter_cur;
  assign slot1_col     = info_col_cur;
  assign slot1_quarter = slot0_info ? info_quarter_cur + 1'b1 : info_quarter_cur;

  // FEC columns
  wire [3:0] slot0_fec_pos;
  wire [3:0] slot1_fec_pos;
  wire [4:0] slot0_fec_col;
  wire [4:0] slot1_fec_col;

  assign slot0_fec_pos = pos_cur[3:0] - SX_INFO_HALVES[3:0];
  assign slot1_fec_pos = slot1_pos[3:0] - SX_INFO_HALVES[3:0];
  assign slot0_fec_col = 5'd31 - {otu_row_cur[2:0], 2'b00} - {3'b000, slot0_fec_pos[3:2]};
  assign slot1_fec_col = 5'd31 - {slot1_row[2:0], 2'b00} - {3'b000, slot1_fec_pos[3:2]};

  // Next word
  wire [1:0] info_count;
  wire [2:0] info_quarter_sum;
  wire       last_word;
  wire       pos_wrap;

  assign info_count = {1'b0, slot0_info} + {1'b0, slot1_info};
  assign info_quarter_sum = {1'b0, info_quarter_cur} + {1'b0, info_count};
  assign last_word = (otu_row_cur == SX_SF_OTU_ROWS[3:0] - 1'b1) & (pos_cur == POS_LAST_WORD);
  assign pos_wrap = (pos_cur >= SX_OTU_ROW_HALVES[POS_W-1:0] - 8'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_open_q      <= 1'b0;
      pos_q          <= {POS_W{1'b0}};
      otu_row_q      <= 4'd0;
      info_col_q     <= COL_FIRST;
      info_quarter_q <= 2'd0;
    end else if (word_take) begin
      sf_open_q      <= ~last_word;
      pos_q          <= pos_wrap ? pos_cur + 8'd2 - SX_OTU_ROW_HALVES[POS_W-1:0] : pos_cur + 8'd2;
      otu_row_q      <= pos_wrap ? otu_row_cur + 1'b1 : otu_row_cur;
      info_col_q     <= info_quarter_sum[2] ? info_col_cur - 1'b1 : info_col_cur;
      info_quarter_q <= info_quarter_sum[1:0];
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  reg          w1_info0_q;
  reg          w1_info1_q;
  reg          w1_fec0_q;
  reg          w1_fec1_q;
  reg  [  5:0] w1_info_col_q;
  reg  [  1:0] w1_info_quarter0_q;
  reg  [  1:0] w1_info_quarter1_q;
  reg  [  4:0] w1_fec_col0_q;
  reg  [  4:0] w1_fec_col1_q;
  reg  [  1:0] w1_fec_quarter0_q;
  reg  [  1:0] w1_fec_quarter1_q;
  reg          w1_fec_page0_q;
  reg          w1_fec_page1_q;
  reg          w1_fill_q;
  reg  [  4:0] w1_fill_col_q;
  reg  [  1:0] w1_tokens_q;
  reg  [255:0] w1_data_q;

  wire         info_group_done;
  wire         fec_group_done;
  wire [  1:0] tokens_cur;

  assign info_group_done = slot1_info & (slot1_col[4:0] == 5'd0) & (slot1_quarter == 2'd3);
  assign fec_group_done  = (TX == 0) & ~slot1_info & (slot1_row == SX_SF_OTU_ROWS[3:0] - 1'b1) &
                           (slot1_fec_pos == 4'd15);
  assign tokens_cur      = !word_take ? 2'd0 :
                           info_group_done ? ((slot1_col[9:5] == 5'd2) ? TOKENS_GROUP_2 : 2'd1) :
                           fec_group_done ? 2'd1 : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_info0_q  <= 1'b0;
      w1_info1_q  <= 1'b0;
      w1_fec0_q   <= 1'b0;
      w1_fec1_q   <= 1'b0;
      w1_fill_q   <= 1'b0;
      w1_tokens_q <= 2'd0;
    end else begin
      w1_info0_q  <= word_take & slot0_info;
      w1_info1_q  <= word_take & slot1_info;
      w1_fec0_q   <= word_take & ~slot0_info & (TX == 0);
      w1_fec1_q   <= word_take & ~slot1_info & (TX == 0);
      w1_fill_q   <= word_take & (otu_row_cur == 4'd0) & (pos_cur < POS_FILL_END);
      w1_tokens_q <= tokens_cur;
    end
  end

  // Loaded every cycle, because a word_take enable would fan out to some 300
  // flops straight from the input decode. The write strobes above carry
  // word_take, so a word that was not taken is never written.
  always @(posedge clk) begin
    w1_info_col_q      <= info_col_cur[5:0];
    w1_info_quarter0_q <= slot0_quarter;
    w1_info_quarter1_q <= slot1_quarter;
    w1_fec_col0_q      <= slot0_fec_col;
    w1_fec_col1_q      <= slot1_fec_col;
    w1_fec_quarter0_q  <= slot0_fec_pos[1:0];
    w1_fec_quarter1_q  <= slot1_fec_pos[1:0];
    w1_fec_page0_q     <= ~otu_row_cur[3];
    w1_fec_page1_q     <= ~slot1_row[3];
    w1_fill_col_q      <= FILL_COL_BASE + {3'b000, pos_cur[3:2]};
    w1_data_q          <= ilv_in_data;
  end

  assign wr_tokens = w1_tokens_q;

  // ===========================================================================
  // Bank demux
  // ===========================================================================

  // Entry 4s+u is sub-block u of slot s, bit i being row 32u+i of the
  // half-word, which travels in word bit 255-128s-32u-i.
  reg     [8*ENTRY_W-1:0] entry_w1;
  integer                 entry;
  integer                 bit_index;

  always @(*) begin
    for (entry = 0; entry < 8; entry = entry + 1) begin
      for (bit_index = 0; bit_index < ENTRY_W; bit_index = bit_index + 1) begin
        entry_w1[ENTRY_W*entry+bit_index] = w1_data_q[255-ENTRY_W*entry-bit_index];
      end
    end
  end

  // Column c, sub-block v sits in bank (v - c) mod 16 at address {page, c}.
  // The skew subtracts the column because a FEC word can end one column with
  // sub-blocks 12 to 15 and start the next with 0 to 3, and an added column
  // would put two of those entries in one bank.
  genvar bank;
  generate
    for (bank = 0; bank < SX_BANKS; bank = bank + 1) begin : g_bank

      wire [        3:0] info_unit0;
      wire [        3:0] info_unit1;
      wire [        3:0] fec_unit0;
      wire [        3:0] fec_unit1;
      wire               info_hit0;
      wire               info_hit1;
      wire               fec_hit0;
      wire               fec_hit1;
      wire [ENTRY_W-1:0] info_entry0;
      wire [ENTRY_W-1:0] info_entry1;
      wire [ENTRY_W-1:0] fec_entry0;
      wire [ENTRY_W-1:0] fec_entry1;

      assign info_unit0 = bank[3:0] + w1_info_col_q[3:0] - {w1_info_quarter0_q, 2'b00};
      assign info_unit1 = bank[3:0] + w1_info_col_q[3:0] - {w1_info_quarter1_q, 2'b00};
      assign fec_unit0 = bank[3:0] + w1_fec_col0_q[3:0] - {w1_fec_quarter0_q, 2'b00};
      assign fec_unit1 = bank[3:0] + w1_fec_col1_q[3:0] - {w1_fec_quarter1_q, 2'b00};

      assign info_hit0 = w1_info0_q & (info_unit0[3:2] == 2'b00);
      assign info_hit1 = w1_info1_q & (info_unit1[3:2] == 2'b00);
      assign fec_hit0 = w1_fec0_q & (fec_unit0[3:2] == 2'b00);
      assign fec_hit1 = w1_fec1_q & (fec_unit1[3:2] == 2'b00);

      assign info_entry0 = entry_w1[ENTRY_W*{1'b0, info_unit0[1:0]}+:ENTRY_W];
      assign info_entry1 = entry_w1[ENTRY_W*{1'b1, info_unit1[1:0]}+:ENTRY_W];
      assign fec_entry0 = entry_w1[ENTRY_W*{1'b0, fec_unit0[1:0]}+:ENTRY_W];
      assign fec_entry1 = entry_w1[ENTRY_W*{1'b1, fec_unit1[1:0]}+:ENTRY_W];

      // The first eight words of group 31 leave half of the banks idle, and
      // those slots clear fill columns 28 to 31 because the page last held
      // group 3.
      assign wr_info_en[bank] = info_hit0 | info_hit1 | w1_fill_q;
      assign wr_info_addr[PAGE_ADDR_W*bank+:PAGE_ADDR_W] =
          (info_hit0 | info_hit1) ? w1_info_col_q[5:0] : {1'b1, w1_fill_col_q};
      assign wr_info_data[ENTRY_W*bank+:ENTRY_W] =
          info_hit0 ? info_entry0 : info_hit1 ? info_entry1 : {ENTRY_W{1'b0}};

      assign wr_fec_en[bank] = fec_hit0 | fec_hit1;
      assign wr_fec_addr[PAGE_ADDR_W*bank+:PAGE_ADDR_W] =
          fec_hit0 ? {w1_fec_page0_q, w1_fec_col0_q} : {w1_fec_page1_q, w1_fec_col1_q};
      assign wr_fec_data[ENTRY_W*bank+:ENTRY_W] = fec_hit0 ? fec_entry0 : fec_entry1;

    end
  endgenerate

endmodule
