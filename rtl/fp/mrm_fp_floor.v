// Noise floor and threshold

module mrm_fp_floor (
    clk,
    rst_n,
    clear,
    nf_log2,
    thr_factor,
    thr_min,
    in_valid,
    in_word,
    in_energy,
    floor_value,
    thr,
    thr_valid
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WORD_W = 8;

  localparam integer PAR = MRM_FP_PAR;
  localparam [MRM_D_NF_LOG2_W-1:0] PAR_LOG2 = MRM_FP_PAR_LOG2[MRM_D_NF_LOG2_W-1:0];
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer HALF_W = MRM_FP_HALF_W;
  localparam integer ACC_W = MRM_FP_SUM_W - HALF_W;
  localparam integer FACTOR_W = MRM_D_THR_FACTOR_W;
  localparam integer PART_W = HALF_W + FACTOR_W;
  localparam integer PROD_W = ENERGY_W + FACTOR_W;
  localparam integer SCALED_W = PROD_W - 4;
  localparam integer STEPS = 7;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [MRM_D_NF_LOG2_W-1:0] nf_log2;
  input wire [FACTOR_W-1:0] thr_factor;
  input wire [MRM_ENERGY_W-1:0] thr_min;
  input wire in_valid;
  input wire [WORD_W-1:0] in_word;
  input wire [PAR*ENERGY_W-1:0] in_energy;
  output wire [ENERGY_W-1:0] floor_value;
  output wire [ENERGY_W-1:0] thr;
  output wire thr_valid;

  wire [WORD_W-1:0] last_word;
  wire in_floor;
  reg valid_s1;
  reg valid_s2;
  reg last_s1;
  reg last_s2;
  reg last_s3;
  reg [HALF_W+1:0] low_pair_s1[0:1];
  reg [HALF_W+1:0] high_pair_s1[0:1];
  reg [HALF_W+1:0] low_quad_s2;
  reg [HALF_W+1:0] high_quad_s2;
  reg [ACC_W-1:0] low_acc_q;
  reg [ACC_W-1:0] high_acc_q;
  reg [STEPS-1:0] step_q;
  reg [MRM_FP_SUM_W-1:0] total_t1;
  reg [ENERGY_W-1:0] floor_t2;
  // The low four product bits fall below the shift by four
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PART_W-1:0] part_low_t3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PART_W-1:0] part_high_t3;
  reg [SCALED_W-1:0] product_t4;
  reg [ENERGY_W-1:0] scaled_t5;
  reg [ENERGY_W-1:0] thr_min_t5;
  reg [2:0] min_flags_t6;
  reg [ENERGY_W-1:0] thr_t7;
  reg thr_valid_q;

  assign last_word = ({{(WORD_W - 1) {1'b0}}, 1'b1} << (nf_log2 - PAR_LOG2)) - 1'b1;
  assign in_floor  = in_word <= last_word;

  // Add the four lanes in two stages, per half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      last_s1  <= 1'b0;
      last_s2  <= 1'b0;
      last_s3  <= 1'b0;
    end else if (clear) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      last_s1  <= 1'b0;
      last_s2  <= 1'b0;
      last_s3  <= 1'b0;
    end else begin
      valid_s1 <= in_valid && in_floor;
      last_s1  <= in_valid && in_word == last_word;
      valid_s2 <= valid_s1;
      last_s2  <= last_s1;
      last_s3  <= last_s2;
    end
  end

  always @(posedge clk) begin
    low_pair_s1[0] <= {2'b00, in_energy[0*ENERGY_W+:HALF_W]} +
        {2'b00, in_energy[1*ENERGY_W+:HALF_W]};
    low_pair_s1[1] <= {2'b00, in_energy[2*ENERGY_W+:HALF_W]} +
        {2'b00, in_energy[3*ENERGY_W+:HALF_W]};
    high_pair_s1[0] <= {2'b00, in_energy[0*ENERGY_W+HALF_W+:HALF_W]} +
        {2'b00, in_energy[1*ENERGY_W+HALF_W+:HALF_W]};
    high_pair_s1[1] <= {2'b00, in_energy[2*ENERGY_W+HALF_W+:HALF_W]} +
        {2'b00, in_energy[3*ENERGY_W+HALF_W+:HALF_W]};
    low_quad_s2 <= low_pair_s1[0] + low_pair_s1[1];
    high_quad_s2 <= high_pair_s1[0] + high_pair_s1[1];
  end

  // Accumulate each half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_acc_q  <= {ACC_W{1'b0}};
      high_acc_q <= {ACC_W{1'b0}};
    end else if (clear) begin
      low_acc_q  <= {ACC_W{1'b0}};
      high_acc_q <= {ACC_W{1'b0}};
    end else if (valid_s2) begin
      low_acc_q  <= low_acc_q + {{(ACC_W - HALF_W - 2) {1'b0}}, low_quad_s2};
      high_acc_q <= high_acc_q + {{(ACC_W - HALF_W - 2) {1'b0}}, high_quad_s2};
    end
  end

  // Step through the threshold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= {STEPS{1'b0}};
    end else if (clear) begin
      step_q <= {STEPS{1'b0}};
    end else begin
      step_q <= {step_q[STEPS-2:0], last_s3};
    end
  end

  always @(posedge clk) begin
    if (step_q[0]) begin
      total_t1 <= {high_acc_q + {{HALF_W{1'b0}}, low_acc_q[ACC_W-1:HALF_W]}, low_acc_q[HALF_W-1:0]};
    end
    if (step_q[1]) begin
      floor_t2 <= total_t1[{2'b00, nf_log2}+:ENERGY_W];
    end
    if (step_q[2]) begin
      part_low_t3  <= floor_t2[HALF_W-1:0] * thr_factor;
      part_high_t3 <= floor_t2[ENERGY_W-1:HALF_W] * thr_factor;
    end
    if (step_q[3]) begin
      product_t4 <= {
        part_high_t3 + {{HALF_W{1'b0}}, part_low_t3[PART_W-1:HALF_W]}, part_low_t3[HALF_W-1:4]
      };
    end
    if (step_q[4]) begin
      scaled_t5 <= (|product_t4[SCALED_W-1:ENERGY_W]) ? {ENERGY_W{1'b1}} : product_t4[ENERGY_W-1:0];
      thr_min_t5 <= {{(ENERGY_W - MRM_ENERGY_W) {1'b0}}, thr_min};
    end
    if (step_q[5]) begin
      min_flags_t6 <= split_flags(scaled_t5, thr_min_t5);
    end
    if (step_q[6]) begin
      thr_t7 <= above(min_flags_t6) ? scaled_t5 : thr_min_t5;
    end
  end

  // Hold the threshold valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_valid_q <= 1'b0;
    end else if (clear) begin
      thr_valid_q <= 1'b0;
    end else if (step_q[STEPS-1]) begin
      thr_valid_q <= 1'b1;
    end
  end

  assign thr_valid   = thr_valid_q;
  assign thr         = thr_t7;
  assign floor_value = floor_t2;

endmodule
