// Checker pipelined multiplier

module mrm_chk_mul #(
    parameter integer A_W      = 16,
    parameter integer B_W      = 16,
    parameter integer SIGNED_A = 1,
    parameter integer SIGNED_B = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire               out_valid,
    output wire [A_W+B_W-1:0] product
);

  `include "mrm_mul_defs.vh"

  localparam integer PRODUCT_W = A_W + B_W;
  localparam integer ROWS = B_W + 1;
  localparam integer LEVELS = mrm_mul_levels(B_W);
  localparam integer SLICES = mrm_mul_slices(PRODUCT_W);
  localparam integer LATENCY = mrm_mul_latency(A_W, B_W);
  localparam integer BUS_W = ROWS * PRODUCT_W;

  // Find the partial product bits of negative weight
  function negative;
    input integer i;
    input integer j;
    begin
      negative = ((SIGNED_A != 0) && (i == A_W - 1)) != ((SIGNED_B != 0) && (j == B_W - 1));
    end
  endfunction

  // Mark the negative bits of one partial product row
  function [A_W-1:0] negative_bits;
    input integer j;
    integer i;
    begin
      negative_bits = {A_W{1'b0}};
      for (i = 0; i < A_W; i = i + 1) begin
        negative_bits[i] = negative(i, j);
      end
    end
  endfunction

  // Sum the constants of the inverted bits into one row. A bit x of weight
  // -2^k is added as ~x at 2^k with -2^k in this row (Baugh-Wooley).
  function [PRODUCT_W-1:0] correction;
    input integer a_w;
    input integer b_w;
    integer i;
    integer j;
    reg [PRODUCT_W-1:0] one;
    reg [PRODUCT_W-1:0] total;
    begin
      one   = {{(PRODUCT_W - 1) {1'b0}}, 1'b1};
      total = {PRODUCT_W{1'b0}};
      for (j = 0; j < b_w; j = j + 1) begin
        for (i = 0; i < a_w; i = i + 1) begin
          if (negative(i, j)) begin
            total = total - (one << (i + j));
          end
        end
      end
      correction = total;
    end
  endfunction

  localparam [PRODUCT_W-1:0] CORRECTION = correction(A_W, B_W);

  genvar row;
  genvar level;
  genvar group;

  // Register the operands
  reg [A_W-1:0] a_s1;
  reg [B_W-1:0] b_s1;

  always @(posedge clk) begin
    a_s1 <= a;
    b_s1 <= b;
  end

  // Form the partial product rows
  wire [BUS_W-1:0] level_rows[0:LEVELS];

  generate
    for (row = 0; row < B_W; row = row + 1) begin : g_row
      wire [A_W-1:0] bits;

      assign bits = (a_s1 & {A_W{b_s1[row]}}) ^ negative_bits(row);

      if (row == 0) begin : g_first
        assign level_rows[0][0+:PRODUCT_W] = {{B_W{1'b0}}, bits};
      end else begin : g_shifted
        assign level_rows[0][row*PRODUCT_W+:PRODUCT_W] = {{(B_W - row) {1'b0}}, bits, {row{1'b0}}};
      end
    end
  endgenerate

  assign level_rows[0][B_W*PRODUCT_W+:PRODUCT_W] = CORRECTION;

  // Reduce three rows to two per level, registered every few levels
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer IN_ROWS = mrm_mul_rows(ROWS, level);
      localparam integer OUT_ROWS = mrm_mul_rows(ROWS, level + 1);
      localparam integer GROUPS = IN_ROWS / 3;
      localparam integer PASSED = IN_ROWS - 3 * GROUPS;

      wire [OUT_ROWS*PRODUCT_W-1:0] reduced;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [PRODUCT_W-1:0] x;
        wire [PRODUCT_W-1:0] y;
        wire [PRODUCT_W-1:0] z;
        wire [PRODUCT_W-2:0] carry;

        assign x = level_rows[level][(3*group)*PRODUCT_W+:PRODUCT_W];
        assign y = level_rows[level][(3*group+1)*PRODUCT_W+:PRODUCT_W];
        assign z = level_rows[level][(3*group+2)*PRODUCT_W+:PRODUCT_W];
        assign carry = (x[PRODUCT_W-2:0] & y[PRODUCT_W-2:0]) | (x[PRODUCT_W-2:0] & z[PRODUCT_W-2:0])
            | (y[PRODUCT_W-2:0] & z[PRODUCT_W-2:0]);

        assign reduced[(2*group)*PRODUCT_W+:PRODUCT_W] = x ^ y ^ z;
        assign reduced[(2*group+1)*PRODUCT_W+:PRODUCT_W] = {carry, 1'b0};
      end

      if (PASSED > 0) begin : g_pass
        assign reduced[2*GROUPS*PRODUCT_W+:PASSED*PRODUCT_W] =
            level_rows[level][3*GROUPS*PRODUCT_W+:PASSED*PRODUCT_W];
      end

      wire [OUT_ROWS*PRODUCT_W-1:0] stage_out;

      if ((level + 1) % MRM_MUL_LEVELS_PER_STAGE == 0 || level + 1 == LEVELS) begin : g_register
        reg [OUT_ROWS*PRODUCT_W-1:0] reduced_q;

        always @(posedge clk) begin
          reduced_q <= reduced;
        end

        assign stage_out = reduced_q;
      end else begin : g_through
        assign stage_out = reduced;
      end

      assign level_rows[level+1][OUT_ROWS*PRODUCT_W-1:0] = stage_out;
      assign level_rows[level+1][BUS_W-1:OUT_ROWS*PRODUCT_W] = {((ROWS - OUT_ROWS) * PRODUCT_W) {1'b0}};
    end
  endgenerate

  // Add the last two rows in slices
  wire unused_carry;

  mrm_chk_add #(
      .WIDTH (PRODUCT_W),
      .SLICES(SLICES)
  ) final_add (
      .clk      (clk),
      .a        (level_rows[LEVELS][0+:PRODUCT_W]),
      .b        (level_rows[LEVELS][PRODUCT_W+:PRODUCT_W]),
      .carry_in (1'b0),
      .sum      (product),
      .carry_out(unused_carry)
  );

  // Delay the valid by the latency
  reg [LATENCY-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {LATENCY{1'b0}};
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY-1];

endmodule
