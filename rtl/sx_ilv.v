// =============================================================================
// sx_ilv.v : interleaver, OTU word order to column groups
// =============================================================================

module sx_ilv #(
    parameter TX = 0
) (
    input wire clk,
    input wire rst_n,

    input wire         ilv_in_valid,
    input wire [255:0] ilv_in_data,
    input wire         ilv_in_sfs,
    input wire         ilv_in_sf_end,
    input wire         ilv_in_sf_ok,

    output wire ilv_sf_start,
    output wire ilv_sf_set,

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

  // ---------------------------------------------------------------------------
  // Word decode and page writes
  // ---------------------------------------------------------------------------
  wire         wr_set;
  wire [ 15:0] wr_info_en;
  wire [ 95:0] wr_info_addr;
  wire [511:0] wr_info_data;
  wire [ 15:0] wr_fec_en;
  wire [ 95:0] wr_fec_addr;
  wire [511:0] wr_fec_data;
  wire [  1:0] wr_tokens;

  sx_ilv_wr #(
      .TX(TX)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .ilv_in_valid (ilv_in_valid),
      .ilv_in_data  (ilv_in_data),
      .ilv_in_sfs   (ilv_in_sfs),
      .ilv_in_sf_end(ilv_in_sf_end),
      .ilv_in_sf_ok (ilv_in_sf_ok),
      .wr_sf_start  (ilv_sf_start),
      .wr_set       (wr_set),
      .wr_info_en   (wr_info_en),
      .wr_info_addr (wr_info_addr),
      .wr_info_data (wr_info_data),
      .wr_fec_en    (wr_fec_en),
      .wr_fec_addr  (wr_fec_addr),
      .wr_fec_data  (wr_fec_data),
      .wr_tokens    (wr_tokens)
  );

  assign ilv_sf_set = wr_set;

  // ---------------------------------------------------------------------------
  // Information pages
  // ---------------------------------------------------------------------------
  wire [ 15:0] rd_info_en;
  wire [ 15:0] rd_fec_en;
  wire [ 95:0] rd_addr;
  wire [511:0] rd_info_data;
  wire [511:0] rd_fec_data;

  sx_ilv_store u_info_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .store_wr_en  (wr_info_en),
      .store_wr_addr(wr_info_addr),
      .store_wr_data(wr_info_data),
      .store_rd_en  (rd_info_en),
      .store_rd_addr(rd_addr),
      .store_rd_data(rd_info_data)
  );

  // ---------------------------------------------------------------------------
  // FEC store
  // ---------------------------------------------------------------------------
  generate
    if (TX == 0) begin : g_fec_store
      sx_ilv_store u_fec_store (
          .clk          (clk),
          .rst_n        (rst_n),
          .store_wr_en  (wr_fec_en),
          .store_wr_addr(wr_fec_addr),
          .store_wr_data(wr_fec_data),
          .store_rd_en  (rd_fec_en),
          .store_rd_addr(rd_addr),
          .store_rd_data(rd_fec_data)
      );
    end else begin : g_no_fec_store
      assign rd_fec_data = {512{1'b0}};

      // The transmit instance drops the FEC fields
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_fec;
      assign unused_fec = ^{wr_fec_en, wr_fec_addr, wr_fec_data, rd_fec_en};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sub-block reads and segments
  // ---------------------------------------------------------------------------
  sx_ilv_rd #(
      .TX(TX)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_tokens       (wr_tokens),
      .wr_set          (wr_set),
      .rd_info_en      (rd_info_en),
      .rd_fec_en       (rd_fec_en),
      .rd_addr         (rd_addr),
      .rd_info_data    (rd_info_data),
      .rd_fec_data     (rd_fec_data),
      .ilv_seg_valid   (ilv_seg_valid),
      .ilv_seg_set     (ilv_seg_set),
      .ilv_seg_group   (ilv_seg_group),
      .ilv_seg_first   (ilv_seg_first),
      .ilv_seg_last    (ilv_seg_last),
      .ilv_seg_hor_row (ilv_seg_hor_row),
      .ilv_seg_hor_data(ilv_seg_hor_data),
      .ilv_seg_slp_row (ilv_seg_slp_row),
      .ilv_seg_slp_data(ilv_seg_slp_data)
  );

endmodule
