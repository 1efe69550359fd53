// =============================================================================
// sx_dat_ptr.v : data buffer address sequence
// =============================================================================

module sx_dat_ptr #(
    parameter SF_WORDS = 2040
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ptr_valid,
    input  wire        ptr_sfs,
    output wire [12:0] ptr_addr
);

  `include "sx_geom.vh"
  `include "sx_params.vh"

  localparam ADDR_W = SX_DAT_ADDR_W;
  localparam PAIR_W = SX_DAT_PAIR_W;
  localparam OFFSET_W = ADDR_W - PAIR_W;
  localparam COUNT_W = SX_SF_WORD_W;
  localparam integer PAIR_LAST = SX_DAT_PAIRS - 1;
  localparam integer OFFSET_LAST = SX_DAT_PAIR_WORDS - 1;
  localparam integer WORD_LAST = SF_WORDS - 1;

  reg  [  ADDR_W-1:0] ptr_next_q;
  reg                 ptr_in_sf_q;
  reg  [ COUNT_W-1:0] ptr_count_q;

  wire [  PAIR_W-1:0] ptr_next_pair;
  wire [OFFSET_W-1:0] ptr_next_offset;
  wire [  PAIR_W-1:0] ptr_next_pair_inc;
  wire                ptr_realign;
  wire [  PAIR_W-1:0] ptr_pair;
  wire [OFFSET_W-1:0] ptr_offset;
  wire [  PAIR_W-1:0] ptr_pair_inc;
  wire                ptr_sf_last;
  wire                ptr_pair_end;

  // ---------------------------------------------------------------------------
  // Address of the present word
  // ---------------------------------------------------------------------------

  assign ptr_next_pair = ptr_next_q[ADDR_W-1:OFFSET_W];
  assign ptr_next_offset = ptr_next_q[OFFSET_W-1:0];
  assign ptr_next_pair_inc = (ptr_next_pair == PAIR_LAST[PAIR_W-1:0]) ? {PAIR_W{1'b0}} : ptr_next_pair + 1'b1;

  assign ptr_realign = ptr_sfs && (ptr_next_offset != {OFFSET_W{1'b0}});
  assign ptr_pair = ptr_realign ? ptr_next_pair_inc : ptr_next_pair;
  assign ptr_offset = ptr_realign ? {OFFSET_W{1'b0}} : ptr_next_offset;
  assign ptr_addr = {ptr_pair, ptr_offset};

  // ---------------------------------------------------------------------------
  // Next address
  // ---------------------------------------------------------------------------

  assign ptr_pair_inc = (ptr_pair == PAIR_LAST[PAIR_W-1:0]) ? {PAIR_W{1'b0}} : ptr_pair + 1'b1;
  assign ptr_sf_last = ptr_in_sf_q && !ptr_sfs && (ptr_count_q == WORD_LAST[COUNT_W-1:0]);
  assign ptr_pair_end = ptr_sf_last || (ptr_offset == OFFSET_LAST[OFFSET_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_next_q  <= {ADDR_W{1'b0}};
      ptr_in_sf_q <= 1'b0;
      ptr_count_q <= {COUNT_W{1'b0}};
    end else if (ptr_valid) begin
      ptr_next_q <= ptr_pair_end ? {ptr_pair_inc, {OFFSET_W{1'b0}}} : {ptr_pair, ptr_offset + 1'b1};
      if (ptr_sfs) begin
        ptr_in_sf_q <= 1'b1;
        ptr_count_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else if (ptr_sf_last) begin
        ptr_in_sf_q <= 1'b0;
        ptr_count_q <= {COUNT_W{1'b0}};
      end else if (ptr_in_sf_q) begin
        ptr_count_q <= ptr_count_q + 1'b1;
      end
    end
  end

endmodule
