// Span checker polarity sum definitions
//
// Included inside module bodies after mrm_defs.vh, so it carries no include
// guard. The pair sums cover the offsets -8 to -1 and 1 to 8 (16 slots, 136
// sums with j <= k) and the correlation sums the offsets -16 to 16, so the
// history reaches 16 pulses either side.

localparam integer MRM_ALIAS_DEPTH_MAX = 8;
localparam integer MRM_ALIAS_DEPTH_W = 4;
localparam integer MRM_SPAN_REACH = 16;
localparam integer MRM_PAIR_SLOTS = 16;
localparam integer MRM_PAIR_SUMS = 136;
localparam integer MRM_CORR_SUMS = 33;
localparam integer MRM_POLSUM_W = 16;
localparam integer MRM_POLSUM_ADDR_W = 8;
localparam integer MRM_POLSUM_CORR_BASE = 192;
localparam integer MRM_PULSES_MAX = 16384;
