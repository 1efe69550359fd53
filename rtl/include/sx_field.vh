// =============================================================================
// sx_field.vh : GF(2^10) definitions
// =============================================================================

localparam SX_GF_M           = 10;
localparam SX_GF_ORDER       = 1023;
localparam [10:0] SX_GF_POLY = 11'b100_0000_1001;
localparam SX_POS_SHORT_LO   = 1020;
localparam SX_POS_SHORT_HI   = 1022;
