// Checker block statistics

module mrm_chk_blocks #(
    parameter integer LANES   = 16,
    parameter integer BLOCK_W = 20,
    parameter integer TOL_W   = 2,
    parameter integer LANE_W  = $clog2(LANES),
    parameter integer CS_W    = BLOCK_W - 4,
    parameter integer POWER_W = 2 * CS_W,
    parameter integer LIMIT_W = POWER_W + 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    input  wire [LANES*2*BLOCK_W-1:0] in_data,
    input  wire [         LANE_W-1:0] lane,
    input  wire [           CS_W-1:0] ts_i,
    input  wire [           CS_W-1:0] ts_q,
    input  wire [          TOL_W-1:0] pha_tol,
    input  wire [        LIMIT_W-1:0] limit_high,
    input  wire [        LIMIT_W-1:0] limit_low,
    output wire                       out_valid,
    output wire                       out_agree,
    output wire [        POWER_W-1:0] out_power,
    output wire                       out_high,
    output wire                       out_low
);

  localparam integer SCALE_SHIFT = BLOCK_W - CS_W;
  localparam integer PRODUCT_W = 2 * CS_W;
  localparam integer DOT_W = PRODUCT_W + 2;
  localparam integer TEST_W = DOT_W + 1;

  // Select and scale the lane
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*BLOCK_W-1:0] lane_word;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                  valid_s1;
  reg  [     CS_W-1:0] cs_i_s1;
  reg  [     CS_W-1:0] cs_q_s1;

  assign lane_word = in_data[lane*2*BLOCK_W+:2*BLOCK_W];

  always @(posedge clk) begin
    cs_i_s1 <= lane_word[BLOCK_W-1:SCALE_SHIFT];
    cs_q_s1 <= lane_word[2*BLOCK_W-1:BLOCK_W+SCALE_SHIFT];
  end

  // Form the products
  reg                 valid_s2;
  reg [PRODUCT_W-1:0] ii_s2;
  reg [PRODUCT_W-1:0] qq_s2;
  reg [PRODUCT_W-1:0] qi_s2;
  reg [PRODUCT_W-1:0] iq_s2;
  reg [PRODUCT_W-1:0] square_i_s2;
  reg [PRODUCT_W-1:0] square_q_s2;

  always @(posedge clk) begin
    ii_s2       <= $signed(cs_i_s1) * $signed(ts_i);
    qq_s2       <= $signed(cs_q_s1) * $signed(ts_q);
    qi_s2       <= $signed(cs_q_s1) * $signed(ts_i);
    iq_s2       <= $signed(cs_i_s1) * $signed(ts_q);
    square_i_s2 <= $signed(cs_i_s1) * $signed(cs_i_s1);
    square_q_s2 <= $signed(cs_q_s1) * $signed(cs_q_s1);
  end

  // Sum products over two stages
  wire [  DOT_W-1:0] z_real_s4;
  wire [  DOT_W-1:0] z_imag_s4;
  wire [POWER_W-1:0] power_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               z_real_carry;
  wire               z_imag_carry;
  wire               power_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (DOT_W),
      .SLICES(2)
  ) z_real_add (
      .clk      (clk),
      .a        ({{2{ii_s2[PRODUCT_W-1]}}, ii_s2}),
      .b        ({{2{qq_s2[PRODUCT_W-1]}}, qq_s2}),
      .carry_in (1'b0),
      .sum      (z_real_s4),
      .carry_out(z_real_carry)
  );

  mrm_chk_add #(
      .WIDTH (DOT_W),
      .SLICES(2)
  ) z_imag_add (
      .clk      (clk),
      .a        ({{2{qi_s2[PRODUCT_W-1]}}, qi_s2}),
      .b        (~{{2{iq_s2[PRODUCT_W-1]}}, iq_s2}),
      .carry_in (1'b1),
      .sum      (z_imag_s4),
      .carry_out(z_imag_carry)
  );

  // Add the squares
  mrm_chk_add #(
      .WIDTH (POWER_W),
      .SLICES(2)
  ) power_add (
      .clk      (clk),
      .a        (square_i_s2),
      .b        (square_q_s2),
      .carry_in (1'b0),
      .sum      (power_s4),
      .carry_out(power_carry)
  );

  // Scale the tolerance bound
  reg               valid_s3;
  reg               valid_s4;
  reg               valid_s5;
  reg               positive_s5;
  reg [ TEST_W-1:0] bound_s5;
  reg [ TEST_W-1:0] z_imag_s5;
  reg [POWER_W-1:0] power_s5;

  always @(posedge clk) begin
    positive_s5 <= !z_real_s4[DOT_W-1] && (z_real_s4 != {DOT_W{1'b0}});
    bound_s5    <= {1'b0, z_real_s4 >> pha_tol};
    z_imag_s5   <= {z_imag_s4[DOT_W-1], z_imag_s4};
    power_s5    <= power_s4;
  end

  // Test tolerance and energy bounds
  wire [ TEST_W-1:0] above_sum;
  wire [ TEST_W-1:0] below_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire               above_carry;
  wire               below_carry;
  wire [LIMIT_W-1:0] high_sum;
  wire [LIMIT_W-1:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               high_fits;
  wire               low_fits;
  wire [LIMIT_W-1:0] power_x16;

  assign power_x16 = {{(LIMIT_W - POWER_W - 4) {1'b0}}, power_s5, 4'b0000};

  mrm_chk_add #(
      .WIDTH (TEST_W),
      .SLICES(2)
  ) above_add (
      .clk      (clk),
      .a        (bound_s5),
      .b        (~z_imag_s5),
      .carry_in (1'b1),
      .sum      (above_sum),
      .carry_out(above_carry)
  );

  mrm_chk_add #(
      .WIDTH (TEST_W),
      .SLICES(2)
  ) below_add (
      .clk      (clk),
      .a        (bound_s5),
      .b        (z_imag_s5),
      .carry_in (1'b0),
      .sum      (below_sum),
      .carry_out(below_carry)
  );

  mrm_chk_add #(
      .WIDTH (LIMIT_W),
      .SLICES(2)
  ) high_add (
      .clk      (clk),
      .a        (limit_high),
      .b        (~power_x16),
      .carry_in (1'b1),
      .sum      (high_sum),
      .carry_out(high_fits)
  );

  mrm_chk_add #(
      .WIDTH (LIMIT_W),
      .SLICES(2)
  ) low_add (
      .clk      (clk),
      .a        (power_x16),
      .b        (~limit_low),
      .carry_in (1'b1),
      .sum      (low_sum),
      .carry_out(low_fits)
  );

  reg               valid_s6;
  reg               valid_s7;
  reg               positive_s6;
  reg               positive_s7;
  reg [POWER_W-1:0] power_s6;
  reg [POWER_W-1:0] power_s7;

  always @(posedge clk) begin
    positive_s6 <= positive_s5;
    positive_s7 <= positive_s6;
    power_s6    <= power_s5;
    power_s7    <= power_s6;
  end

  // Track valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  assign out_valid = valid_s7;
  assign out_agree = positive_s7 && !above_sum[TEST_W-1] && !below_sum[TEST_W-1];
  assign out_power = power_s7;
  assign out_high  = !high_fits;
  assign out_low   = !low_fits;

endmodule
