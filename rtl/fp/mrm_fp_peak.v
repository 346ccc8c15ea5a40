// Peak tracker

module mrm_fp_peak (
    clk,
    rst_n,
    clear,
    in_valid,
    in_last,
    in_word,
    in_energy,
    peak_valid,
    peak_lag,
    peak_energy,
    block_max
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WORD_W = 8;
  parameter integer BLOCKS = 32;

  localparam integer PAR = MRM_FP_PAR;
  localparam integer LAG_W = WORD_W + MRM_FP_PAR_LOG2;
  localparam integer BLOCK_W = LAG_W - MRM_FP_BLOCK_LSB;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer STAGES = 5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_last;
  input wire [WORD_W-1:0] in_word;
  input wire [PAR*ENERGY_W-1:0] in_energy;
  output wire peak_valid;
  output wire [LAG_W-1:0] peak_lag;
  output wire [ENERGY_W-1:0] peak_energy;
  output wire [BLOCKS*ENERGY_W-1:0] block_max;

  reg [STAGES-1:0] valid_q;
  reg [STAGES-1:0] last_q;
  reg [ENERGY_W-1:0] lane_energy_s1[0:PAR-1];
  reg [WORD_W-1:0] word_s1;
  reg [2:0] pair_flags_s1[0:1];
  reg [ENERGY_W-1:0] pair_energy_s2[0:1];
  reg [LAG_W-1:0] pair_lag_s2[0:1];
  reg [2:0] best_flags_s3;
  reg [ENERGY_W-1:0] pair_energy_s3[0:1];
  reg [LAG_W-1:0] pair_lag_s3[0:1];
  reg [ENERGY_W-1:0] best_energy_s4;
  reg [LAG_W-1:0] best_lag_s4;
  reg [2:0] run_flags_s5;
  reg [ENERGY_W-1:0] best_energy_s5;
  reg [LAG_W-1:0] best_lag_s5;
  reg [ENERGY_W-1:0] max_energy_q[0:1];
  reg [LAG_W-1:0] max_lag_q[0:1];
  reg [1:0] merge_q;
  reg [2:0] merge_flags_q;
  reg merge_equal_q;
  reg merge_earlier_q;
  reg valid_out_q;
  reg [ENERGY_W-1:0] peak_energy_q;
  reg [LAG_W-1:0] peak_lag_q;
  wire parity_s4;
  wire parity_s5;

  // Block maxima
  reg [2:0] block_flags_s5;
  reg block_first_s5;
  reg [ENERGY_W-1:0] block_run_q[0:1];
  reg block_end_m1;
  reg [BLOCK_W-1:0] block_m1;
  reg [BLOCK_W-1:0] block_m2;
  reg [2:0] block_flags_m2;
  reg [ENERGY_W-1:0] block_even_m2;
  reg [ENERGY_W-1:0] block_odd_m2;
  reg block_end_m2;
  reg [ENERGY_W-1:0] block_max_q[0:BLOCKS-1];

  // Advance the valid and last tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
      last_q  <= {STAGES{1'b0}};
    end else if (clear) begin
      valid_q <= {STAGES{1'b0}};
      last_q  <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      last_q  <= {last_q[STAGES-2:0], in_valid && in_last};
    end
  end

  // Compare the lanes of each pair
  integer lane;
  always @(posedge clk) begin
    for (lane = 0; lane < PAR; lane = lane + 1) begin
      lane_energy_s1[lane] <= in_energy[lane*ENERGY_W+:ENERGY_W];
    end
    word_s1 <= in_word;
    pair_flags_s1[0] <= split_flags(
        in_energy[1*ENERGY_W+:ENERGY_W], in_energy[0*ENERGY_W+:ENERGY_W]
    );
    pair_flags_s1[1] <= split_flags(
        in_energy[3*ENERGY_W+:ENERGY_W], in_energy[2*ENERGY_W+:ENERGY_W]
    );
  end

  // Keep each pair's winner
  always @(posedge clk) begin
    if (above(pair_flags_s1[0])) begin
      pair_energy_s2[0] <= lane_energy_s1[1];
      pair_lag_s2[0]    <= {word_s1, 2'd1};
    end else begin
      pair_energy_s2[0] <= lane_energy_s1[0];
      pair_lag_s2[0]    <= {word_s1, 2'd0};
    end
    if (above(pair_flags_s1[1])) begin
      pair_energy_s2[1] <= lane_energy_s1[3];
      pair_lag_s2[1]    <= {word_s1, 2'd3};
    end else begin
      pair_energy_s2[1] <= lane_energy_s1[2];
      pair_lag_s2[1]    <= {word_s1, 2'd2};
    end
  end

  // Pick each word's best
  always @(posedge clk) begin
    best_flags_s3     <= split_flags(pair_energy_s2[1], pair_energy_s2[0]);
    pair_energy_s3[0] <= pair_energy_s2[0];
    pair_energy_s3[1] <= pair_energy_s2[1];
    pair_lag_s3[0]    <= pair_lag_s2[0];
    pair_lag_s3[1]    <= pair_lag_s2[1];
    if (above(best_flags_s3)) begin
      best_energy_s4 <= pair_energy_s3[1];
      best_lag_s4    <= pair_lag_s3[1];
    end else begin
      best_energy_s4 <= pair_energy_s3[0];
      best_lag_s4    <= pair_lag_s3[0];
    end
  end

  // Keep even and odd word maxima. Each sees a word at most every other
  // cycle, which leaves a registered cycle for its compare.
  assign parity_s4 = best_lag_s4[MRM_FP_PARITY_BIT];
  assign parity_s5 = best_lag_s5[MRM_FP_PARITY_BIT];

  always @(posedge clk) begin
    run_flags_s5   <= split_flags(best_energy_s4, max_energy_q[parity_s4]);
    best_energy_s5 <= best_energy_s4;
    best_lag_s5    <= best_lag_s4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_energy_q[0] <= {ENERGY_W{1'b0}};
      max_energy_q[1] <= {ENERGY_W{1'b0}};
      max_lag_q[0]    <= {LAG_W{1'b0}};
      max_lag_q[1]    <= {LAG_W{1'b0}};
    end else if (clear) begin
      max_energy_q[0] <= {ENERGY_W{1'b0}};
      max_energy_q[1] <= {ENERGY_W{1'b0}};
      max_lag_q[0]    <= {LAG_W{1'b0}};
      max_lag_q[1]    <= {LAG_W{1'b0}};
    end else if (valid_q[STAGES-1] && above(run_flags_s5)) begin
      max_energy_q[parity_s5] <= best_energy_s5;
      max_lag_q[parity_s5]    <= best_lag_s5;
    end
  end

  // Keep block maxima per parity
  always @(posedge clk) begin
    block_flags_s5 <= split_flags(best_energy_s4, block_run_q[parity_s4]);
    block_first_s5 <= best_lag_s4[MRM_FP_PAIR_LSB+:MRM_FP_PAIR_W] == {MRM_FP_PAIR_W{1'b0}};
    if (valid_q[STAGES-1] && (block_first_s5 || above(block_flags_s5))) begin
      block_run_q[parity_s5] <= best_energy_s5;
    end
  end

  // Merge the halves of a block. The next block's first word overwrites the
  // even half at the end of the compare cycle, when both are copied.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_end_m1 <= 1'b0;
      block_end_m2 <= 1'b0;
    end else if (clear) begin
      block_end_m1 <= 1'b0;
      block_end_m2 <= 1'b0;
    end else begin
      block_end_m1 <= valid_q[STAGES-1] &&
          best_lag_s5[MRM_FP_SLOT_LSB+:MRM_FP_SLOT_W] == {MRM_FP_SLOT_W{1'b1}};
      block_end_m2 <= block_end_m1;
    end
  end

  always @(posedge clk) begin
    block_m1       <= best_lag_s5[LAG_W-1:MRM_FP_BLOCK_LSB];
    block_m2       <= block_m1;
    block_flags_m2 <= split_flags(block_run_q[1], block_run_q[0]);
    block_even_m2  <= block_run_q[0];
    block_odd_m2   <= block_run_q[1];
  end

  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      always @(posedge clk) begin
        if (block_end_m2 && block_m2 == block) begin
          block_max_q[block] <= above(block_flags_m2) ? block_odd_m2 : block_even_m2;
        end
      end
      assign block_max[block*ENERGY_W+:ENERGY_W] = block_max_q[block];
    end
  endgenerate

  // Merge the two maxima
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q     <= 2'b00;
      valid_out_q <= 1'b0;
    end else if (clear) begin
      merge_q     <= 2'b00;
      valid_out_q <= 1'b0;
    end else begin
      merge_q <= {merge_q[0], last_q[STAGES-1]};
      if (merge_q[1]) begin
        valid_out_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (merge_q[0]) begin
      merge_flags_q   <= split_flags(max_energy_q[1], max_energy_q[0]);
      merge_equal_q   <= max_energy_q[1] == max_energy_q[0];
      merge_earlier_q <= max_lag_q[1] < max_lag_q[0];
    end
    if (merge_q[1]) begin
      if (above(merge_flags_q) || (merge_equal_q && merge_earlier_q)) begin
        peak_energy_q <= max_energy_q[1];
        peak_lag_q    <= max_lag_q[1];
      end else begin
        peak_energy_q <= max_energy_q[0];
        peak_lag_q    <= max_lag_q[0];
      end
    end
  end

  assign peak_valid  = valid_out_q;
  assign peak_lag    = peak_lag_q;
  assign peak_energy = peak_energy_q;

endmodule
