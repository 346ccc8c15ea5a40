// Checker pipelined dot product

module mrm_chk_dot #(
    parameter integer TERMS    = 4,
    parameter integer A_W      = 18,
    parameter integer B_W      = 16,
    parameter integer SIGNED_A = 1,
    parameter integer SIGNED_B = 1,
    parameter integer SUM_W    = 40
) (
    input  wire                 clk,
    input  wire [TERMS*A_W-1:0] a,
    input  wire [TERMS*B_W-1:0] b,
    input  wire [    SUM_W-1:0] addend,
    output wire [    SUM_W-1:0] sum
);

  `include "mrm_mul_defs.vh"

  localparam integer ROWS = TERMS * B_W + 2;
  localparam integer LEVELS = mrm_dot_levels(ROWS);
  localparam integer SLICES = mrm_mul_slices(SUM_W);
  localparam integer CORRECTION_ROW = TERMS * B_W;
  localparam integer ADDEND_ROW = TERMS * B_W + 1;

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

  // Sum the constants of the inverted bits of every term into one row. A bit
  // x of weight -2^k is added as ~x at 2^k with -2^k in this row.
  function [SUM_W-1:0] correction;
    input integer terms;
    input integer a_w;
    input integer b_w;
    integer t;
    integer i;
    integer j;
    reg [SUM_W-1:0] one;
    reg [SUM_W-1:0] total;
    begin
      one   = {{(SUM_W - 1) {1'b0}}, 1'b1};
      total = {SUM_W{1'b0}};
      for (t = 0; t < terms; t = t + 1) begin
        for (j = 0; j < b_w; j = j + 1) begin
          for (i = 0; i < a_w; i = i + 1) begin
            if (negative(i, j)) begin
              total = total - (one << (i + j));
            end
          end
        end
      end
      correction = total;
    end
  endfunction

  localparam [SUM_W-1:0] CORRECTION = correction(TERMS, A_W, B_W);

  genvar term;
  genvar row;
  genvar level;
  genvar group;

  // Register the operands
  reg [TERMS*A_W-1:0] a_s1;
  reg [TERMS*B_W-1:0] b_s1;
  reg [    SUM_W-1:0] addend_s1;

  always @(posedge clk) begin
    a_s1      <= a;
    b_s1      <= b;
    addend_s1 <= addend;
  end

  // Form the partial product rows of every term
  wire [ROWS*SUM_W-1:0] product_rows;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      for (row = 0; row < B_W; row = row + 1) begin : g_row
        localparam integer INDEX = term * B_W + row;
        localparam integer HIGH = SUM_W - A_W - row;

        wire [A_W-1:0] bits;

        assign bits = (a_s1[term*A_W+:A_W] & {A_W{b_s1[term*B_W+row]}}) ^ negative_bits(row);

        if (row == 0) begin : g_first
          assign product_rows[INDEX*SUM_W+:SUM_W] = {{HIGH{1'b0}}, bits};
        end else begin : g_shifted
          assign product_rows[INDEX*SUM_W+:SUM_W] = {{HIGH{1'b0}}, bits, {row{1'b0}}};
        end
      end
    end
  endgenerate

  assign product_rows[CORRECTION_ROW*SUM_W+:SUM_W] = CORRECTION;
  assign product_rows[ADDEND_ROW*SUM_W+:SUM_W] = addend_s1;

  // Reduce three rows to two per level, registered every few levels
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer IN_ROWS = mrm_mul_rows(ROWS, level);
      localparam integer OUT_ROWS = mrm_mul_rows(ROWS, level + 1);
      localparam integer GROUPS = IN_ROWS / 3;
      localparam integer PASSED = IN_ROWS - 3 * GROUPS;

      wire [ IN_ROWS*SUM_W-1:0] rows_in;
      wire [OUT_ROWS*SUM_W-1:0] reduced;
      wire [OUT_ROWS*SUM_W-1:0] stage_out;

      if (level == 0) begin : g_products
        assign rows_in = product_rows;
      end else begin : g_previous
        assign rows_in = g_level[level-1].stage_out;
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [SUM_W-1:0] x;
        wire [SUM_W-1:0] y;
        wire [SUM_W-1:0] z;
        wire [SUM_W-2:0] carry;

        assign x = rows_in[(3*group)*SUM_W+:SUM_W];
        assign y = rows_in[(3*group+1)*SUM_W+:SUM_W];
        assign z = rows_in[(3*group+2)*SUM_W+:SUM_W];
        assign carry = (x[SUM_W-2:0] & y[SUM_W-2:0]) | (x[SUM_W-2:0] & z[SUM_W-2:0])
            | (y[SUM_W-2:0] & z[SUM_W-2:0]);

        assign reduced[(2*group)*SUM_W+:SUM_W] = x ^ y ^ z;
        assign reduced[(2*group+1)*SUM_W+:SUM_W] = {carry, 1'b0};
      end

      if (PASSED > 0) begin : g_pass
        assign reduced[2*GROUPS*SUM_W+:PASSED*SUM_W] = rows_in[3*GROUPS*SUM_W+:PASSED*SUM_W];
      end

      if ((level + 1) % MRM_MUL_LEVELS_PER_STAGE == 0 || level + 1 == LEVELS) begin : g_register
        reg [OUT_ROWS*SUM_W-1:0] reduced_q;

        always @(posedge clk) begin
          reduced_q <= reduced;
        end

        assign stage_out = reduced_q;
      end else begin : g_through
        assign stage_out = reduced;
      end
    end
  endgenerate

  // Add the last two rows in slices
  wire [2*SUM_W-1:0] last_rows;
  wire               unused_carry;

  assign last_rows = g_level[LEVELS-1].stage_out;

  mrm_chk_add #(
      .WIDTH (SUM_W),
      .SLICES(SLICES)
  ) final_add (
      .clk      (clk),
      .a        (last_rows[0+:SUM_W]),
      .b        (last_rows[SUM_W+:SUM_W]),
      .carry_in (1'b0),
      .sum      (sum),
      .carry_out(unused_carry)
  );

endmodule
