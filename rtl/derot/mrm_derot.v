// Carrier derotation

module mrm_derot (
    clk,
    rst_n,
    seq_desc,
    ing_valid,
    ing_sof,
    ing_idx,
    ing_i0,
    ing_q0,
    ing_i1,
    ing_q1,
    rot_valid,
    rot_sof,
    rot_idx,
    rot_i0,
    rot_q0,
    rot_i1,
    rot_q1
);

  `include "mrm_defs.vh"

  localparam integer HALF_W = MRM_NCO_W / 2;
  localparam integer ANGLE_W = MRM_TRIG_ADDR_W;
  localparam integer DELAY = 5;
  localparam integer SAMPLES_W = 4 * MRM_ING_W;
  localparam integer LATENCY = 8;

  input wire clk;
  input wire rst_n;
  // Only the NCO fields of the descriptor are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_DESC_W-1:0] seq_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ing_valid;
  input wire ing_sof;
  input wire [MRM_IDX_W-1:0] ing_idx;
  input wire [MRM_ING_W-1:0] ing_i0;
  input wire [MRM_ING_W-1:0] ing_q0;
  input wire [MRM_ING_W-1:0] ing_i1;
  input wire [MRM_ING_W-1:0] ing_q1;
  output reg rot_valid;
  output reg rot_sof;
  output reg [MRM_IDX_W-1:0] rot_idx;
  output wire [MRM_ROT_W-1:0] rot_i0;
  output wire [MRM_ROT_W-1:0] rot_q0;
  output wire [MRM_ROT_W-1:0] rot_i1;
  output wire [MRM_ROT_W-1:0] rot_q1;

  wire [MRM_NCO_W-1:0] nco_inc;
  wire [MRM_NCO_W-1:0] nco_step;
  wire [MRM_NCO_W-1:0] nco_phase0;

  assign nco_inc    = seq_desc[MRM_D_NCO_INC_LSB+:MRM_NCO_W];
  assign nco_step   = {nco_inc[MRM_NCO_W-2:0], 1'b0};
  assign nco_phase0 = seq_desc[MRM_D_NCO_PHASE0_LSB+:MRM_NCO_W];

  reg                     valid_q      [0:LATENCY-2];
  reg                     sof_q        [0:LATENCY-2];
  reg     [MRM_IDX_W-1:0] idx_q        [0:LATENCY-2];
  reg     [SAMPLES_W-1:0] samples_q    [  0:DELAY-1];
  integer                 stage;
  integer                 sample_stage;
  integer                 index_stage;

  reg     [   HALF_W-1:0] low0_s1;
  reg                     carry0_s1;
  wire    [     HALF_W:0] low0_next;
  reg     [   HALF_W-1:0] high0_s2;
  reg                     carry1_s2;
  // The second phase needs only the low carry and the angle bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [     HALF_W:0] low1_sum;
  wire    [   HALF_W-1:0] high1_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [  ANGLE_W-1:0] angle0_s3;
  reg     [  ANGLE_W-1:0] angle1_s3;

  // Step the low phase slice
  assign low0_next = {1'b0, low0_s1} + {1'b0, nco_step[HALF_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low0_s1   <= {HALF_W{1'b0}};
      carry0_s1 <= 1'b0;
    end else if (ing_valid) begin
      if (ing_sof) begin
        low0_s1   <= nco_phase0[HALF_W-1:0];
        carry0_s1 <= 1'b0;
      end else begin
        low0_s1   <= low0_next[HALF_W-1:0];
        carry0_s1 <= low0_next[HALF_W];
      end
    end
  end

  // Step the high slice
  assign low1_sum = {1'b0, low0_s1} + {1'b0, nco_inc[HALF_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high0_s2 <= {HALF_W{1'b0}};
    end else if (valid_q[0]) begin
      if (sof_q[0]) begin
        high0_s2 <= nco_phase0[MRM_NCO_W-1:HALF_W];
      end else begin
        high0_s2 <= high0_s2 + nco_step[MRM_NCO_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, carry0_s1};
      end
    end
  end

  always @(posedge clk) begin
    carry1_s2 <= low1_sum[HALF_W];
  end

  // Rebuild the second phase
  assign high1_sum = high0_s2 + nco_inc[MRM_NCO_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, carry1_s2};

  always @(posedge clk) begin
    angle0_s3 <= high0_s2[HALF_W-1-:ANGLE_W];
    angle1_s3 <= high1_sum[HALF_W-1-:ANGLE_W];
  end

  // Delay valid, sof and index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < LATENCY - 1; stage = stage + 1) begin
        valid_q[stage] <= 1'b0;
        sof_q[stage]   <= 1'b0;
      end
      rot_valid <= 1'b0;
      rot_sof   <= 1'b0;
    end else begin
      valid_q[0] <= ing_valid;
      sof_q[0]   <= ing_valid && ing_sof;
      for (stage = 1; stage < LATENCY - 1; stage = stage + 1) begin
        valid_q[stage] <= valid_q[stage-1];
        sof_q[stage]   <= sof_q[stage-1];
      end
      rot_valid <= valid_q[LATENCY-2];
      rot_sof   <= sof_q[LATENCY-2];
    end
  end

  always @(posedge clk) begin
    idx_q[0] <= ing_idx;
    for (index_stage = 1; index_stage < LATENCY - 1; index_stage = index_stage + 1) begin
      idx_q[index_stage] <= idx_q[index_stage-1];
    end
    rot_idx <= idx_q[LATENCY-2];
  end

  // Delay the samples
  always @(posedge clk) begin
    samples_q[0] <= {ing_q1, ing_i1, ing_q0, ing_i0};
    for (sample_stage = 1; sample_stage < DELAY; sample_stage = sample_stage + 1) begin
      samples_q[sample_stage] <= samples_q[sample_stage-1];
    end
  end

  mrm_derot_rotator rotator0 (
      .clk        (clk),
      .angle_s3   (angle0_s3),
      .sample_i_s5(samples_q[DELAY-1][0*MRM_ING_W+:MRM_ING_W]),
      .sample_q_s5(samples_q[DELAY-1][1*MRM_ING_W+:MRM_ING_W]),
      .rot_i      (rot_i0),
      .rot_q      (rot_q0)
  );

  mrm_derot_rotator rotator1 (
      .clk        (clk),
      .angle_s3   (angle1_s3),
      .sample_i_s5(samples_q[DELAY-1][2*MRM_ING_W+:MRM_ING_W]),
      .sample_q_s5(samples_q[DELAY-1][3*MRM_ING_W+:MRM_ING_W]),
      .rot_i      (rot_i1),
      .rot_q      (rot_q1)
  );

endmodule
