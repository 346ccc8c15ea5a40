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

  parameter integer WORD_W = 8;
  parameter integer BLOCKS = 32;

  localparam integer PAR = 4;
  localparam integer BLOCK_W = WORD_W - 3;

  localparam integer LAG_W = WORD_W + 2;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer HALF_W = ENERGY_W / 2;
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

  // Compare a with b in 18-bit halves, giving above and equal for the high
  // half and above for the low half
  function automatic [2:0] split_flags;
    input [ENERGY_W-1:0] a;
    input [ENERGY_W-1:0] b;
    begin
      split_flags = {
        a[ENERGY_W-1:HALF_W] > b[ENERGY_W-1:HALF_W],
        a[ENERGY_W-1:HALF_W] == b[ENERGY_W-1:HALF_W],
        a[HALF_W-1:0] > b[HALF_W-1:0]
      };
    end
  endfunction

  function automatic above;
    input [2:0] flags;
    begin
      above = flags[2] || (flags[1] && flags[0]);
    end
  endfunction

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

  // Block maxima over eight words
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

  // Keep the larger of each pair, the earlier on a tie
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

  // Compare the two pair winners, then keep the word's best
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

  // Keep one running maximum for even words and one for odd words. Words
  // arrive in order, so each maximum sees a word at most every other cycle
  // and its compare can take a registered cycle before the update. A strict
  // compare keeps the earliest lag of the largest energy.
  assign parity_s4 = best_lag_s4[2];
  assign parity_s5 = best_lag_s5[2];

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

  // Keep the maximum of each block in the same way, one per word parity, and
  // start both afresh at the block's first two words
  always @(posedge clk) begin
    block_flags_s5 <= split_flags(best_energy_s4, block_run_q[parity_s4]);
    block_first_s5 <= best_lag_s4[4:3] == 2'b00;
    if (valid_q[STAGES-1] && (block_first_s5 || above(block_flags_s5))) begin
      block_run_q[parity_s5] <= best_energy_s5;
    end
  end

  // Merge the two halves of a block once its last word is in. The next
  // block's first word overwrites the even half only at the end of the
  // merge cycle, so the halves are copied while they are compared.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_end_m1 <= 1'b0;
      block_end_m2 <= 1'b0;
    end else if (clear) begin
      block_end_m1 <= 1'b0;
      block_end_m2 <= 1'b0;
    end else begin
      block_end_m1 <= valid_q[STAGES-1] && best_lag_s5[4:2] == 3'b111;
      block_end_m2 <= block_end_m1;
    end
  end

  always @(posedge clk) begin
    block_m1       <= best_lag_s5[LAG_W-1:5];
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

  // Merge the two maxima after the last word, the earlier lag on a tie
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
