// DC estimate and removal

module mrm_ingress_dc (
    clk,
    rst_n,
    flush,
    dc_en,
    dc_log2,
    in_valid,
    in_sof,
    in_idx,
    in_i0,
    in_q0,
    in_i1,
    in_q1,
    out_valid,
    out_sof,
    out_idx,
    out_i0,
    out_q0,
    out_i1,
    out_q1
);

  `include "mrm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire dc_en;
  input wire [MRM_D_DC_LOG2_W-1:0] dc_log2;
  input wire in_valid;
  input wire in_sof;
  input wire [MRM_IDX_W-1:0] in_idx;
  input wire [MRM_ADC_W-1:0] in_i0;
  input wire [MRM_ADC_W-1:0] in_q0;
  input wire [MRM_ADC_W-1:0] in_i1;
  input wire [MRM_ADC_W-1:0] in_q1;
  output reg out_valid;
  output reg out_sof;
  output reg [MRM_IDX_W-1:0] out_idx;
  output reg [MRM_ING_W-1:0] out_i0;
  output reg [MRM_ING_W-1:0] out_q0;
  output reg [MRM_ING_W-1:0] out_i1;
  output reg [MRM_ING_W-1:0] out_q1;

  localparam integer PAIR_W = MRM_ADC_W + 1;
  localparam integer ACC_W = MRM_ADC_W + 10;
  localparam integer ROUND_W = ACC_W + 1;
  localparam integer DELAY = 3;
  localparam integer SAMPLES_W = 4 * MRM_ADC_W;
  localparam [MRM_IDX_W-1:0] PAIR_STEP = 2;

  wire    [MRM_IDX_W-1:0] window_len;
  wire    [  ROUND_W-1:0] round_half;

  reg                     valid_q       [0:DELAY-1];
  reg                     sof_q         [0:DELAY-1];
  reg                     in_window_q   [0:DELAY-1];
  reg     [MRM_IDX_W-1:0] idx_q         [0:DELAY-1];
  reg     [SAMPLES_W-1:0] samples_q     [0:DELAY-1];

  reg     [   PAIR_W-1:0] pair_i_s1;
  reg     [   PAIR_W-1:0] pair_q_s1;
  reg                     accumulate_s1;
  reg                     last_s1;
  reg     [    ACC_W-1:0] acc_i_s2;
  reg     [    ACC_W-1:0] acc_q_s2;
  reg                     last_s2;
  reg     [  ROUND_W-1:0] round_i_s3;
  reg     [  ROUND_W-1:0] round_q_s3;
  reg                     last_s3;
  reg     [MRM_ADC_W-1:0] dc_i_q;
  reg     [MRM_ADC_W-1:0] dc_q_q;
  integer                 stage;
  integer                 data_stage;

  wire    [MRM_ADC_W-1:0] late_i0;
  wire    [MRM_ADC_W-1:0] late_q0;
  wire    [MRM_ADC_W-1:0] late_i1;
  wire    [MRM_ADC_W-1:0] late_q1;

  // The estimate lies in the ADC range, so the upper bits only copy its sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  ROUND_W-1:0] dc_i_shift;
  wire    [  ROUND_W-1:0] dc_q_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dc_i_shift = $signed(round_i_s3) >>> dc_log2;
  assign dc_q_shift = $signed(round_q_s3) >>> dc_log2;
  assign window_len = {{(MRM_IDX_W - 1) {1'b0}}, 1'b1} << dc_log2;
  assign round_half = {{(ROUND_W - 1) {1'b0}}, 1'b1} << (dc_log2 - 1'b1);

  // Sum the pair
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_s1 <= 1'b0;
      last_s1       <= 1'b0;
    end else begin
      accumulate_s1 <= in_valid && (in_idx < window_len) && !flush;
      last_s1       <= in_valid && (in_idx == window_len - PAIR_STEP) && !flush;
    end
  end

  always @(posedge clk) begin
    pair_i_s1 <= {in_i0[MRM_ADC_W-1], in_i0} + {in_i1[MRM_ADC_W-1], in_i1};
    pair_q_s1 <= {in_q0[MRM_ADC_W-1], in_q0} + {in_q1[MRM_ADC_W-1], in_q1};
  end

  // Accumulate the window, restarting at frame start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_i_s2 <= {ACC_W{1'b0}};
      acc_q_s2 <= {ACC_W{1'b0}};
      last_s2  <= 1'b0;
    end else begin
      if (accumulate_s1) begin
        if (sof_q[0]) begin
          acc_i_s2 <= {{(ACC_W - PAIR_W) {pair_i_s1[PAIR_W-1]}}, pair_i_s1};
          acc_q_s2 <= {{(ACC_W - PAIR_W) {pair_q_s1[PAIR_W-1]}}, pair_q_s1};
        end else begin
          acc_i_s2 <= acc_i_s2 + {{(ACC_W - PAIR_W) {pair_i_s1[PAIR_W-1]}}, pair_i_s1};
          acc_q_s2 <= acc_q_s2 + {{(ACC_W - PAIR_W) {pair_q_s1[PAIR_W-1]}}, pair_q_s1};
        end
      end
      last_s2 <= last_s1 && !flush;
    end
  end

  // Round half up
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_i_s3 <= {ROUND_W{1'b0}};
      round_q_s3 <= {ROUND_W{1'b0}};
      last_s3    <= 1'b0;
    end else begin
      if (last_s2) begin
        round_i_s3 <= {acc_i_s2[ACC_W-1], acc_i_s2} + round_half;
        round_q_s3 <= {acc_q_s2[ACC_W-1], acc_q_s2} + round_half;
      end
      last_s3 <= last_s2 && !flush;
    end
  end

  // Shift to the estimate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i_q <= {MRM_ADC_W{1'b0}};
      dc_q_q <= {MRM_ADC_W{1'b0}};
    end else if (last_s3) begin
      dc_i_q <= dc_i_shift[MRM_ADC_W-1:0];
      dc_q_q <= dc_q_shift[MRM_ADC_W-1:0];
    end
  end

  // Delay the samples to meet the estimate. It is ready four cycles after the
  // window's last pair enters, so every pair waits three cycles.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < DELAY; stage = stage + 1) begin
        valid_q[stage] <= 1'b0;
        sof_q[stage]   <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid && !flush;
      sof_q[0]   <= in_valid && in_sof && !flush;
      for (stage = 1; stage < DELAY; stage = stage + 1) begin
        valid_q[stage] <= valid_q[stage-1] && !flush;
        sof_q[stage]   <= sof_q[stage-1] && !flush;
      end
    end
  end

  always @(posedge clk) begin
    idx_q[0]       <= in_idx;
    in_window_q[0] <= in_idx < window_len;
    samples_q[0]   <= {in_q1, in_i1, in_q0, in_i0};
    for (data_stage = 1; data_stage < DELAY; data_stage = data_stage + 1) begin
      idx_q[data_stage]       <= idx_q[data_stage-1];
      in_window_q[data_stage] <= in_window_q[data_stage-1];
      samples_q[data_stage]   <= samples_q[data_stage-1];
    end
  end

  assign late_i0 = samples_q[DELAY-1][0*MRM_ADC_W+:MRM_ADC_W];
  assign late_q0 = samples_q[DELAY-1][1*MRM_ADC_W+:MRM_ADC_W];
  assign late_i1 = samples_q[DELAY-1][2*MRM_ADC_W+:MRM_ADC_W];
  assign late_q1 = samples_q[DELAY-1][3*MRM_ADC_W+:MRM_ADC_W];

  // Subtract, zero inside the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sof   <= 1'b0;
    end else begin
      out_valid <= valid_q[DELAY-1] && !flush;
      out_sof   <= sof_q[DELAY-1] && !flush;
    end
  end

  always @(posedge clk) begin
    out_idx <= idx_q[DELAY-1];
    if (!dc_en) begin
      out_i0 <= {late_i0[MRM_ADC_W-1], late_i0};
      out_q0 <= {late_q0[MRM_ADC_W-1], late_q0};
      out_i1 <= {late_i1[MRM_ADC_W-1], late_i1};
      out_q1 <= {late_q1[MRM_ADC_W-1], late_q1};
    end else if (in_window_q[DELAY-1]) begin
      out_i0 <= {MRM_ING_W{1'b0}};
      out_q0 <= {MRM_ING_W{1'b0}};
      out_i1 <= {MRM_ING_W{1'b0}};
      out_q1 <= {MRM_ING_W{1'b0}};
    end else begin
      out_i0 <= {late_i0[MRM_ADC_W-1], late_i0} - {dc_i_q[MRM_ADC_W-1], dc_i_q};
      out_q0 <= {late_q0[MRM_ADC_W-1], late_q0} - {dc_q_q[MRM_ADC_W-1], dc_q_q};
      out_i1 <= {late_i1[MRM_ADC_W-1], late_i1} - {dc_i_q[MRM_ADC_W-1], dc_i_q};
      out_q1 <= {late_q1[MRM_ADC_W-1], late_q1} - {dc_q_q[MRM_ADC_W-1], dc_q_q};
    end
  end

endmodule
