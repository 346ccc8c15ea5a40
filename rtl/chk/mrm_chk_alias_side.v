// Alias engine sidelobe removal

module mrm_chk_alias_side #(
    parameter integer TAG_W = 8
) (
    clk,
    rst_n,
    flush,
    recip,
    shift,
    round,
    gain_round,
    in_valid,
    in_tag,
    in_x,
    in_x_own,
    in_inside,
    in_c_window,
    in_p_window,
    in_p_mask,
    out_valid,
    out_tag,
    out_h
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mrm_mul_defs.vh"

  localparam integer LAGS = MRM_CLASS_LAGS;
  localparam integer AMP_W = MRM_SPAN_AMP_W;
  localparam integer CORR_W = MRM_POLSUM_W;
  localparam integer RECIP_W = MRM_RECIP_W;
  localparam integer SHIFT_W = MRM_COUNT_LEN_W;
  localparam integer SQUARE_W = 2 * CORR_W;
  localparam integer ROUND_W = 2 * MRM_RECIP_BITS + 1;

  // Term widths, each holding its value for |C(d)| <= N and any RECIP
  localparam integer SIDE_W = 38;
  localparam integer SIDE_PROD_W = 55;
  localparam integer GAIN_SUM_W = 37;
  localparam integer GAIN_PROD_W = 54;
  localparam integer GAIN_HALF_W = 46;
  localparam integer GAIN_FULL_W = 63;
  localparam integer GAIN_W = 34;
  localparam integer GAIN_X_W = 53;
  localparam integer SUM_W = 27;
  localparam integer GAIN_FRACTION = MRM_RECIP_FRACTION;
  localparam integer FIRST_SHIFT = MRM_RECIP_BITS + 1;
  localparam integer PRE_SHIFT = GAIN_FRACTION - FIRST_SHIFT;
  localparam integer AMP_MAX = (1 << (AMP_W - 1)) - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Job values
  input wire [RECIP_W-1:0] recip;
  input wire [SHIFT_W-1:0] shift;
  input wire [ROUND_W-1:0] round;
  input wire [ROUND_W-1:0] gain_round;

  // One step, a class lag of one channel
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [LAGS*AMP_W-1:0] in_x;
  input wire [AMP_W-1:0] in_x_own;
  input wire in_inside;
  input wire [LAGS*CORR_W-1:0] in_c_window;
  input wire [LAGS*SQUARE_W-1:0] in_p_window;
  input wire [LAGS-1:0] in_p_mask;

  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output reg [AMP_W-1:0] out_h;

  // Stage timing from the step's inputs
  localparam integer SIDE_AT = mrm_dot_latency(LAGS, CORR_W, SIDE_W);
  localparam integer GAIN_SUM_AT = mrm_dot_latency(LAGS, 1, GAIN_SUM_W);
  localparam integer SIDE_DONE = SIDE_AT + mrm_dot_latency(1, RECIP_W, SIDE_PROD_W) + 1;
  localparam integer HALF_DONE = GAIN_SUM_AT + mrm_dot_latency(1, RECIP_W, GAIN_PROD_W) + 1;
  localparam integer GAIN_DONE = HALF_DONE + mrm_dot_latency(1, RECIP_W, GAIN_FULL_W) + 1;
  localparam integer GAIN_X_AT = GAIN_DONE + mrm_dot_latency(1, AMP_W, GAIN_X_W);
  localparam integer ADD_AT = (GAIN_X_AT > SIDE_DONE) ? GAIN_X_AT : SIDE_DONE;
  localparam integer ADD_SLICES = 2;
  localparam integer LATENCY = ADD_AT + ADD_SLICES + 1;

  // Take the sidelobes of the class lags, sum of C(k - m) x(k)
  wire [SIDE_W-1:0] side_sum;

  mrm_chk_dot #(
      .TERMS   (LAGS),
      .A_W     (AMP_W),
      .B_W     (CORR_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SUM_W   (SIDE_W)
  ) side_dot (
      .clk   (clk),
      .a     (in_x),
      .b     (in_c_window),
      .addend({SIDE_W{1'b0}}),
      .sum   (side_sum)
  );

  // Scale it by the reciprocal of N
  wire [SIDE_PROD_W-1:0] side_scaled;
  reg  [      SUM_W-1:0] side_share_q;

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (SIDE_W),
      .B_W     (RECIP_W),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .SUM_W   (SIDE_PROD_W)
  ) side_scale (
      .clk   (clk),
      .a     (side_sum),
      .b     (recip),
      .addend({{(SIDE_PROD_W - ROUND_W) {1'b0}}, round}),
      .sum   (side_scaled)
  );

  // Keep the low bits, which hold the whole value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIDE_PROD_W-1:0] side_shifted = $signed(side_scaled) >>> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    side_share_q <= side_shifted[SUM_W-1:0];
  end

  // Sum C(k - m) C(m - k) over the other class lags inside
  wire [GAIN_SUM_W-1:0] gain_sum;

  mrm_chk_dot #(
      .TERMS   (LAGS),
      .A_W     (SQUARE_W),
      .B_W     (1),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .SUM_W   (GAIN_SUM_W)
  ) gain_sum_dot (
      .clk   (clk),
      .a     (in_p_window),
      .b     (in_p_mask),
      .addend({GAIN_SUM_W{1'b0}}),
      .sum   (gain_sum)
  );

  // Scale the sum, shifted up by 2^24, once by the reciprocal. The shift
  // by 14 + L is at least 15, so (v << 24) >> shift is (v << 9) >> (shift - 15).
  wire [GAIN_PROD_W-1:0] gain_scaled;
  reg  [GAIN_HALF_W-1:0] gain_half_q;

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (GAIN_SUM_W),
      .B_W     (RECIP_W),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .SUM_W   (GAIN_PROD_W)
  ) gain_half_scale (
      .clk   (clk),
      .a     (gain_sum),
      .b     (recip),
      .addend({{(GAIN_PROD_W - ROUND_W) {1'b0}}, gain_round}),
      .sum   (gain_scaled)
  );

  wire [GAIN_PROD_W+PRE_SHIFT-1:0] gain_raised = {gain_scaled, {PRE_SHIFT{1'b0}}};
  // Keep the low bits, which hold the whole value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_PROD_W+PRE_SHIFT-1:0] gain_half_shifted = $signed(
      gain_raised
  ) >>> (shift - FIRST_SHIFT[SHIFT_W-1:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    gain_half_q <= gain_half_shifted[GAIN_HALF_W-1:0];
  end

  // Scale it a second time
  wire [GAIN_FULL_W-1:0] gain_full;
  reg  [     GAIN_W-1:0] gain_q;

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (GAIN_HALF_W),
      .B_W     (RECIP_W),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .SUM_W   (GAIN_FULL_W)
  ) gain_full_scale (
      .clk   (clk),
      .a     (gain_half_q),
      .b     (recip),
      .addend({{(GAIN_FULL_W - ROUND_W) {1'b0}}, round}),
      .sum   (gain_full)
  );

  // Keep the low bits, which hold the whole value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_FULL_W-1:0] gain_shifted = $signed(gain_full) >>> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    gain_q <= gain_shifted[GAIN_W-1:0];
  end

  // Give back the second-order share, (x G + 2^23) >> 24
  wire [AMP_W-1:0] x_at_gain;
  // Keep the low bits, which hold the whole value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_X_W-1:0] gain_x;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_shift #(
      .WIDTH (AMP_W),
      .CYCLES(GAIN_DONE)
  ) x_to_gain (
      .clk     (clk),
      .in_data (in_x_own),
      .out_data(x_at_gain)
  );

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (GAIN_W),
      .B_W     (AMP_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SUM_W   (GAIN_X_W)
  ) gain_x_dot (
      .clk   (clk),
      .a     (gain_q),
      .b     (x_at_gain),
      .addend({{(GAIN_X_W - GAIN_FRACTION) {1'b0}}, 1'b1, {(GAIN_FRACTION - 1) {1'b0}}}),
      .sum   (gain_x)
  );

  // Line up the three terms of xh
  wire [SUM_W-1:0] side_at_add;
  wire [SUM_W-1:0] restore_at_add;
  wire [AMP_W-1:0] x_at_add;

  mrm_chk_shift #(
      .WIDTH (SUM_W),
      .CYCLES(ADD_AT - SIDE_DONE)
  ) side_to_add (
      .clk     (clk),
      .in_data (side_share_q),
      .out_data(side_at_add)
  );

  mrm_chk_shift #(
      .WIDTH (SUM_W),
      .CYCLES(ADD_AT - GAIN_X_AT)
  ) restore_to_add (
      .clk     (clk),
      .in_data (gain_x[GAIN_FRACTION+:SUM_W]),
      .out_data(restore_at_add)
  );

  mrm_chk_shift #(
      .WIDTH (AMP_W),
      .CYCLES(ADD_AT - GAIN_DONE)
  ) x_to_add (
      .clk     (clk),
      .in_data (x_at_gain),
      .out_data(x_at_add)
  );

  // Add x - side + restore as a carry-save row pair, with the +1 of the
  // negation as carry in
  wire [SUM_W-1:0] x_wide = {{(SUM_W - AMP_W) {x_at_add[AMP_W-1]}}, x_at_add};
  wire [SUM_W-1:0] side_negated = ~side_at_add;
  wire [SUM_W-1:0] add_sum = x_wide ^ side_negated ^ restore_at_add;
  wire [SUM_W-1:0] add_carry = {
    (x_wide[SUM_W-2:0] & side_negated[SUM_W-2:0]) | (x_wide[SUM_W-2:0] & restore_at_add[SUM_W-2:0])
        | (side_negated[SUM_W-2:0] & restore_at_add[SUM_W-2:0]),
    1'b0
  };
  wire [SUM_W-1:0] h_sum;
  wire unused_carry;

  mrm_chk_add #(
      .WIDTH (SUM_W),
      .SLICES(ADD_SLICES)
  ) h_add (
      .clk      (clk),
      .a        (add_sum),
      .b        (add_carry),
      .carry_in (1'b1),
      .sum      (h_sum),
      .carry_out(unused_carry)
  );

  // Saturate to 18 bits and zero the lags outside the window
  wire inside_at_sat;
  wire fits = (&h_sum[SUM_W-1:AMP_W-1]) || !(|h_sum[SUM_W-1:AMP_W-1]);

  mrm_chk_shift #(
      .WIDTH (1),
      .CYCLES(ADD_AT + ADD_SLICES)
  ) inside_to_sat (
      .clk     (clk),
      .in_data (in_inside),
      .out_data(inside_at_sat)
  );

  always @(posedge clk) begin
    if (!inside_at_sat) begin
      out_h <= {AMP_W{1'b0}};
    end else if (fits) begin
      out_h <= h_sum[AMP_W-1:0];
    end else if (h_sum[SUM_W-1]) begin
      out_h <= {1'b1, {(AMP_W - 1) {1'b0}}};
    end else begin
      out_h <= AMP_MAX[AMP_W-1:0];
    end
  end

  // Carry the step's valid and tag
  reg [LATENCY-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {LATENCY{1'b0}};
    end else if (flush) begin
      valid_q <= {LATENCY{1'b0}};
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

  mrm_chk_shift #(
      .WIDTH (TAG_W),
      .CYCLES(LATENCY)
  ) tag_line (
      .clk     (clk),
      .in_data (in_tag),
      .out_data(out_tag)
  );

endmodule
