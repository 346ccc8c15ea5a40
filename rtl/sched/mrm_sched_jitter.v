// Residual spread sums

module mrm_sched_jitter (
    clk,
    rst_n,
    clear,
    in_valid,
    in_add,
    in_last,
    in_resid,
    jit_valid,
    jit_s1,
    jit_s2
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam integer RESID_IN_W = MRM_FRAC_W;
  localparam integer RESID_SHIFT = 14;
  localparam integer VALUE_W = RESID_IN_W - RESID_SHIFT;
  localparam integer HALF_W = VALUE_W / 2;
  localparam integer SQUARE_W = 2 * VALUE_W;
  localparam integer CROSS_SHIFT = HALF_W + 1;
  localparam integer CROSS_SUM_W = SQUARE_W - CROSS_SHIFT;
  localparam integer S1_LOW_W = VALUE_W;
  localparam integer S1_HIGH_W = MRM_JIT_S1_W - S1_LOW_W;
  localparam integer S2_LOW_W = 23;
  localparam integer S2_HIGH_W = MRM_JIT_S2_W - S2_LOW_W;
  localparam integer SQUARE_HIGH_W = SQUARE_W - S2_LOW_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_add;
  input wire in_last;
  input wire [RESID_IN_W-1:0] in_resid;
  output wire jit_valid;
  output wire [MRM_JIT_S1_W-1:0] jit_s1;
  output wire [MRM_JIT_S2_W-1:0] jit_s2;

  // The residual's low 14 bits fall away in r >> 14
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   RESID_IN_W-1:0] resid_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      VALUE_W-1:0] value;
  wire                     add;

  reg                      last_s1;
  reg  [      VALUE_W-1:0] value_s1;
  reg  [      VALUE_W-1:0] magnitude_s1;
  reg                      last_s2;
  reg  [     2*HALF_W-1:0] high_square_s2;
  reg  [     2*HALF_W-1:0] cross_s2;
  reg  [     2*HALF_W-1:0] low_square_s2;
  reg                      sign_s2;
  reg                      carry_s2;
  reg                      last_s3;
  reg  [     SQUARE_W-1:0] square_s3;
  reg                      last_s4;
  reg  [SQUARE_HIGH_W-1:0] square_high_s4;
  reg                      carry_s4;

  reg  [     S1_LOW_W-1:0] s1_low_q;
  reg  [    S1_HIGH_W-1:0] s1_high_q;
  reg  [     S2_LOW_W-1:0] s2_low_q;
  reg  [    S2_HIGH_W-1:0] s2_high_q;
  reg                      done_q;

  wire [       S1_LOW_W:0] s1_low_sum;
  wire [  CROSS_SUM_W-1:0] square_sum;
  wire [       S2_LOW_W:0] s2_low_sum;

  assign resid_unused = in_resid;
  assign add = in_valid && in_add;
  assign value = add ? in_resid[RESID_IN_W-1:RESID_SHIFT] : {VALUE_W{1'b0}};

  // Take r >> 14 and its magnitude
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s1      <= 1'b0;
      value_s1     <= {VALUE_W{1'b0}};
      magnitude_s1 <= {VALUE_W{1'b0}};
    end else if (clear) begin
      last_s1      <= 1'b0;
      value_s1     <= {VALUE_W{1'b0}};
      magnitude_s1 <= {VALUE_W{1'b0}};
    end else begin
      last_s1      <= in_valid && in_last;
      value_s1     <= value;
      magnitude_s1 <= value[VALUE_W-1] ? -value : value;
    end
  end

  // Form the half products and add the low slice of S1
  assign s1_low_sum = {1'b0, s1_low_q} + {1'b0, value_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s2        <= 1'b0;
      high_square_s2 <= {(2 * HALF_W) {1'b0}};
      cross_s2       <= {(2 * HALF_W) {1'b0}};
      low_square_s2  <= {(2 * HALF_W) {1'b0}};
      sign_s2        <= 1'b0;
      carry_s2       <= 1'b0;
      s1_low_q       <= {S1_LOW_W{1'b0}};
    end else if (clear) begin
      last_s2        <= 1'b0;
      high_square_s2 <= {(2 * HALF_W) {1'b0}};
      cross_s2       <= {(2 * HALF_W) {1'b0}};
      low_square_s2  <= {(2 * HALF_W) {1'b0}};
      sign_s2        <= 1'b0;
      carry_s2       <= 1'b0;
      s1_low_q       <= {S1_LOW_W{1'b0}};
    end else begin
      last_s2        <= last_s1;
      high_square_s2 <= magnitude_s1[VALUE_W-1:HALF_W] * magnitude_s1[VALUE_W-1:HALF_W];
      cross_s2       <= magnitude_s1[VALUE_W-1:HALF_W] * magnitude_s1[HALF_W-1:0];
      low_square_s2  <= magnitude_s1[HALF_W-1:0] * magnitude_s1[HALF_W-1:0];
      sign_s2        <= value_s1[VALUE_W-1];
      carry_s2       <= s1_low_sum[S1_LOW_W];
      s1_low_q       <= s1_low_sum[S1_LOW_W-1:0];
    end
  end

  // Join the square and add the high slice of S1. The cross product enters
  // twice, so it is shifted one place past the half width. The square is at
  // most 2^30, so the sum needs no carry out.
  assign square_sum = {high_square_s2, low_square_s2[2*HALF_W-1:CROSS_SHIFT]} +
      {{(CROSS_SUM_W - 2 * HALF_W) {1'b0}}, cross_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s3   <= 1'b0;
      square_s3 <= {SQUARE_W{1'b0}};
      s1_high_q <= {S1_HIGH_W{1'b0}};
    end else if (clear) begin
      last_s3   <= 1'b0;
      square_s3 <= {SQUARE_W{1'b0}};
      s1_high_q <= {S1_HIGH_W{1'b0}};
    end else begin
      last_s3   <= last_s2;
      square_s3 <= {square_sum, low_square_s2[CROSS_SHIFT-1:0]};
      s1_high_q <= s1_high_q + {S1_HIGH_W{sign_s2}} + {{(S1_HIGH_W - 1) {1'b0}}, carry_s2};
    end
  end

  // Add the low slice of S2
  assign s2_low_sum = {1'b0, s2_low_q} + {1'b0, square_s3[S2_LOW_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_s4        <= 1'b0;
      square_high_s4 <= {SQUARE_HIGH_W{1'b0}};
      carry_s4       <= 1'b0;
      s2_low_q       <= {S2_LOW_W{1'b0}};
    end else if (clear) begin
      last_s4        <= 1'b0;
      square_high_s4 <= {SQUARE_HIGH_W{1'b0}};
      carry_s4       <= 1'b0;
      s2_low_q       <= {S2_LOW_W{1'b0}};
    end else begin
      last_s4        <= last_s3;
      square_high_s4 <= square_s3[SQUARE_W-1:S2_LOW_W];
      carry_s4       <= s2_low_sum[S2_LOW_W];
      s2_low_q       <= s2_low_sum[S2_LOW_W-1:0];
    end
  end

  // Add the high slice of S2 and hold the sums until the next clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_high_q <= {S2_HIGH_W{1'b0}};
      done_q    <= 1'b0;
    end else if (clear) begin
      s2_high_q <= {S2_HIGH_W{1'b0}};
      done_q    <= 1'b0;
    end else begin
      s2_high_q <= s2_high_q + {{(S2_HIGH_W - SQUARE_HIGH_W) {1'b0}}, square_high_s4} +
          {{(S2_HIGH_W - 1) {1'b0}}, carry_s4};
      if (last_s4) begin
        done_q <= 1'b1;
      end
    end
  end

  assign jit_valid = done_q;
  assign jit_s1 = {s1_high_q, s1_low_q};
  assign jit_s2 = {s2_high_q, s2_low_q};

endmodule
