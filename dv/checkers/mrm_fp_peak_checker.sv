// Peak finder checker

module mrm_fp_peak_checker #(
    parameter int LAG_W = 10,
    parameter int ENERGY_W = 36,
    parameter int BLOCKS = 32,
    parameter int BLOCK_LSB = 5,
    parameter int SLOT_LSB = 2,
    parameter int SLOT_W = 3
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic [       ENERGY_W-1:0] max_energy_0,
    input logic [       ENERGY_W-1:0] max_energy_1,
    input logic [          LAG_W-1:0] max_lag_0,
    input logic [          LAG_W-1:0] max_lag_1,
    input logic                       valid_s5,
    input logic [          LAG_W-1:0] lag_s5,
    input logic [BLOCKS*ENERGY_W-1:0] block_max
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

  // Skip the first block writes after the first reset, which random
  // initial state can start before the block end flags are cleared
  logic [1:0] warm = 2'd0;

  always @(posedge clk) begin
    if (reset_seen && rst_n && warm != 2'd3) warm <= warm + 2'd1;
  end

  // A block maximum changes only three cycles after the last valid word of
  // its block leaves stage 5, with no clear or reset in between
  logic block_end_s5;

  assign block_end_s5 = rst_n && !clear && valid_s5 && (&lag_s5[SLOT_LSB+:SLOT_W]);

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    a_block_written :
    assert property (@(posedge clk) disable iff (warm != 2'd3)
        $changed(block_max[block*ENERGY_W+:ENERGY_W]) |->
        $past(block_end_s5 && int'(lag_s5[LAG_W-1:BLOCK_LSB]) == block, 3) &&
        $past(rst_n && !clear, 2))
    else $error("mrm_fp_peak %m: maximum of block %0d written with no valid block end", block);
  end

endmodule
