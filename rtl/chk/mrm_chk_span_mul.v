// Span check multiplier

module mrm_chk_span_mul #(
    parameter integer A_W      = 16,
    parameter integer B_W      = 16,
    parameter integer SIGNED_A = 0,
    parameter integer SIGNED_B = 0,
    parameter integer LATENCY  = 6
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] product
);

  localparam integer DIGIT_W = 16;
  localparam integer WIDTH = A_W + B_W;
  localparam integer A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam integer ROWS = A_DIGITS * B_DIGITS;
  localparam integer SLICE_MAX = 24;
  localparam integer SLICES = (WIDTH + SLICE_MAX - 1) / SLICE_MAX;
  localparam integer NATURAL = 2 + SLICES;
  localparam integer PAD = LATENCY - NATURAL;
  localparam integer PP_W = 2 * DIGIT_W + 2;

  genvar j;
  genvar k;
  genvar r;

  // Split operands into signed digits
  wire [(DIGIT_W+1)*A_DIGITS-1:0] a_digits;
  wire [(DIGIT_W+1)*B_DIGITS-1:0] b_digits;

  generate
    for (j = 0; j < A_DIGITS; j = j + 1) begin : g_a_digit
      localparam integer LOW = j * DIGIT_W;
      localparam integer DW = (LOW + DIGIT_W > A_W) ? A_W - LOW : DIGIT_W;
      wire top_sign;

      assign top_sign = (SIGNED_A != 0) && (j == A_DIGITS - 1) && a[A_W-1];
      assign a_digits[j*(DIGIT_W+1)+:DIGIT_W+1] = {{(DIGIT_W + 1 - DW) {top_sign}}, a[LOW+:DW]};
    end
    for (k = 0; k < B_DIGITS; k = k + 1) begin : g_b_digit
      localparam integer LOW = k * DIGIT_W;
      localparam integer DW = (LOW + DIGIT_W > B_W) ? B_W - LOW : DIGIT_W;
      wire top_sign;

      assign top_sign = (SIGNED_B != 0) && (k == B_DIGITS - 1) && b[B_W-1];
      assign b_digits[k*(DIGIT_W+1)+:DIGIT_W+1] = {{(DIGIT_W + 1 - DW) {top_sign}}, b[LOW+:DW]};
    end
  endgenerate

  // Multiply digit pairs
  wire [WIDTH*ROWS-1:0] rows;

  generate
    for (j = 0; j < A_DIGITS; j = j + 1) begin : g_row_a
      for (k = 0; k < B_DIGITS; k = k + 1) begin : g_row_b
        localparam integer SHIFT = (j + k) * DIGIT_W;
        // Bits shifted past the product's width are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        reg signed [PP_W-1:0] pp_q;
        wire [WIDTH-1:0] extended;
        /* verilator lint_on UNUSEDSIGNAL */

        always @(posedge clk) begin
          pp_q <= $signed(a_digits[j*(DIGIT_W+1)+:DIGIT_W+1]) *
              $signed(b_digits[k*(DIGIT_W+1)+:DIGIT_W+1]);
        end

        if (WIDTH > PP_W) begin : g_extend
          assign extended = {{(WIDTH - PP_W) {pp_q[PP_W-1]}}, pp_q};
        end else begin : g_cut
          assign extended = pp_q[WIDTH-1:0];
        end

        if (SHIFT == 0) begin : g_first
          assign rows[(j*B_DIGITS+k)*WIDTH+:WIDTH] = extended;
        end else if (SHIFT < WIDTH) begin : g_shifted
          assign rows[(j*B_DIGITS+k)*WIDTH+:WIDTH] = {extended[WIDTH-SHIFT-1:0], {SHIFT{1'b0}}};
        end else begin : g_beyond
          assign rows[(j*B_DIGITS+k)*WIDTH+:WIDTH] = {WIDTH{1'b0}};
        end
      end
    end
  endgenerate

  // Reduce the rows to two in carry-save form
  reg [WIDTH-1:0] sum_q;
  reg [WIDTH-1:0] carry_q;

  generate
    if (ROWS == 1) begin : g_one_row
      always @(posedge clk) begin
        sum_q   <= rows[WIDTH-1:0];
        carry_q <= {WIDTH{1'b0}};
      end
    end else begin : g_rows
      wire [WIDTH*(ROWS-1)-1:0] save_sum;
      wire [WIDTH*(ROWS-1)-1:0] save_carry;

      assign save_sum[WIDTH-1:0]   = rows[WIDTH-1:0];
      assign save_carry[WIDTH-1:0] = rows[2*WIDTH-1:WIDTH];

      for (r = 2; r < ROWS; r = r + 1) begin : g_level
        wire [WIDTH-1:0] x;
        wire [WIDTH-1:0] y;
        wire [WIDTH-1:0] z;
        wire [WIDTH-2:0] majority;

        assign x = save_sum[(r-2)*WIDTH+:WIDTH];
        assign y = save_carry[(r-2)*WIDTH+:WIDTH];
        assign z = rows[r*WIDTH+:WIDTH];
        assign majority = (x[WIDTH-2:0] & y[WIDTH-2:0]) | (x[WIDTH-2:0] & z[WIDTH-2:0]) |
            (y[WIDTH-2:0] & z[WIDTH-2:0]);
        assign save_sum[(r-1)*WIDTH+:WIDTH] = x ^ y ^ z;
        assign save_carry[(r-1)*WIDTH+:WIDTH] = {majority, 1'b0};
      end

      always @(posedge clk) begin
        sum_q   <= save_sum[(ROWS-2)*WIDTH+:WIDTH];
        carry_q <= save_carry[(ROWS-2)*WIDTH+:WIDTH];
      end
    end
  endgenerate

  // Add the two rows in slices
  wire [WIDTH-1:0] total;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             total_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDTH),
      .SLICES(SLICES)
  ) final_add (
      .clk      (clk),
      .a        (sum_q),
      .b        (carry_q),
      .carry_in (1'b0),
      .sum      (total),
      .carry_out(total_carry)
  );

  // Pad to the stated latency
  generate
    if (PAD <= 0) begin : g_no_pad
      assign product = total;
    end else begin : g_pad
      reg [WIDTH-1:0] pad_q[0:PAD-1];
      integer stage;

      always @(posedge clk) begin
        pad_q[0] <= total;
        for (stage = 1; stage < PAD; stage = stage + 1) begin
          pad_q[stage] <= pad_q[stage-1];
        end
      end

      assign product = pad_q[PAD-1];
    end
  endgenerate

endmodule
