// Span check lag datapath

module mrm_chk_span_lag #(
    parameter integer TAG_W = 6
) (
    clk,
    rst_n,
    abort,
    count,
    count_square,
    count_rel,
    jitter,
    gain,
    rel,
    in_valid,
    in_tag,
    in_e,
    in_x_i,
    in_x_q,
    in_y_i,
    in_y_q,
    in_alias,
    in_slope,
    in_wide,
    in_expl,
    in_thr,
    dot_valid,
    dot_tag,
    dot,
    out_valid,
    out_tag,
    out_fail,
    out_margin
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer E_W = MRM_ENERGY_W;
  localparam integer T_W = MRM_CIR_W;
  localparam integer ALIAS_W = MRM_SPAN_ALIAS_W;
  localparam integer SLOPE_W = MRM_SPAN_SLOPE_W;
  localparam integer JITTER_W = MRM_JITTER_W;
  localparam integer COUNT_W = MRM_CHECKED_W;
  localparam integer SQUARE_W = 2 * COUNT_W;
  localparam integer GAIN_W = MRM_D_UEX_GAIN_W;
  localparam integer REL_W = MRM_D_UEX_REL_W + 1;
  localparam integer REL_COUNT_W = COUNT_W + REL_W;
  localparam integer EXPL_VALUE_W = 32;
  localparam integer THR_VALUE_W = 34;
  localparam integer MARGIN_W = 64;

  localparam integer POWER_W = 2 * T_W;
  localparam integer DOT_W = POWER_W + 1;
  localparam integer DIFF_W = E_W + 2;
  localparam integer POSITIVE_W = ALIAS_W - 1;
  localparam integer TIMING_RAW_W = SLOPE_W + JITTER_W;
  localparam integer TIMING_W = TIMING_RAW_W - 10;
  localparam integer GAIN_PRODUCT_W = POSITIVE_W + GAIN_W;
  localparam integer REL_PRODUCT_W = POSITIVE_W + REL_W;
  localparam integer SQUARE_THR_W = SQUARE_W + THR_VALUE_W;
  localparam integer SQUARE_E_W = SQUARE_W + DIFF_W;
  localparam integer COHERENT_W = DOT_W + COUNT_W;
  localparam integer DOT_REL_W = DOT_W + REL_COUNT_W;
  localparam integer WIDE_W = 90;

  // Fixed latencies, in cycles from the input register
  localparam integer MUL_LAT = 7;
  localparam integer DIFF_SLICES = 2;
  localparam integer DOT_SLICES = 3;
  localparam integer WIDE_SLICES = 4;
  localparam integer AT_DIFF = DIFF_SLICES;
  localparam integer AT_PRODUCTS = MUL_LAT;
  localparam integer AT_SQUARE_E = AT_DIFF + MUL_LAT;
  localparam integer AT_DOT = AT_PRODUCTS + DOT_SLICES;
  localparam integer AT_LIMIT_PART = AT_PRODUCTS + WIDE_SLICES;
  localparam integer AT_U_PART = AT_SQUARE_E + 1 + WIDE_SLICES;
  localparam integer AT_COHERENT = AT_DOT + MUL_LAT;
  localparam integer AT_U = AT_COHERENT + WIDE_SLICES;
  localparam integer AT_REL = AT_COHERENT + WIDE_SLICES;
  localparam integer AT_LIMIT = AT_REL + WIDE_SLICES;
  localparam integer AT_MARGIN = AT_LIMIT + WIDE_SLICES;
  localparam integer AT_OUT = AT_MARGIN + 1;

  localparam integer TIMING_LIMIT_BITS = MRM_SPAN_TIMING_W;

  input wire clk;
  input wire rst_n;
  input wire abort;

  // Job values
  input wire [COUNT_W-1:0] count;
  input wire [SQUARE_W-1:0] count_square;
  input wire [REL_COUNT_W-1:0] count_rel;
  input wire [JITTER_W-1:0] jitter;
  input wire [GAIN_W-1:0] gain;
  input wire [REL_W-1:0] rel;

  // One item per cycle
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [E_W-1:0] in_e;
  input wire [T_W-1:0] in_x_i;
  input wire [T_W-1:0] in_x_q;
  input wire [T_W-1:0] in_y_i;
  input wire [T_W-1:0] in_y_q;
  input wire [ALIAS_W-1:0] in_alias;
  input wire [SLOPE_W-1:0] in_slope;
  input wire in_wide;
  input wire [EXPL_VALUE_W-1:0] in_expl;
  input wire [THR_VALUE_W-1:0] in_thr;

  // Re(x conj y), early
  output wire dot_valid;
  output wire [TAG_W-1:0] dot_tag;
  output wire [DOT_W-1:0] dot;

  // Lag results
  output reg out_valid;
  output reg [TAG_W-1:0] out_tag;
  output reg out_fail;
  output reg [MARGIN_W-1:0] out_margin;

  // Register the item
  reg [E_W-1:0] e_s0;
  reg [T_W-1:0] x_i_s0;
  reg [T_W-1:0] x_q_s0;
  reg [T_W-1:0] y_i_s0;
  reg [T_W-1:0] y_q_s0;
  reg [ALIAS_W-1:0] alias_s0;
  reg [SLOPE_W-1:0] slope_s0;
  reg [EXPL_VALUE_W-1:0] expl_s0;
  reg [THR_VALUE_W-1:0] thr_s0;

  always @(posedge clk) begin
    e_s0     <= in_e;
    x_i_s0   <= in_x_i;
    x_q_s0   <= in_x_q;
    y_i_s0   <= in_y_i;
    y_q_s0   <= in_y_q;
    alias_s0 <= in_alias;
    slope_s0 <= in_slope;
    expl_s0  <= in_expl;
    thr_s0   <= in_thr;
  end

  // Track valid, tag and width faults
  reg [AT_OUT-1:0] valid_pipe_q;
  reg [TAG_W-1:0] tag_pipe_q[0:AT_OUT-1];
  reg [AT_OUT-1:0] wide_pipe_q;
  wire timing_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= {AT_OUT{1'b0}};
    end else if (abort) begin
      valid_pipe_q <= {AT_OUT{1'b0}};
    end else begin
      valid_pipe_q <= {valid_pipe_q[AT_OUT-2:0], in_valid};
    end
  end

  always @(posedge clk) begin : shift_tags
    integer stage;

    tag_pipe_q[0]  <= in_tag;
    wide_pipe_q[0] <= in_wide;
    for (stage = 1; stage < AT_OUT; stage = stage + 1) begin
      tag_pipe_q[stage]  <= tag_pipe_q[stage-1];
      wide_pipe_q[stage] <= wide_pipe_q[stage-1] || (stage == AT_PRODUCTS + 1 && timing_over);
    end
  end

  // Clamp ALIAS at zero for the limit
  wire [POSITIVE_W-1:0] alias_positive;

  assign alias_positive = alias_s0[ALIAS_W-1] ? {POSITIVE_W{1'b0}} : alias_s0[POSITIVE_W-1:0];

  // Take EXPL off E
  wire [DIFF_W-1:0] diff;
  /* verilator lint_off UNUSEDSIGNAL */
  wire diff_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (DIFF_W),
      .SLICES(DIFF_SLICES)
  ) diff_add (
      .clk      (clk),
      .a        ({2'b00, e_s0}),
      .b        (~{2'b00, expl_s0}),
      .carry_in (1'b1),
      .sum      (diff),
      .carry_out(diff_carry)
  );

  // Form the first products
  wire [POWER_W-1:0] power_i;
  wire [POWER_W-1:0] power_q;
  // The terms drop their fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TIMING_RAW_W-1:0] timing_raw;
  wire [GAIN_PRODUCT_W-1:0] alias_gain;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REL_PRODUCT_W-1:0] alias_rel;
  wire [SQUARE_THR_W-1:0] square_thr;
  wire [SQUARE_E_W-1:0] square_e;

  mrm_chk_span_mul #(
      .A_W     (T_W),
      .B_W     (T_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .LATENCY (MUL_LAT)
  ) power_i_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (x_i_s0),
      .b      (y_i_s0),
      .product(power_i)
  );

  mrm_chk_span_mul #(
      .A_W     (T_W),
      .B_W     (T_W),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .LATENCY (MUL_LAT)
  ) power_q_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (x_q_s0),
      .b      (y_q_s0),
      .product(power_q)
  );

  mrm_chk_span_mul #(
      .A_W     (SLOPE_W),
      .B_W     (JITTER_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) timing_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (slope_s0),
      .b      (jitter),
      .product(timing_raw)
  );

  mrm_chk_span_mul #(
      .A_W     (POSITIVE_W),
      .B_W     (GAIN_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) gain_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (alias_positive),
      .b      (gain),
      .product(alias_gain)
  );

  mrm_chk_span_mul #(
      .A_W     (POSITIVE_W),
      .B_W     (REL_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) rel_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (alias_positive),
      .b      (rel),
      .product(alias_rel)
  );

  mrm_chk_span_mul #(
      .A_W     (SQUARE_W),
      .B_W     (THR_VALUE_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) threshold_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (count_square),
      .b      (thr_s0),
      .product(square_thr)
  );

  mrm_chk_span_mul #(
      .A_W     (SQUARE_W),
      .B_W     (DIFF_W),
      .SIGNED_A(0),
      .SIGNED_B(1),
      .LATENCY (MUL_LAT)
  ) energy_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (count_square),
      .b      (diff),
      .product(square_e)
  );

  // A timing term past its width fails the lag
  assign timing_over = timing_raw[TIMING_RAW_W-1:TIMING_LIMIT_BITS+9] != {(TIMING_RAW_W - TIMING_LIMIT_BITS - 9) {1'b0}};

  // Sum the coherent power
  /* verilator lint_off UNUSEDSIGNAL */
  wire dot_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (DOT_W),
      .SLICES(DOT_SLICES)
  ) dot_add (
      .clk      (clk),
      .a        ({power_i[POWER_W-1], power_i}),
      .b        ({power_q[POWER_W-1], power_q}),
      .carry_in (1'b0),
      .sum      (dot),
      .carry_out(dot_carry)
  );

  assign dot_valid = valid_pipe_q[AT_DOT];
  assign dot_tag   = tag_pipe_q[AT_DOT];

  // Start the limit with the threshold and gain terms
  wire [WIDE_W-1:0] limit_part;
  /* verilator lint_off UNUSEDSIGNAL */
  wire limit_part_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(WIDE_SLICES)
  ) limit_part_add (
      .clk(clk),
      .a({{(WIDE_W - SQUARE_THR_W - 8) {1'b0}}, square_thr, 8'd0}),
      .b({
        {(WIDE_W - GAIN_PRODUCT_W + MRM_GAIN_FRACTION) {1'b0}},
        alias_gain[GAIN_PRODUCT_W-1:MRM_GAIN_FRACTION]
      }),
      .carry_in(1'b0),
      .sum(limit_part),
      .carry_out(limit_part_carry)
  );

  // Hold ALIAS and timing for U
  reg [      ALIAS_W-1:0] alias_d    [            1:AT_SQUARE_E];
  reg [     TIMING_W-1:0] timing_d   [1:AT_SQUARE_E-AT_PRODUCTS];
  reg [REL_PRODUCT_W-1:0] alias_rel_d[1:AT_COHERENT-AT_PRODUCTS];

  always @(posedge clk) begin : hold_terms
    integer stage;

    alias_d[1]     <= alias_s0;
    timing_d[1]    <= timing_raw[TIMING_RAW_W-1:10];
    alias_rel_d[1] <= alias_rel;
    for (stage = 2; stage <= AT_SQUARE_E; stage = stage + 1) begin
      alias_d[stage] <= alias_d[stage-1];
    end
    for (stage = 2; stage <= AT_SQUARE_E - AT_PRODUCTS; stage = stage + 1) begin
      timing_d[stage] <= timing_d[stage-1];
    end
    for (stage = 2; stage <= AT_COHERENT - AT_PRODUCTS; stage = stage + 1) begin
      alias_rel_d[stage] <= alias_rel_d[stage-1];
    end
  end

  // Start U with the energy, ALIAS and timing terms
  wire [WIDE_W-1:0] u_energy;
  wire [WIDE_W-1:0] u_alias;
  wire [WIDE_W-1:0] u_timing;
  wire [WIDE_W-1:0] u_save_sum;
  wire [WIDE_W-1:0] u_save_carry;
  wire [WIDE_W-1:0] u_part_sum;
  wire [WIDE_W-1:0] u_part_carry;
  reg  [WIDE_W-1:0] u_sum_q;
  reg  [WIDE_W-1:0] u_carry_q;

  assign u_energy = {{(WIDE_W - SQUARE_E_W - 8) {square_e[SQUARE_E_W-1]}}, square_e, 8'd0};
  assign u_alias = ~{{(WIDE_W - ALIAS_W) {alias_d[AT_SQUARE_E][ALIAS_W-1]}}, alias_d[AT_SQUARE_E]};
  assign u_timing = ~{{(WIDE_W - TIMING_W) {1'b0}}, timing_d[AT_SQUARE_E-AT_PRODUCTS]};

  // Both inverted terms need a one added. The adder's carry gives one and the
  // constant one in the second carry-save level gives the other.
  assign u_save_sum = u_energy ^ u_alias ^ u_timing;
  assign u_save_carry = {
    u_energy[WIDE_W-2:0] & u_alias[WIDE_W-2:0] |
    u_energy[WIDE_W-2:0] & u_timing[WIDE_W-2:0] |
    u_alias[WIDE_W-2:0] & u_timing[WIDE_W-2:0],
    1'b0
  };
  assign u_part_sum = {
    u_save_sum[WIDE_W-1:1] ^ u_save_carry[WIDE_W-1:1], !(u_save_sum[0] ^ u_save_carry[0])
  };
  assign u_part_carry = {
    u_save_sum[WIDE_W-2:1] & u_save_carry[WIDE_W-2:1], u_save_sum[0] | u_save_carry[0], 1'b0
  };

  always @(posedge clk) begin
    u_sum_q   <= u_part_sum;
    u_carry_q <= u_part_carry;
  end

  wire [WIDE_W-1:0] u_part;
  /* verilator lint_off UNUSEDSIGNAL */
  wire u_part_carry_out;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(WIDE_SLICES)
  ) u_part_add (
      .clk      (clk),
      .a        (u_sum_q),
      .b        (u_carry_q),
      .carry_in (1'b1),
      .sum      (u_part),
      .carry_out(u_part_carry_out)
  );

  // Scale the coherent power by N and by N REL
  wire [COHERENT_W-1:0] coherent;
  wire [ DOT_REL_W-1:0] dot_rel;

  mrm_chk_span_mul #(
      .A_W     (DOT_W),
      .B_W     (COUNT_W),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) coherent_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (dot),
      .b      (count),
      .product(coherent)
  );

  mrm_chk_span_mul #(
      .A_W     (DOT_W),
      .B_W     (REL_COUNT_W),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) dot_rel_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (dot),
      .b      (count_rel),
      .product(dot_rel)
  );

  // Hold the partial sums
  reg [WIDE_W-1:0] u_part_d    [1:AT_COHERENT-AT_U_PART];
  reg [WIDE_W-1:0] limit_part_d[ 1:AT_REL-AT_LIMIT_PART];

  always @(posedge clk) begin : hold_parts
    integer stage;

    u_part_d[1]     <= u_part;
    limit_part_d[1] <= limit_part;
    for (stage = 2; stage <= AT_COHERENT - AT_U_PART; stage = stage + 1) begin
      u_part_d[stage] <= u_part_d[stage-1];
    end
    for (stage = 2; stage <= AT_REL - AT_LIMIT_PART; stage = stage + 1) begin
      limit_part_d[stage] <= limit_part_d[stage-1];
    end
  end

  // Finish U and the relative sum
  wire [WIDE_W-1:0] u_value;
  wire [WIDE_W-1:0] rel_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire u_carry_out;
  wire rel_carry_out;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(WIDE_SLICES)
  ) u_add (
      .clk      (clk),
      .a        (u_part_d[AT_COHERENT-AT_U_PART]),
      .b        (~{{(WIDE_W - COHERENT_W) {coherent[COHERENT_W-1]}}, coherent}),
      .carry_in (1'b1),
      .sum      (u_value),
      .carry_out(u_carry_out)
  );

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(WIDE_SLICES)
  ) rel_add (
      .clk      (clk),
      .a        ({{(WIDE_W - DOT_REL_W) {dot_rel[DOT_REL_W-1]}}, dot_rel}),
      .b        ({{(WIDE_W - REL_PRODUCT_W) {1'b0}}, alias_rel_d[AT_COHERENT-AT_PRODUCTS]}),
      .carry_in (1'b0),
      .sum      (rel_sum),
      .carry_out(rel_carry_out)
  );

  // Finish the limit
  wire [WIDE_W-1:0] limit_value;
  /* verilator lint_off UNUSEDSIGNAL */
  wire limit_carry_out;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(WIDE_SLICES)
  ) limit_add (
      .clk      (clk),
      .a        (limit_part_d[AT_REL-AT_LIMIT_PART]),
      .b        ({{MRM_REL_FRACTION{rel_sum[WIDE_W-1]}}, rel_sum[WIDE_W-1:MRM_REL_FRACTION]}),
      .carry_in (1'b0),
      .sum      (limit_value),
      .carry_out(limit_carry_out)
  );

  // Hold U for the margin
  reg [WIDE_W-1:0] u_value_d[1:AT_LIMIT-AT_U];

  always @(posedge clk) begin : hold_u
    integer stage;

    u_value_d[1] <= u_value;
    for (stage = 2; stage <= AT_LIMIT - AT_U; stage = stage + 1) begin
      u_value_d[stage] <= u_value_d[stage-1];
    end
  end

  // U and the limit need no width test. From the widths of their terms
  // |U| < 2^81 and 0 <= LIMIT < 2^82, so both always fit their 84 bits, and
  // the bound checker asserts it.
  wire [WIDE_W-1:0] u_final;

  assign u_final = u_value_d[AT_LIMIT-AT_U];

  // Take the margin
  wire [WIDE_W-1:0] margin;
  /* verilator lint_off UNUSEDSIGNAL */
  wire margin_carry_out;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(WIDE_SLICES)
  ) margin_add (
      .clk      (clk),
      .a        (u_final),
      .b        (~limit_value),
      .carry_in (1'b1),
      .sum      (margin),
      .carry_out(margin_carry_out)
  );

  // Decide the lag and saturate its margin
  wire margin_positive;
  wire margin_fits;

  assign margin_positive = !margin[WIDE_W-1] && (margin != {WIDE_W{1'b0}});
  assign margin_fits = (margin[WIDE_W-1:MARGIN_W-1] == {(WIDE_W - MARGIN_W + 1) {1'b0}}) ||
      (margin[WIDE_W-1:MARGIN_W-1] == {(WIDE_W - MARGIN_W + 1) {1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (abort) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_pipe_q[AT_MARGIN];
    end
  end

  always @(posedge clk) begin
    out_tag  <= tag_pipe_q[AT_MARGIN];
    out_fail <= wide_pipe_q[AT_MARGIN] || margin_positive;
    if (margin_fits) begin
      out_margin <= margin[MARGIN_W-1:0];
    end else begin
      out_margin <= {margin[WIDE_W-1], {(MARGIN_W - 1) {!margin[WIDE_W-1]}}};
    end
  end

endmodule
