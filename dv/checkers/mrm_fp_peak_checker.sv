// Peak finder checker

module mrm_fp_peak_checker #(
    parameter int LAG_W = 10,
    parameter int ENERGY_W = 36
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic [ENERGY_W-1:0] max_energy_0,
    input logic [ENERGY_W-1:0] max_energy_1,
    input logic [   LAG_W-1:0] max_lag_0,
    input logic [   LAG_W-1:0] max_lag_1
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

  // Running maxima start from zero after reset and after every clear
  a_max_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen)
      $past(!rst_n || clear) |-> max_energy_0 == '0 && max_energy_1 == '0 &&
      max_lag_0 == '0 && max_lag_1 == '0)
  else $error("mrm_fp_peak %m: running maximum not zero after reset or clear");

endmodule
