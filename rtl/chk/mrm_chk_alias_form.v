// Alias engine quadratic form

module mrm_chk_alias_form (
    clk,
    rst_n,
    flush,
    recip,
    shift,
    round,
    count,
    in_valid,
    in_first,
    in_last,
    in_centre,
    in_row,
    in_h,
    in_h_own,
    in_tail,
    in_centre_pair,
    out_valid,
    out_alias,
    out_centre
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
  localparam integer ROUND_W = 2 * MRM_RECIP_BITS + 1;
  localparam integer COUNT_W = MRM_CHECKED_W;
  localparam integer TAIL_W = MRM_SPAN_TAIL_W;

  // Term widths, each holding its value for |R|, |C(d)| <= N and any RECIP
  localparam integer ROW_SUM_W = 38;
  localparam integer PAIR_W = 56;
  localparam integer SCALED_W = 55;
  localparam integer SHARE_AMP_W = 25;
  localparam integer SHARE_W = 63;
  localparam integer ALIAS_W = 62;
  localparam integer CENTRE_W = 37;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Job values
  input wire [RECIP_W-1:0] recip;
  input wire [SHIFT_W-1:0] shift;
  input wire [ROUND_W-1:0] round;
  input wire [COUNT_W-1:0] count;

  // One step, a row of the form for one channel
  input wire in_valid;
  input wire in_first;
  input wire in_last;
  input wire in_centre;
  input wire [LAGS*CORR_W-1:0] in_row;
  input wire [LAGS*AMP_W-1:0] in_h;
  input wire [AMP_W-1:0] in_h_own;

  // Lag values, with the last step
  input wire [TAIL_W-1:0] in_tail;
  input wire [2*AMP_W-1:0] in_centre_pair;

  output wire out_valid;
  output wire [ALIAS_W-1:0] out_alias;
  output wire [CENTRE_W-1:0] out_centre;

  // Stage timing from the step's inputs
  localparam integer ROW_AT = mrm_dot_latency(LAGS, CORR_W, ROW_SUM_W);
  localparam integer PAIR_AT = ROW_AT + mrm_dot_latency(1, AMP_W, PAIR_W);
  localparam integer SCALED_DONE = ROW_AT + mrm_dot_latency(1, RECIP_W, SCALED_W) + 1;
  localparam integer SHARE_AT = SCALED_DONE + mrm_dot_latency(1, SHARE_AMP_W, SHARE_W);
  localparam integer TERM_AT = (SHARE_AT > PAIR_AT) ? SHARE_AT : PAIR_AT;
  localparam integer TAIL_AT = mrm_dot_latency(1, COUNT_W, ALIAS_W);
  localparam integer CENTRE_AT = mrm_dot_latency(2, AMP_W, CENTRE_W);
  localparam integer FINAL_AT = TERM_AT + 1;
  localparam integer FINAL_SLICES = mrm_mul_slices(ALIAS_W);
  localparam integer LATENCY = FINAL_AT + FINAL_SLICES;

  // Sum the row against the amplitudes, R[j, k] h(k), or C(k) h(k) at the centre
  wire [ROW_SUM_W-1:0] row_sum;

  mrm_chk_dot #(
      .TERMS   (LAGS),
      .A_W     (AMP_W),
      .B_W     (CORR_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SUM_W   (ROW_SUM_W)
  ) row_dot (
      .clk   (clk),
      .a     (in_h),
      .b     (in_row),
      .addend({ROW_SUM_W{1'b0}}),
      .sum   (row_sum)
  );

  // Weigh the row sum by h(j)
  wire [ AMP_W-1:0] h_at_row;
  wire [PAIR_W-1:0] pair_term;

  mrm_chk_shift #(
      .WIDTH (AMP_W),
      .CYCLES(ROW_AT)
  ) h_to_row (
      .clk     (clk),
      .in_data (in_h_own),
      .out_data(h_at_row)
  );

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (ROW_SUM_W),
      .B_W     (AMP_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SUM_W   (PAIR_W)
  ) pair_dot (
      .clk   (clk),
      .a     (row_sum),
      .b     (h_at_row),
      .addend({PAIR_W{1'b0}}),
      .sum   (pair_term)
  );

  // Scale the sidelobe sum S by the reciprocal of N
  wire [SCALED_W-1:0] share_scaled;
  reg [SHARE_AMP_W-1:0] share_amp_q;

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (ROW_SUM_W),
      .B_W     (RECIP_W),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .SUM_W   (SCALED_W)
  ) share_scale (
      .clk   (clk),
      .a     (row_sum),
      .b     (recip),
      .addend({{(SCALED_W - ROUND_W) {1'b0}}, round}),
      .sum   (share_scaled)
  );

  // Keep the low bits, which hold the whole value
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] share_shifted = $signed(share_scaled) >>> shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    share_amp_q <= share_shifted[SHARE_AMP_W-1:0];
  end

  // Form (S / N) S
  wire [ROW_SUM_W-1:0] sum_at_share;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SHARE_W-1:0] share;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_shift #(
      .WIDTH (ROW_SUM_W),
      .CYCLES(SCALED_DONE - ROW_AT)
  ) sum_to_share (
      .clk     (clk),
      .in_data (row_sum),
      .out_data(sum_at_share)
  );

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (ROW_SUM_W),
      .B_W     (SHARE_AMP_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SUM_W   (SHARE_W)
  ) share_dot (
      .clk   (clk),
      .a     (sum_at_share),
      .b     (share_amp_q),
      .addend({SHARE_W{1'b0}}),
      .sum   (share)
  );

  // Line up the step flags, the pair term and the share
  wire [ PAIR_W-1:0] pair_at_term;
  wire [ALIAS_W-1:0] share_at_term;
  wire               first_at_term;
  wire               last_at_term;
  wire               centre_at_term;

  mrm_chk_shift #(
      .WIDTH (PAIR_W),
      .CYCLES(TERM_AT - PAIR_AT)
  ) pair_to_term (
      .clk     (clk),
      .in_data (pair_term),
      .out_data(pair_at_term)
  );

  mrm_chk_shift #(
      .WIDTH (ALIAS_W),
      .CYCLES(TERM_AT - SHARE_AT)
  ) share_to_term (
      .clk     (clk),
      .in_data (share[ALIAS_W-1:0]),
      .out_data(share_at_term)
  );

  mrm_chk_shift #(
      .WIDTH (3),
      .CYCLES(TERM_AT)
  ) flags_to_term (
      .clk     (clk),
      .in_data ({in_first, in_last, in_centre}),
      .out_data({first_at_term, last_at_term, centre_at_term})
  );

  reg [TERM_AT-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {TERM_AT{1'b0}};
    end else if (flush) begin
      valid_q <= {TERM_AT{1'b0}};
    end else begin
      valid_q <= {valid_q[TERM_AT-2:0], in_valid};
    end
  end

  // Accumulate the terms of one lag in carry-save form. The centre step
  // adds -share as ~share with the +1 in the free low bit of the carry row.
  wire term_valid = valid_q[TERM_AT-1];
  wire [ALIAS_W-1:0] term = centre_at_term ? ~share_at_term :
      {{(ALIAS_W - PAIR_W) {pair_at_term[PAIR_W-1]}}, pair_at_term};
  reg [ALIAS_W-1:0] acc_sum_q;
  reg [ALIAS_W-1:0] acc_carry_q;
  wire [ALIAS_W-1:0] acc_sum_in = first_at_term ? {ALIAS_W{1'b0}} : acc_sum_q;
  wire [ALIAS_W-1:0] acc_carry_in = first_at_term ? {ALIAS_W{1'b0}} : acc_carry_q;
  wire [ALIAS_W-1:0] acc_sum = acc_sum_in ^ acc_carry_in ^ term;
  wire [ALIAS_W-1:0] acc_carry = {
    (acc_sum_in[ALIAS_W-2:0] & acc_carry_in[ALIAS_W-2:0])
        | (acc_sum_in[ALIAS_W-2:0] & term[ALIAS_W-2:0])
        | (acc_carry_in[ALIAS_W-2:0] & term[ALIAS_W-2:0]),
    centre_at_term
  };

  always @(posedge clk) begin
    if (term_valid) begin
      acc_sum_q   <= acc_sum;
      acc_carry_q <= acc_carry;
    end
  end

  // Take N * TAIL and the centre energy with the last step
  wire [ ALIAS_W-1:0] tail_term;
  wire [ ALIAS_W-1:0] tail_at_final;
  wire [CENTRE_W-1:0] centre_energy;

  mrm_chk_dot #(
      .TERMS   (1),
      .A_W     (TAIL_W),
      .B_W     (COUNT_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .SUM_W   (ALIAS_W)
  ) tail_dot (
      .clk   (clk),
      .a     (in_tail),
      .b     (count),
      .addend({ALIAS_W{1'b0}}),
      .sum   (tail_term)
  );

  mrm_chk_shift #(
      .WIDTH (ALIAS_W),
      .CYCLES(FINAL_AT - TAIL_AT)
  ) tail_to_final (
      .clk     (clk),
      .in_data (tail_term),
      .out_data(tail_at_final)
  );

  mrm_chk_dot #(
      .TERMS   (2),
      .A_W     (AMP_W),
      .B_W     (AMP_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SUM_W   (CENTRE_W)
  ) centre_dot (
      .clk   (clk),
      .a     (in_centre_pair),
      .b     (in_centre_pair),
      .addend({CENTRE_W{1'b0}}),
      .sum   (centre_energy)
  );

  mrm_chk_shift #(
      .WIDTH (CENTRE_W),
      .CYCLES(LATENCY - CENTRE_AT)
  ) centre_to_out (
      .clk     (clk),
      .in_data (centre_energy),
      .out_data(out_centre)
  );

  // Close the lag with N * TAIL and one sliced add
  reg               final_valid_q;
  reg [ALIAS_W-1:0] final_sum_q;
  reg [ALIAS_W-1:0] final_carry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= 1'b0;
    end else if (flush) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= term_valid && last_at_term;
    end
  end

  always @(posedge clk) begin
    if (term_valid && last_at_term) begin
      final_sum_q   <= acc_sum;
      final_carry_q <= acc_carry;
    end
  end

  wire [ALIAS_W-1:0] close_sum = final_sum_q ^ final_carry_q ^ tail_at_final;
  wire [ALIAS_W-1:0] close_carry = {
    (final_sum_q[ALIAS_W-2:0] & final_carry_q[ALIAS_W-2:0])
        | (final_sum_q[ALIAS_W-2:0] & tail_at_final[ALIAS_W-2:0])
        | (final_carry_q[ALIAS_W-2:0] & tail_at_final[ALIAS_W-2:0]),
    1'b0
  };
  wire unused_carry;

  mrm_chk_add #(
      .WIDTH (ALIAS_W),
      .SLICES(FINAL_SLICES)
  ) final_add (
      .clk      (clk),
      .a        (close_sum),
      .b        (close_carry),
      .carry_in (1'b0),
      .sum      (out_alias),
      .carry_out(unused_carry)
  );

  reg [FINAL_SLICES-1:0] out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= {FINAL_SLICES{1'b0}};
    end else if (flush) begin
      out_valid_q <= {FINAL_SLICES{1'b0}};
    end else begin
      out_valid_q <= {out_valid_q[FINAL_SLICES-2:0], final_valid_q};
    end
  end

  assign out_valid = out_valid_q[FINAL_SLICES-1];

endmodule
