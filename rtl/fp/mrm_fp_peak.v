// Peak tracker

module mrm_fp_peak (
    clk,
    rst_n,
    clear,
    in_valid,
    in_word,
    in_energy,
    peak_lag,
    peak_energy
);

  `include "mrm_defs.vh"

  parameter integer WORD_W = 8;

  localparam integer PAR = 4;

  localparam integer LAG_W = WORD_W + 2;
  localparam integer HALF_W = MRM_ENERGY_W / 2;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [WORD_W-1:0] in_word;
  input wire [PAR*MRM_ENERGY_W-1:0] in_energy;
  output wire [LAG_W-1:0] peak_lag;
  output wire [MRM_ENERGY_W-1:0] peak_energy;

  reg valid_s1;
  reg valid_s2;
  reg [MRM_ENERGY_W-1:0] pair_energy_s1[0:1];
  reg [LAG_W-1:0] pair_lag_s1[0:1];
  reg [MRM_ENERGY_W-1:0] best_energy_s2;
  reg [LAG_W-1:0] best_lag_s2;
  reg [MRM_ENERGY_W-1:0] max_energy_q;
  reg [LAG_W-1:0] max_lag_q;

  function automatic greater;
    input [MRM_ENERGY_W-1:0] a;
    input [MRM_ENERGY_W-1:0] b;
    begin
      greater = (a[MRM_ENERGY_W-1:HALF_W] > b[MRM_ENERGY_W-1:HALF_W]) ||
          (a[MRM_ENERGY_W-1:HALF_W] == b[MRM_ENERGY_W-1:HALF_W] &&
           a[HALF_W-1:0] > b[HALF_W-1:0]);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  // Pick the larger of each pair, the earlier on a tie
  always @(posedge clk) begin
    if (greater(in_energy[32+:32], in_energy[0+:32])) begin
      pair_energy_s1[0] <= in_energy[32+:32];
      pair_lag_s1[0]    <= {in_word, 2'd1};
    end else begin
      pair_energy_s1[0] <= in_energy[0+:32];
      pair_lag_s1[0]    <= {in_word, 2'd0};
    end
    if (greater(in_energy[96+:32], in_energy[64+:32])) begin
      pair_energy_s1[1] <= in_energy[96+:32];
      pair_lag_s1[1]    <= {in_word, 2'd3};
    end else begin
      pair_energy_s1[1] <= in_energy[64+:32];
      pair_lag_s1[1]    <= {in_word, 2'd2};
    end
    if (greater(pair_energy_s1[1], pair_energy_s1[0])) begin
      best_energy_s2 <= pair_energy_s1[1];
      best_lag_s2    <= pair_lag_s1[1];
    end else begin
      best_energy_s2 <= pair_energy_s1[0];
      best_lag_s2    <= pair_lag_s1[0];
    end
  end

  // Keep the running maximum. Words arrive in lag order, so a strict compare
  // keeps the earliest lag of the largest energy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_energy_q <= {MRM_ENERGY_W{1'b0}};
      max_lag_q    <= {LAG_W{1'b0}};
    end else if (clear) begin
      max_energy_q <= {MRM_ENERGY_W{1'b0}};
      max_lag_q    <= {LAG_W{1'b0}};
    end else if (valid_s2 && greater(best_energy_s2, max_energy_q)) begin
      max_energy_q <= best_energy_s2;
      max_lag_q    <= best_lag_s2;
    end
  end

  assign peak_lag    = max_lag_q;
  assign peak_energy = max_energy_q;

endmodule
