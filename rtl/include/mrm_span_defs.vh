// Span check definitions

// Included inside module bodies after mrm_defs.vh, so it carries no include
// guard.

// Depth, reach and tested lags
localparam integer MRM_ALIAS_DEPTH_MAX = 8;
localparam integer MRM_ALIAS_DEPTH_W = 4;
localparam integer MRM_CLASS_LAGS = 2 * MRM_ALIAS_DEPTH_MAX + 1;
localparam integer MRM_SPAN_REACH = 2 * MRM_ALIAS_DEPTH_MAX;
localparam integer MRM_PRE_SPAN_MAX = 10;
localparam integer MRM_CHK_SPAN_MAX = 4;
localparam integer MRM_SPAN_LAGS_MAX = MRM_PRE_SPAN_MAX + MRM_CHK_SPAN_MAX + 1;
localparam integer MRM_SPAN_K_W = 5;

// Polarity sums
localparam integer MRM_PAIR_SLOTS = 16;
localparam integer MRM_PAIR_SUMS = 136;
localparam integer MRM_CORR_SUMS = 33;
localparam integer MRM_POLSUM_W = 16;
localparam integer MRM_POLSUM_ADDR_W = 8;
localparam integer MRM_POLSUM_CORR_BASE = 192;
localparam integer MRM_PULSES_MAX = 16384;

// Reciprocal of N
localparam integer MRM_RECIP_W = 16;
localparam integer MRM_RECIP_BITS = 14;
localparam integer MRM_RECIP_FRACTION = 24;
localparam integer MRM_COUNT_LEN_W = 5;

// Class amplitudes, tail and slope from the first-path unit
localparam integer MRM_SPAN_AMP_W = 18;
localparam integer MRM_SPAN_TAIL_W = 42;
localparam integer MRM_SPAN_SLOPE_RAW_W = 38;

// Residual spread
localparam integer MRM_JIT_S1_W = 31;
localparam integer MRM_JIT_S2_W = 45;
localparam integer MRM_JITTER_W = 24;

// Test terms
localparam integer MRM_SPAN_ALIAS_W = 80;
localparam integer MRM_SPAN_SLOPE_W = 58;
localparam integer MRM_SPAN_TIMING_W = 72;
localparam integer MRM_SPAN_U_W = 84;
localparam integer MRM_SPAN_CENTRE_W = 56;
localparam integer MRM_GAIN_FRACTION = 12;
localparam integer MRM_REL_FRACTION = 10;
localparam integer MRM_REL_FLOOR = 16;
localparam integer MRM_NARROW_FRACTION = 4;
