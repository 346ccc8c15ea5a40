// Residual spread of the checked pulses

module mrm_chk_jitter (
    clk,
    rst_n,
    start,
    abort,
    sum_first,
    sum_second,
    recip,
    count_len,
    valid,
    jitter
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer S1_W = MRM_JIT_S1_W;
  localparam integer S2_W = MRM_JIT_S2_W;
  localparam integer SQUARE_W = 2 * S1_W;
  localparam integer MAGNITUDE_W = SQUARE_W - 1;
  localparam integer PRODUCT_W = MAGNITUDE_W + MRM_RECIP_W;
  localparam integer SPREAD_W = 64;
  localparam integer JITTER_SHIFT = 24;
  localparam integer MUL_LAT = 7;
  localparam integer ROUND_SLICES = 4;
  localparam integer SPREAD_SLICES = 3;
  localparam integer AT_PRODUCT = 2 * MUL_LAT;
  localparam integer AT_ROUNDED = AT_PRODUCT + ROUND_SLICES;
  localparam integer AT_QUOTIENT = AT_ROUNDED + 1;
  localparam integer AT_SPREAD = AT_QUOTIENT + SPREAD_SLICES;
  localparam integer AT_DONE = AT_SPREAD + 1;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire abort;
  input wire [S1_W-1:0] sum_first;
  input wire [S2_W-1:0] sum_second;
  input wire [MRM_RECIP_W-1:0] recip;
  input wire [MRM_COUNT_LEN_W-1:0] count_len;
  output reg valid;
  output reg [MRM_JITTER_W-1:0] jitter;

  // The scheduler holds the sums and the reciprocal unit holds RECIP until
  // the next job start, so neither is registered again here.

  // Count the pipeline
  reg [AT_DONE:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= {(AT_DONE + 1) {1'b0}};
    end else if (abort) begin
      step_q <= {(AT_DONE + 1) {1'b0}};
    end else begin
      step_q <= {step_q[AT_DONE-1:0], start};
    end
  end

  // Square S1 and scale by RECIP
  // The square is never negative, and the quotient fits SPREAD_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ SQUARE_W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product;

  mrm_chk_span_mul #(
      .A_W     (S1_W),
      .B_W     (S1_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .LATENCY (MUL_LAT)
  ) square_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (sum_first),
      .b      (sum_first),
      .product(square)
  );

  mrm_chk_span_mul #(
      .A_W     (MAGNITUDE_W),
      .B_W     (MRM_RECIP_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) recip_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (square[MAGNITUDE_W-1:0]),
      .b      (recip),
      .product(product)
  );

  // Round at the shift of 14 + L
  wire [PRODUCT_W-1:0] half;
  wire [PRODUCT_W-1:0] rounded;
  /* verilator lint_off UNUSEDSIGNAL */
  wire round_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign half = {{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (MRM_RECIP_BITS - 1 + {27'd0, count_len});

  mrm_chk_add #(
      .WIDTH (PRODUCT_W),
      .SLICES(ROUND_SLICES)
  ) round_add (
      .clk      (clk),
      .a        (product),
      .b        (half),
      .carry_in (1'b0),
      .sum      (rounded),
      .carry_out(round_carry)
  );

  // Shift out the reciprocal's scale
  reg  [ SPREAD_W-1:0] quotient_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] quotient;
  /* verilator lint_on UNUSEDSIGNAL */

  assign quotient = rounded >> (MRM_RECIP_BITS + {27'd0, count_len});

  always @(posedge clk) begin
    quotient_q <= quotient[SPREAD_W-1:0];
  end

  // Take the mean square off S2
  wire [SPREAD_W-1:0] spread;
  /* verilator lint_off UNUSEDSIGNAL */
  wire spread_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (SPREAD_W),
      .SLICES(SPREAD_SLICES)
  ) spread_add (
      .clk      (clk),
      .a        ({{(SPREAD_W - S2_W) {1'b0}}, sum_second}),
      .b        (~quotient_q),
      .carry_in (1'b1),
      .sum      (spread),
      .carry_out(spread_carry)
  );

  // Clamp and scale
  wire spread_big;

  assign spread_big = spread[SPREAD_W-2:JITTER_SHIFT+MRM_JITTER_W] != {(SPREAD_W - 1 - JITTER_SHIFT - MRM_JITTER_W) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid  <= 1'b0;
      jitter <= {MRM_JITTER_W{1'b0}};
    end else if (abort || start) begin
      valid <= 1'b0;
    end else if (step_q[AT_SPREAD]) begin
      valid <= 1'b1;
      if (spread[SPREAD_W-1]) begin
        jitter <= {MRM_JITTER_W{1'b0}};
      end else if (spread_big) begin
        jitter <= {MRM_JITTER_W{1'b1}};
      end else begin
        jitter <= spread[JITTER_SHIFT+:MRM_JITTER_W];
      end
    end
  end

endmodule
