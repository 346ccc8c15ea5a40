// Pipelined multiplier testbench

`timescale 1ns / 1ps

module mrm_chk_mul_tb;

  localparam int Cycles = 40000;
  localparam int Harnesses = 11;

  logic clk;
  logic rst_n;
  int   checks[Harnesses];
  int   errors[Harnesses];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  mrm_chk_mul_harness #(
      .A_W(16),
      .B_W(16),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SEED(1)
  ) mul_16x16 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[0]),
      .errors(errors[0])
  );
  mrm_chk_mul_harness #(
      .A_W(37),
      .B_W(16),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SEED(2)
  ) mul_37x16 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[1]),
      .errors(errors[1])
  );
  mrm_chk_mul_harness #(
      .A_W(72),
      .B_W(16),
      .SIGNED_A(1),
      .SIGNED_B(0),
      .SEED(3)
  ) mul_72x16 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[2]),
      .errors(errors[2])
  );
  mrm_chk_mul_harness #(
      .A_W(18),
      .B_W(18),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .VALID_PCT(100),
      .SEED(4)
  ) mul_18x18 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[3]),
      .errors(errors[3])
  );
  mrm_chk_mul_harness #(
      .A_W(33),
      .B_W(17),
      .SIGNED_A(0),
      .SIGNED_B(1),
      .SEED(5)
  ) mul_33x17 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[4]),
      .errors(errors[4])
  );
  mrm_chk_mul_harness #(
      .A_W(19),
      .B_W(20),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .VALID_PCT(30),
      .SEED(6)
  ) mul_19x20 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[5]),
      .errors(errors[5])
  );
  mrm_chk_mul_harness #(
      .A_W(5),
      .B_W(2),
      .SIGNED_A(1),
      .SIGNED_B(1),
      .SEED(7)
  ) mul_5x2 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[6]),
      .errors(errors[6])
  );

  mrm_chk_dot_harness #(
      .TERMS(17),
      .A_W  (18),
      .B_W  (16),
      .SUM_W(38),
      .SEED (8)
  ) dot_17x18x16 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[7]),
      .errors(errors[7])
  );
  mrm_chk_dot_harness #(
      .TERMS(17),
      .A_W(32),
      .B_W(1),
      .SIGNED_B(0),
      .SUM_W(37),
      .SEED(9)
  ) dot_17x32x1 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[8]),
      .errors(errors[8])
  );
  mrm_chk_dot_harness #(
      .TERMS(1),
      .A_W(46),
      .B_W(16),
      .SIGNED_B(0),
      .SUM_W(63),
      .SEED(10)
  ) dot_1x46x16 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[9]),
      .errors(errors[9])
  );
  mrm_chk_dot_harness #(
      .TERMS(2),
      .A_W(13),
      .B_W(7),
      .SIGNED_A(0),
      .SIGNED_B(1),
      .SUM_W(20),
      .SEED(11)
  ) dot_2x13x7 (
      .clk(clk),
      .rst_n(rst_n),
      .checks(checks[10]),
      .errors(errors[10])
  );

  // Reset at the start and twice in mid-traffic
  initial begin
    int total_checks;
    int total_errors;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("mrm_chk_mul_tb: running %0d cycles on %0d width pairs", Cycles, Harnesses);
    repeat (Cycles / 3) @(posedge clk);
    $display("mrm_chk_mul_tb: reset in mid-traffic");
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles / 3) @(posedge clk);
    $display("mrm_chk_mul_tb: reset held two cycles in mid-traffic");
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles / 3) @(posedge clk);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < Harnesses; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
      if (checks[i] < 1000) begin
        total_errors++;
        $display("ERROR: harness %0d checked only %0d products", i, checks[i]);
      end
    end
    $display("mrm_chk_mul_tb: %0d products checked, %0d errors", total_checks, total_errors);
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
