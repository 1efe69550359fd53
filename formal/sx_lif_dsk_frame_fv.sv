// =============================================================================
// sx_lif_dsk_frame_fv.sv : deskew frame counts and word order proof
// =============================================================================

module sx_lif_dsk_frame_fv (
    input logic         clk,
    input logic [  3:0] lane_valid,
    input logic [255:0] lane_data,
    input logic [  3:0] lane_sof,
    input logic [ 31:0] lane_fcnt,
    input logic [  3:0] lane_locked,
    input logic [  7:0] lane_id,
    input logic [  8:0] track_index
);

  `include "sx_lif_params.vh"

  // verilog_format: off
  localparam LANES   = SX_LIF_LANES;
  localparam LANE_W  = SX_LIF_LANE_BITS;
  localparam FCNT_W  = SX_LIF_FCNT_W;
  localparam DEPTH   = SX_LIF_DSK_DEPTH;
  localparam ADDR_W  = SX_LIF_DSK_ADDR_W;
  localparam LEVEL_W = ADDR_W + 1;
  localparam COUNT_W = LEVEL_W + 1;
  localparam SPACING = DEPTH;
  localparam SINCE_W = 10;
  // verilog_format: on

  // ===========================================================================
  // Reset and design
  // ===========================================================================

  // Reset is low in the first cycle only
  logic rst_n;

  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic         dsk_valid;
  logic [255:0] dsk_data;
  logic         dsk_sof;
  logic [  7:0] dsk_fcnt;
  logic         dsk_aligned;
  logic [  7:0] dsk_map;
  logic [ 27:0] dsk_skew;
  logic         dsk_align_loss;
  logic         dsk_ovf;
  logic         dsk_dup;
  logic         dsk_fc_err;

  sx_lif_dsk u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_valid    (lane_valid),
      .lane_data     (lane_data),
      .lane_sof      (lane_sof),
      .lane_fcnt     (lane_fcnt),
      .lane_locked   (lane_locked),
      .lane_id       (lane_id),
      .dsk_valid     (dsk_valid),
      .dsk_data      (dsk_data),
      .dsk_sof       (dsk_sof),
      .dsk_fcnt      (dsk_fcnt),
      .dsk_aligned   (dsk_aligned),
      .dsk_map       (dsk_map),
      .dsk_skew      (dsk_skew),
      .dsk_align_loss(dsk_align_loss),
      .dsk_ovf       (dsk_ovf),
      .dsk_dup       (dsk_dup),
      .dsk_fc_err    (dsk_fc_err)
  );

  // ===========================================================================
  // Lane contract
  // ===========================================================================

  // Inputs as the deskew registers them
  logic [LANES-1:0] in_valid_q;
  logic [LANES-1:0] in_sof_q;
  logic [LANES-1:0] in_locked_q;
  logic [LANES*FCNT_W-1:0] in_fcnt_q;

  always @(posedge clk) begin
    in_valid_q  <= rst_n ? lane_valid : {LANES{1'b0}};
    in_sof_q    <= rst_n ? lane_sof & lane_valid : {LANES{1'b0}};
    in_locked_q <= rst_n ? lane_locked : {LANES{1'b0}};
    in_fcnt_q   <= rst_n ? lane_fcnt : {(LANES * FCNT_W) {1'b0}};
  end

  // A locked lane starts a lane frame every 510 words. Only a spacing of
  // DEPTH words is assumed, which is all the single frame start record of
  // each buffer needs, so the cover task reaches a read within reach. The
  // words are counted as the deskew registers them. The count restarts at
  // every frame start and is forgotten while the lane is out of lock,
  // apart from a start in the cycle before its lock.
  logic [LANES-1:0] seen_q;
  logic [SINCE_W-1:0] since_q[LANES];
  logic [8:0] track_index_q;

  always @(posedge clk) begin : p_contract
    integer lane;
    track_index_q <= track_index;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!rst_n) begin
        seen_q[lane]  <= 1'b0;
        since_q[lane] <= {SINCE_W{1'b0}};
      end else if (in_sof_q[lane]) begin
        seen_q[lane]  <= 1'b1;
        since_q[lane] <= 1;
      end else if (!in_locked_q[lane]) begin
        seen_q[lane] <= 1'b0;
      end else if (in_valid_q[lane] && since_q[lane] != {SINCE_W{1'b1}}) begin
        since_q[lane] <= since_q[lane] + 1'b1;
      end
    end
  end

  for (genvar g = 0; g < LANES; g = g + 1) begin : g_contract
    always @* begin
      if (rst_n && in_sof_q[g] && seen_q[g]) begin
        m_frame_spacing : assume (since_q[g] >= SPACING);
      end
    end
  end

  // The tracked index is one free constant per run
  always @* begin
    if (rst_n) begin
      m_track_stable : assume (track_index == track_index_q);
    end
  end

  // ===========================================================================
  // Reference counts and tracked words
  // ===========================================================================

  logic [LANES-1:0] wr_en;
  logic rd_en;
  logic flush;

  assign wr_en = u_dut.dsk_wr_en;
  assign rd_en = u_dut.dsk_rd_en;
  assign flush = u_dut.dsk_flush;

  // Per lane since the last flush: words written and read, and the word
  // written when the write count equals the tracked index
  logic [COUNT_W-1:0] wr_count_q[LANES];
  logic [COUNT_W-1:0] rd_count_q[LANES];
  logic [COUNT_W-1:0] sof_index_q[LANES];
  logic [LANES-1:0] sof_in_q;
  logic [LANE_W-1:0] rec_data_q[LANES];
  logic [LANES-1:0] rec_sof_q;
  logic [FCNT_W-1:0] rec_fcnt_q[LANES];
  logic check_q;

  always @(posedge clk) begin : p_track
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (!rst_n || flush) begin
        wr_count_q[lane] <= {COUNT_W{1'b0}};
        rd_count_q[lane] <= {COUNT_W{1'b0}};
      end else begin
        if (wr_en[lane]) begin
          wr_count_q[lane] <= wr_count_q[lane] + 1'b1;
        end
        if (rd_en) begin
          rd_count_q[lane] <= rd_count_q[lane] + 1'b1;
        end
      end
      if (!rst_n || flush) begin
        sof_in_q[lane] <= 1'b0;
      end else if (wr_en[lane] && in_sof_q[lane]) begin
        sof_in_q[lane] <= 1'b1;
      end else if (rd_en && rd_count_q[lane] == sof_index_q[lane]) begin
        sof_in_q[lane] <= 1'b0;
      end
      if (wr_en[lane] && in_sof_q[lane]) begin
        sof_index_q[lane] <= wr_count_q[lane];
      end
      if (wr_en[lane] && wr_count_q[lane] == track_index) begin
        rec_data_q[lane] <= u_dut.dsk_in_data_q[lane*LANE_W+:LANE_W];
        rec_sof_q[lane]  <= in_sof_q[lane];
        rec_fcnt_q[lane] <= in_fcnt_q[lane*FCNT_W+:FCNT_W];
      end
    end
    check_q <= rst_n && rd_en && rd_count_q[0] == track_index;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [LANE_W-1:0] out_data[LANES];
  logic fcnt_same;

  always @* begin : p_same
    integer lane;
    fcnt_same = 1'b1;
    for (lane = 1; lane < LANES; lane = lane + 1) begin
      if (rec_fcnt_q[lane] != rec_fcnt_q[0]) begin
        fcnt_same = 1'b0;
      end
    end
  end

  // The harness copies of the input stage
  always @* begin
    if (rst_n) begin
      a_in_copy :
      assert (in_valid_q == u_dut.dsk_in_valid_q &&
              in_sof_q == u_dut.dsk_in_sof_q && in_locked_q == u_dut.dsk_locked_q &&
              in_fcnt_q == u_dut.dsk_in_fcnt_q);
    end
  end

  // The read of the tracked index passes the tracked words on, and a frame
  // start leaves on all four lanes with one frame count or not at all
  always @* begin
    if (rst_n && check_q && dsk_valid) begin
      a_sof_all : assert (dsk_sof == (&rec_sof_q) && (|rec_sof_q) == (&rec_sof_q));
      if (dsk_sof) begin
        a_fcnt_same : assert (fcnt_same && dsk_fcnt == rec_fcnt_q[0]);
      end
    end
  end

  logic [LEVEL_W-1:0] level[LANES];
  logic [LANES-1:0] pending;
  logic [LANES-1:0] sof_held;

  for (genvar g = 0; g < LANES; g = g + 1) begin : g_lane
    assign out_data[g] = dsk_data[g*LANE_W+:LANE_W];
    assign level[g] = u_dut.dsk_level_q[g*LEVEL_W+:LEVEL_W];
    assign pending[g] = COUNT_W'(track_index - rd_count_q[g]) < {1'b0, level[g]};
    assign sof_held[g] = COUNT_W'(sof_index_q[g] - rd_count_q[g]) < {1'b0, level[g]};

    always @* begin
      if (rst_n) begin

        if (check_q && dsk_valid) begin
          a_data : assert (out_data[g] == rec_data_q[g]);
        end
        if (check_q) begin
          a_read_word : assert (u_dut.g_buf[g].u_buf.ram_rd_data_q == rec_data_q[g]);
        end

        // The tracked read finds its word written
        if (rd_en && rd_count_q[g] == track_index) begin
          a_written : assert (pending[g]);
        end

        // Invariants for the induction
        a_level_max : assert (level[g] <= DEPTH);
        a_level : assert ({1'b0, level[g]} == COUNT_W'(wr_count_q[g] - rd_count_q[g]));
        a_lockstep : assert (rd_count_q[g] == rd_count_q[0]);
        a_wr_ptr : assert (u_dut.dsk_wr_ptr_q[g*ADDR_W+:ADDR_W] == wr_count_q[g][ADDR_W-1:0]);
        a_rd_ptr : assert (u_dut.dsk_rd_ptr_q[g*ADDR_W+:ADDR_W] == rd_count_q[g][ADDR_W-1:0]);
        if (pending[g]) begin
          a_word_held : assert (u_dut.g_buf[g].u_buf.ram_track_word_q == rec_data_q[g]);
        end
        if (!u_dut.dsk_open_q[g]) begin
          a_closed : assert (wr_count_q[g] == 0 && level[g] == 0 && !sof_in_q[g]);
        end
        if (u_dut.dsk_state_q == 2'd2) begin
          a_aligned_open : assert (u_dut.dsk_open_q[g]);
        end
        a_sof_pend : assert (u_dut.dsk_sof_pend_q[g] == sof_in_q[g]);
        if (sof_in_q[g]) begin
          a_sof_held : assert (sof_held[g]);
        end
        if (u_dut.dsk_sof_pend_q[g]) begin
          a_sof_addr : assert (u_dut.dsk_sof_addr_q[g*ADDR_W+:ADDR_W] == sof_index_q[g][ADDR_W-1:0]);
        end
        if (u_dut.dsk_sof_pend_q[g] && u_dut.dsk_locked_q[g]) begin
          a_sof_spaced :
          assert (seen_q[g] && since_q[g] == SINCE_W'(COUNT_W'(wr_count_q[g] - sof_index_q[g])));
        end
        if (pending[g]) begin
          a_rec_sof : assert (rec_sof_q[g] == (u_dut.dsk_sof_pend_q[g] && sof_index_q[g] == track_index));
        end
        if (pending[g] && rec_sof_q[g]) begin
          a_rec_fcnt : assert (u_dut.dsk_sof_fcnt_q[g*FCNT_W+:FCNT_W] == rec_fcnt_q[g]);
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always @* begin
    if (rst_n) begin
      c_tracked_sof : cover (check_q && dsk_valid && dsk_sof && track_index == 0);
      c_tracked_later : cover (check_q && dsk_valid && !dsk_sof && track_index == 2);
    end
  end

endmodule
