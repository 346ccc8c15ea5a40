// Dot product harness of one shape

`timescale 1ns / 1ps

module mrm_chk_dot_harness #(
    parameter int TERMS    = 4,
    parameter int A_W      = 18,
    parameter int B_W      = 16,
    parameter int SIGNED_A = 1,
    parameter int SIGNED_B = 1,
    parameter int SUM_W    = 40,
    parameter int SEED     = 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   checks,
    output int   errors
);

  `include "mrm_mul_defs.vh"

  localparam int Latency = mrm_dot_latency(TERMS, B_W, SUM_W);

  logic [TERMS*A_W-1:0] a;
  logic [TERMS*B_W-1:0] b;
  logic [    SUM_W-1:0] addend;
  logic [    SUM_W-1:0] sum;

  mrm_chk_dot #(
      .TERMS   (TERMS),
      .A_W     (A_W),
      .B_W     (B_W),
      .SIGNED_A(SIGNED_A),
      .SIGNED_B(SIGNED_B),
      .SUM_W   (SUM_W)
  ) dut (
      .clk   (clk),
      .a     (a),
      .b     (b),
      .addend(addend),
      .sum   (sum)
  );

  // Draw an operand, corners a third of the time
  function automatic logic [255:0] operand(int width);
    logic [255:0] value;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    case ($urandom_range(
        0, 14
    ))
      0: value = '0;
      1: value = '1;
      2: value = 256'(1) << (width - 1);
      3: value = (256'(1) << (width - 1)) - 1;
      4: value = 256'(1);
      default: ;
    endcase
    return value;
  endfunction

  // Expected sum by the simulator's own wide arithmetic
  function automatic logic [SUM_W-1:0] expected_sum(logic [TERMS*A_W-1:0] x,
                                                    logic [TERMS*B_W-1:0] y, logic [SUM_W-1:0] z);
    logic signed [255:0] total;
    logic signed [255:0] wide_x;
    logic signed [255:0] wide_y;
    total = 256'(z);
    for (int t = 0; t < TERMS; t++) begin
      wide_x = (SIGNED_A != 0) ? 256'($signed(x[t*A_W+:A_W])) : 256'(x[t*A_W+:A_W]);
      wide_y = (SIGNED_B != 0) ? 256'($signed(y[t*B_W+:B_W])) : 256'(y[t*B_W+:B_W]);
      total += wide_x * wide_y;
    end
    return total[SUM_W-1:0];
  endfunction

  logic [SUM_W-1:0] expected[$];
  logic [255:0] draw;
  int cycle = 0;

  initial begin
    void'($urandom(SEED));
    checks = 0;
    errors = 0;
  end

  // Drive new operands every cycle and check the sum at the latency
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int t = 0; t < TERMS; t++) begin
      draw = operand(A_W);
      a[t*A_W+:A_W] <= draw[A_W-1:0];
      draw = operand(B_W);
      b[t*B_W+:B_W] <= draw[B_W-1:0];
    end
    draw = operand(SUM_W);
    addend <= draw[SUM_W-1:0];
    if (cycle > 0) expected.push_back(expected_sum(a, b, addend));
    if (expected.size() > Latency) begin
      logic [SUM_W-1:0] head;
      head = expected.pop_front();
      checks++;
      if (head !== sum) begin
        errors++;
        if (errors < 10)
          $display(
              "ERROR dot %0dx%0dx%0d: cycle %0d sum %h, expected %h",
              TERMS,
              A_W,
              B_W,
              cycle,
              sum,
              head
          );
      end
    end
  end

endmodule
