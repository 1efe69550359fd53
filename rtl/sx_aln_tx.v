// =============================================================================
// sx_aln_tx.v : transmit framer, FAS and MFAS insertion
// =============================================================================

module sx_aln_tx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sys_tx_valid,
    input  wire [255:0] sys_tx_data,
    input  wire         sys_tx_sof,
    output wire         aln_tx_valid,
    output wire [255:0] aln_tx_data,
    output wire         aln_tx_sof,
    output wire         aln_tx_sfs,
    output wire         aln_tx_framed,
    output wire         aln_tx_sof_err
);

  `include "sx_geom.vh"

  localparam FRAME_POS_W = 9;
  localparam [FRAME_POS_W-1:0] FRAME_POS_LAST = SX_FRAME_WORDS - 1;
  localparam MFAS_W = 8;
  localparam FAS_W = 48;
  localparam [FAS_W-1:0] FAS_PATTERN = 48'hF6F6F6282828;
  localparam OVERHEAD_W = FAS_W + MFAS_W;
  localparam PAYLOAD_W = SX_WORD_BITS - OVERHEAD_W;

  // ---------------------------------------------------------------------------
  // Frame counter
  // ---------------------------------------------------------------------------

  reg                    tx_framed_q;
  reg  [FRAME_POS_W-1:0] tx_pos_q;
  reg  [     MFAS_W-1:0] tx_mfas_q;

  wire                   tx_first_word;
  wire                   tx_frame_start;
  wire                   tx_sof_misplaced;
  wire [     MFAS_W-1:0] tx_mfas_word;

  // sof checks
  assign tx_first_word = tx_framed_q && (tx_pos_q == FRAME_POS_LAST);
  assign tx_frame_start = sys_tx_valid && (tx_first_word || (!tx_framed_q && sys_tx_sof));
  assign tx_sof_misplaced = sys_tx_valid && sys_tx_sof && tx_framed_q && !tx_first_word;
  assign tx_mfas_word = tx_framed_q ? tx_mfas_q + 1'b1 : {MFAS_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_framed_q <= 1'b0;
      tx_pos_q    <= {FRAME_POS_W{1'b0}};
      tx_mfas_q   <= {MFAS_W{1'b0}};
    end else if (tx_frame_start) begin
      tx_framed_q <= 1'b1;
      tx_pos_q    <= {FRAME_POS_W{1'b0}};
      tx_mfas_q   <= tx_mfas_word;
    end else if (sys_tx_valid && tx_framed_q) begin
      tx_pos_q <= tx_pos_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Overhead insertion
  // ---------------------------------------------------------------------------

  reg                    tx_valid_q1;
  reg [SX_WORD_BITS-1:0] tx_data_q1;
  reg                    tx_sof_q1;
  reg                    tx_sfs_q1;
  reg                    tx_sof_err_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q1   <= 1'b0;
      tx_sof_q1     <= 1'b0;
      tx_sfs_q1     <= 1'b0;
      tx_sof_err_q1 <= 1'b0;
    end else begin
      tx_valid_q1   <= sys_tx_valid;
      tx_sof_q1     <= tx_frame_start;
      tx_sfs_q1     <= tx_frame_start && (tx_mfas_word[1:0] == 2'd0);
      tx_sof_err_q1 <= tx_sof_misplaced;
    end
  end

  always @(posedge clk) begin
    if (tx_frame_start) begin
      tx_data_q1 <= {FAS_PATTERN, tx_mfas_word, sys_tx_data[PAYLOAD_W-1:0]};
    end else begin
      tx_data_q1 <= sys_tx_data;
    end
  end

  assign aln_tx_valid = tx_valid_q1;
  assign aln_tx_data = tx_data_q1;
  assign aln_tx_sof = tx_sof_q1;
  assign aln_tx_sfs = tx_sfs_q1;
  assign aln_tx_framed = tx_framed_q;
  assign aln_tx_sof_err = tx_sof_err_q1;

endmodule
