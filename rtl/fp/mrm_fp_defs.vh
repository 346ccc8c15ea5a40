// First-path definitions

// Energy words of MRM_FP_PAR lags
localparam integer MRM_FP_PAR_LOG2 = 2;
localparam integer MRM_FP_HALF_W = MRM_FP_ENERGY_W / 2;

// Lag fields
localparam integer MRM_FP_PARITY_BIT = 2;
localparam integer MRM_FP_SLOT_LSB = 2;
localparam integer MRM_FP_SLOT_W = 3;
localparam integer MRM_FP_PAIR_LSB = 3;
localparam integer MRM_FP_PAIR_W = 2;
localparam integer MRM_FP_BLOCK_LSB = 5;
localparam integer MRM_FP_BLOCK_WORDS = 8;
localparam integer MRM_FP_BLOCK_LAGS = 32;

// Compare in 18-bit halves
function automatic [2:0] split_flags;
  input [MRM_FP_ENERGY_W-1:0] a;
  input [MRM_FP_ENERGY_W-1:0] b;
  begin
    split_flags = {
      a[MRM_FP_ENERGY_W-1:MRM_FP_HALF_W] > b[MRM_FP_ENERGY_W-1:MRM_FP_HALF_W],
      a[MRM_FP_ENERGY_W-1:MRM_FP_HALF_W] == b[MRM_FP_ENERGY_W-1:MRM_FP_HALF_W],
      a[MRM_FP_HALF_W-1:0] > b[MRM_FP_HALF_W-1:0]
    };
  end
endfunction

// Join the half flags
function automatic above;
  input [2:0] flags;
  begin
    above = flags[2] || (flags[1] && flags[0]);
  end
endfunction

// Span pass: class sums of e - FLOOR, split into a low and a high slice
localparam integer MRM_FP_CLASSES = 32;
localparam integer MRM_FP_CLASS_W = 43;
localparam integer MRM_FP_CLASS_LO_W = 22;
localparam integer MRM_FP_TERM_W = MRM_FP_ENERGY_W + 1;
localparam integer MRM_FP_PERIOD_LOG2 = 3;
localparam integer MRM_FP_SPACING_MAX = 2;

// Span pass: reads in flight and beats buffered for the checker
localparam integer MRM_FP_SPAN_READS = 4;
localparam integer MRM_FP_SPAN_BEATS = 20;
localparam integer MRM_FP_SPAN_LAGS = 8;
