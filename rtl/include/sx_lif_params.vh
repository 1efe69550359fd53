// =============================================================================
// sx_lif_params.vh : line interface geometry, rules and limits
// =============================================================================

// Lanes and words
localparam SX_LIF_LANES          = 4;
localparam SX_LIF_LANE_IDX_W     = 2;
localparam SX_LIF_LANE_BITS      = 64;
localparam SX_LIF_WORD_BITS      = 256;
localparam SX_LIF_BLOCK_BITS     = 128;
localparam SX_LIF_OFFSETS        = 64;
localparam SX_LIF_OFFSET_W       = 6;

// Frame and lane multiframe
localparam SX_LIF_FRAME_WORDS    = 510;
localparam SX_LIF_LANE_FRAME     = 510;
localparam SX_LIF_MARKER_PERIOD  = 2040;
localparam SX_LIF_MF_W           = 11;
localparam SX_LIF_WORD_IDX_W     = 9;
localparam SX_LIF_FCNT_W         = 8;

// Lane marker
localparam SX_LIF_FAS_BITS       = 48;
localparam [47:0] SX_LIF_FAS     = 48'hF6F6F6282828;
localparam [7:0] SX_LIF_MFAS_MASK = 8'hFF;
localparam SX_LIF_FAS_TOL        = 3;
localparam SX_LIF_MFAS_STEP      = 4;
localparam SX_LIF_LOSS_MISSES    = 5;

// Receive FIFO, activity and deskew
localparam SX_LIF_RXQ_DEPTH      = 16;
localparam SX_LIF_RXQ_ADDR_W     = 4;
localparam SX_LIF_ACT_LIMIT      = 64;
localparam SX_LIF_ACT_W          = 7;
localparam SX_LIF_DSK_DEPTH      = 128;
localparam SX_LIF_DSK_ADDR_W     = 7;
localparam SX_LIF_SKEW_W         = 7;
localparam SX_LIF_SKEW_TOL       = 79;

// Receive output rate and fill
localparam SX_LIF_RATE_W         = 16;
localparam SX_LIF_RATE_INC       = 53669;
localparam SX_LIF_FILL_WORDS     = 2550;
localparam SX_LIF_FILL_CNT_W     = 12;
localparam [255:0] SX_LIF_FILL_WORD = {256{1'b1}};
localparam [63:0] SX_LIF_FILL_LANE  = {64{1'b1}};

// Transmit FIFO and input lock
localparam SX_LIF_TXQ_DEPTH      = 16;
localparam SX_LIF_TXQ_ADDR_W     = 4;
localparam SX_LIF_TXQ_START      = 8;
localparam SX_LIF_TX_JITTER      = 4;
localparam SX_LIF_REQ_CNT_W      = 4;

// Synchronizers
localparam SX_LIF_SYNC_DEPTH     = 2;

// Bounds stated by the specification
localparam SX_LIF_ALIGN_FRAMES   = 12;
localparam SX_LIF_RX_LAT_MAX     = 48;
