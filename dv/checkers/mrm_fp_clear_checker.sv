// First-path sequencer clear checker

module mrm_fp_clear_checker (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic idle,
    input logic done
);

  // Check nothing before the first clock edge that sees reset, because from
  // random initial state the flops hold random values until then
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  // Job end stops the sequence
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) clear |=> idle && !done)
  else $error("mrm_fp %m: still running after the job end");

  // A start that finds the sequence busy would be lost and hang fp
  a_start_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) start && !clear |-> idle)
  else $error("mrm_fp %m: start while busy");

  c_clear_busy :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) clear && !idle);

endmodule
