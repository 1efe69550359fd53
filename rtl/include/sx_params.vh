// =============================================================================
// sx_params.vh : timing budgets and latencies
// =============================================================================

// Clock and line
localparam SX_SF_MAX_CYCLES  = 2550;
localparam SX_SYN_TAIL       = 160;
localparam SX_SCHED_BUDGET   = SX_SF_WORDS - SX_SYN_TAIL;

// Reset
localparam SX_RST_SYNC_DEPTH = 2;

// Receive path latencies
localparam SX_D              = 4800;
localparam SX_ALN_RX_LAT     = 2;
localparam SX_DAT_DELAY      = SX_D - SX_ALN_RX_LAT;
localparam SX_DAT_WORDS      = 6144;
localparam SX_DAT_MACROS     = 96;
localparam SX_DAT_MACRO_WORDS = 64;
localparam SX_DAT_PAIR_WORDS = 128;
localparam SX_DAT_PAIRS      = 48;
localparam SX_DAT_PAIR_W     = 6;
localparam SX_DAT_ADDR_W     = 13;

// Transmit path latencies
localparam SX_D_ENC          = 3328;
localparam SX_ALN_TX_LAT     = 1;
localparam SX_ENC_DELAY      = SX_D_ENC - SX_ALN_TX_LAT;
localparam SX_ENC_WORDS      = 4096;
localparam SX_ENC_MACROS     = 16;
localparam SX_ENC_MACRO_WORDS = 256;

// Late transmit superframes
localparam SX_ENC_TAIL       = 160;
localparam SX_ENC_SOLVE_LAT  = 519;
localparam SX_ENC_FLAG_LAT   = 1;
localparam SX_ENC_READ_LEAD  = 4;
localparam SX_TX_LATE_SPAN   = SX_D_ENC - SX_ALN_TX_LAT - SX_ENC_TAIL - SX_ENC_SOLVE_LAT -
                               SX_ENC_FLAG_LAT - SX_ENC_READ_LEAD;

// Iteration schedule
localparam SX_BDC_LAT        = 12;
localparam SX_SCAN_CYCLES    = 48;
localparam SX_READ_MARGIN    = 64;

// Receive read-out deadlines, in edges from t0 or t2039 at line_rx
localparam SX_RX_DEADLINE    = SX_D - SX_READ_MARGIN;
localparam SX_RX_START_TAIL  = SX_SYN_TAIL;
localparam SX_RX_START_LAT   = SX_ALN_RX_LAT + 2;
localparam SX_RX_FLUSH       = SX_RX_DEADLINE - SX_ALN_RX_LAT;

// Correction queues and half-iteration drain by DEC_ENGINES, 1 in the low
// byte to 8 in the high byte. The drain grows at 6 to 8 engines so that a
// flip admitted last to a full queue still lands in its half-iteration, with
// at least one cycle to spare.
localparam [63:0] SX_XQ_PUSH_TABLE    = {8'd12, 8'd12, 8'd11, 8'd11, 8'd10, 8'd9, 8'd6, 8'd6};
localparam [63:0] SX_XQ_DEPTH_TABLE   = {8'd27, 8'd24, 8'd22, 8'd21, 8'd18, 8'd17, 8'd16, 8'd16};
localparam [63:0] SX_FQ_DEPTH_TABLE   = {8'd26, 8'd23, 8'd21, 8'd20, 8'd20, 8'd17, 8'd16, 8'd16};
localparam [63:0] SX_HALF_DRAIN_TABLE = {8'd76, 8'd70, 8'd66, 8'd64, 8'd64, 8'd64, 8'd64, 8'd64};
localparam SX_XQ_COUNT_W     = 5;
localparam SX_FQ_LEVEL_W     = 5;

// Syndrome RAM and flip queues
localparam SX_SYN_RD_LAT     = 2;
localparam SX_FLIP_LAT       = 4;
localparam SX_FLIP_CYCLES    = 2;

// Landing after admission at the first place of a queue
localparam SX_XQ_LAND_LAT    = 6;
localparam SX_FQ_LAND_LAT    = SX_FLIP_LAT + 2;
