// Distributed-arithmetic filter lane

module mrm_mf_lane (
    clk,
    window,
    table_words,
    table_tap_sum,
    shift,
    mf_out
);

  `include "mrm_defs.vh"

  localparam integer PLANES = MRM_ROT_W;
  localparam integer GROUP_TAPS = MRM_MF_GROUP_TAPS;
  localparam integer GROUPS = MRM_TAPS / GROUP_TAPS;
  localparam integer ADDR_W = GROUP_TAPS - 1;
  localparam integer WORDS = 1 << ADDR_W;
  localparam integer WORD_W = MRM_MF_WORD_W;
  localparam integer INTEGER_W = 32;
  localparam integer LOOKUP_W = WORD_W + 1;
  localparam integer PAIR_W = LOOKUP_W + 1;
  localparam integer PLANE_W = PAIR_W + 1;
  localparam integer UNIT_W = PLANE_W + 2;
  localparam integer UNITS = PLANES / 2;
  localparam integer SUM_W = MRM_MF_ACC_W + 2;
  localparam integer TAP_SUM_W = MRM_MF_TAP_SUM_W;
  localparam integer TOP_UNIT_SHIFT = 2 * (UNITS - 1);
  localparam integer WINDOW_W = MRM_TAPS * MRM_ROT_W;
  localparam integer TABLE_W = GROUPS * WORDS * WORD_W;

  localparam signed [SUM_W-1:0] OUT_MAX = MRM_MF_MAX[SUM_W-1:0];
  localparam signed [SUM_W-1:0] OUT_MIN = -OUT_MAX;

  input wire clk;
  input wire [WINDOW_W-1:0] window;
  input wire [TABLE_W-1:0] table_words;
  input wire [TAP_SUM_W-1:0] table_tap_sum;
  input wire [MRM_D_MF_SHIFT_W-1:0] shift;
  output reg [MRM_MF_W-1:0] mf_out;

  wire [LOOKUP_W-1:0] lookups_s1[0:PLANES*GROUPS-1];
  wire [ PLANE_W-1:0] planes_s3 [       0:PLANES-1];
  wire [  UNIT_W-1:0] units_s4  [        0:UNITS-1];

  // Every bit plane addresses its own copy of the group tables, so a whole
  // inner product is formed every cycle. The offset-binary tables and the Q(0)
  // term follow S. A. White, "Applications of Distributed Arithmetic to Digital
  // Signal Processing: A Tutorial Review", section "Technical Overview of
  // Distributed Arithmetic". The copy per bit plane is the partition of its
  // section "Increasing the Speed of DA Multiplication".
  genvar plane;
  genvar group;
  genvar position;
  generate
    for (plane = 0; plane < PLANES; plane = plane + 1) begin : g_plane
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire                sign_bit;
        wire [  ADDR_W-1:0] address;
        wire [  WORD_W-1:0] word;
        reg  [LOOKUP_W-1:0] lookup_s1;

        // Address the halved table
        assign sign_bit = window[(group*GROUP_TAPS)*MRM_ROT_W+plane];
        for (position = 1; position < GROUP_TAPS; position = position + 1) begin : g_address
          assign address[position-1] =
              window[(group*GROUP_TAPS+position)*MRM_ROT_W+plane] ^ !sign_bit;
        end
        assign word = table_words[(group*WORDS+{{(INTEGER_W-ADDR_W) {1'b0}}, address})*WORD_W+:WORD_W];

        always @(posedge clk) begin
          if (sign_bit) begin
            lookup_s1 <= {word[WORD_W-1], word};
          end else begin
            lookup_s1 <= -{word[WORD_W-1], word};
          end
        end

        assign lookups_s1[plane*GROUPS+group] = lookup_s1;
      end

      // Sum a plane's groups
      reg [ PAIR_W-1:0] pair_low_s2;
      reg [ PAIR_W-1:0] pair_high_s2;
      reg [PLANE_W-1:0] plane_s3;

      always @(posedge clk) begin
        pair_low_s2 <= {lookups_s1[plane*GROUPS][LOOKUP_W-1], lookups_s1[plane*GROUPS]} +
            {lookups_s1[plane*GROUPS+1][LOOKUP_W-1], lookups_s1[plane*GROUPS+1]};
        pair_high_s2 <= {lookups_s1[plane*GROUPS+2][LOOKUP_W-1], lookups_s1[plane*GROUPS+2]} +
            {lookups_s1[plane*GROUPS+3][LOOKUP_W-1], lookups_s1[plane*GROUPS+3]};
        plane_s3 <= {pair_low_s2[PAIR_W-1], pair_low_s2} + {pair_high_s2[PAIR_W-1], pair_high_s2};
      end

      assign planes_s3[plane] = plane_s3;
    end

    // Weight plane pairs
    for (plane = 0; plane < UNITS; plane = plane + 1) begin : g_unit
      wire [UNIT_W-1:0] low_term;
      wire [UNIT_W-1:0] high_term;
      reg  [UNIT_W-1:0] unit_s4;

      assign low_term  = {{2{planes_s3[2*plane][PLANE_W-1]}}, planes_s3[2*plane]};
      assign high_term = {planes_s3[2*plane+1][PLANE_W-1], planes_s3[2*plane+1], 1'b0};

      always @(posedge clk) begin
        if (plane == UNITS - 1) begin
          unit_s4 <= low_term - high_term;
        end else begin
          unit_s4 <= low_term + high_term;
        end
      end

      assign units_s4[plane] = unit_s4;
    end
  endgenerate

  // Combine units and Q(0) term
  reg  [SUM_W-1:0] low_s5;
  reg  [SUM_W-1:0] middle_s5;
  reg  [SUM_W-1:0] high_s5;
  reg  [SUM_W-1:0] main_s6;
  reg  [SUM_W-1:0] sign_s6;
  reg  [SUM_W-1:0] acc_s7;
  reg  [SUM_W-1:0] round_s8;
  reg  [SUM_W-1:0] shifted_s9;
  wire [SUM_W-1:0] top_unit;
  wire [SUM_W-1:0] tap_sum;
  wire [SUM_W-1:0] twice_sum;
  wire [SUM_W-1:0] round_half;

  function [SUM_W-1:0] widen;
    input [UNIT_W-1:0] value;
    begin
      widen = {{(SUM_W - UNIT_W) {value[UNIT_W-1]}}, value};
    end
  endfunction

  assign top_unit = widen(units_s4[UNITS-1]) << TOP_UNIT_SHIFT;
  assign tap_sum  = {{(SUM_W - TAP_SUM_W) {table_tap_sum[TAP_SUM_W-1]}}, table_tap_sum};

  always @(posedge clk) begin
    low_s5    <= widen(units_s4[0]) + (widen(units_s4[1]) << 2);
    middle_s5 <= widen(units_s4[2]) + (widen(units_s4[3]) << 2);
    high_s5   <= top_unit - tap_sum;
  end

  always @(posedge clk) begin
    main_s6 <= low_s5 + (middle_s5 << 4);
    sign_s6 <= high_s5;
  end

  // Halve the offset-binary sum
  assign twice_sum = main_s6 + sign_s6;

  always @(posedge clk) begin
    acc_s7 <= {twice_sum[SUM_W-1], twice_sum[SUM_W-1:1]};
  end

  // Round, shift and clamp
  assign round_half = (shift == 4'd0) ? {SUM_W{1'b0}} :
      ({{(SUM_W - 1) {1'b0}}, 1'b1} << (shift - 1'b1));

  always @(posedge clk) begin
    round_s8   <= acc_s7 + round_half;
    shifted_s9 <= $signed(round_s8) >>> shift;
    if ($signed(shifted_s9) > OUT_MAX) begin
      mf_out <= OUT_MAX[MRM_MF_W-1:0];
    end else if ($signed(shifted_s9) < OUT_MIN) begin
      mf_out <= OUT_MIN[MRM_MF_W-1:0];
    end else begin
      mf_out <= shifted_s9[MRM_MF_W-1:0];
    end
  end

endmodule
