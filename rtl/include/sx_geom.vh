// =============================================================================
// sx_geom.vh : superframe and stream geometry
// =============================================================================

// Stream
localparam SX_WORD_BITS      = 256;
localparam SX_HALF_BITS      = 128;
localparam SX_FRAME_WORDS    = 510;
localparam SX_SF_FRAMES      = 4;
localparam SX_SF_WORDS       = 2040;
localparam SX_SF_WORD_W      = 11;
localparam SX_OTU_ROW_HALVES = 255;
localparam SX_INFO_HALVES    = 239;
localparam SX_FEC_HALVES     = 16;
localparam SX_SF_OTU_ROWS    = 16;

// Codeword array
localparam SX_ROWS           = 512;
localparam SX_ROW_W          = 9;
localparam SX_COLS           = 1024;
localparam SX_COL_W          = 10;
localparam SX_CODE_LEN       = 1020;
localparam SX_GROUPS         = 32;
localparam SX_GROUP_W        = 5;
localparam SX_GROUP_COLS     = 32;
localparam SX_SBLKS          = 16;
localparam SX_SBLK_W         = 4;
localparam SX_SBLK_ROWS      = 32;
localparam SX_LANES          = 16;
localparam SX_BANKS          = 16;
localparam SX_BANK_W         = 4;

// Codes
localparam SX_CODE_HOR       = 1'b0;
localparam SX_CODE_SLP       = 1'b1;

// Syndrome word
localparam SX_SYN_W          = 32;
localparam SX_S1_LSB         = 0;
localparam SX_S3_LSB         = 10;
localparam SX_S5_LSB         = 20;
localparam SX_RES_LSB        = 30;
