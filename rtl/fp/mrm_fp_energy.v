// Lag energy lanes

module mrm_fp_energy (
    clk,
    rst_n,
    clear,
    fp_shift,
    in_valid,
    in_word,
    in_i,
    in_q,
    out_valid,
    out_word,
    out_energy,
    out_amp_i,
    out_amp_q
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WORD_W = 8;
  parameter integer PAR = MRM_FP_PAR;

  localparam integer STAGES = 6;
  localparam integer AMP_W = MRM_FP_AMP_W;
  localparam integer PART_W = AMP_W / 2;
  localparam integer CROSS_SHIFT = PART_W + 1;
  localparam integer SQ_W = 2 * AMP_W;
  localparam integer JOIN_W = SQ_W - CROSS_SHIFT - 1;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer HALF_W = MRM_FP_HALF_W;
  localparam signed [MRM_CIR_W-1:0] AMP_MAX = (1 << (AMP_W - 1)) - 1;
  localparam signed [MRM_CIR_W-1:0] AMP_MIN = -(1 << (AMP_W - 1));

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [MRM_D_FP_SHIFT_W-1:0] fp_shift;
  input wire in_valid;
  input wire [WORD_W-1:0] in_word;
  input wire [PAR*MRM_CIR_W-1:0] in_i;
  input wire [PAR*MRM_CIR_W-1:0] in_q;
  output wire out_valid;
  output wire [WORD_W-1:0] out_word;
  output wire [PAR*ENERGY_W-1:0] out_energy;
  output wire [PAR*AMP_W-1:0] out_amp_i;
  output wire [PAR*AMP_W-1:0] out_amp_q;

  reg [STAGES-1:0] valid_q;
  reg [WORD_W-1:0] word_q[0:STAGES-1];
  wire round_on;

  assign round_on = (fp_shift != {MRM_D_FP_SHIFT_W{1'b0}});

  // Advance the valid and word tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {STAGES{1'b0}};
    end else if (clear) begin
      valid_q <= {STAGES{1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  integer stage;
  always @(posedge clk) begin
    word_q[0] <= in_word;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      word_q[stage] <= word_q[stage-1];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < PAR; lane = lane + 1) begin : g_lane
      wire signed [MRM_CIR_W-1:0] cir_i;
      wire signed [MRM_CIR_W-1:0] cir_q;
      wire signed [MRM_CIR_W-1:0] rounded_i;
      wire signed [MRM_CIR_W-1:0] rounded_q;
      wire signed [PART_W-1:0] high_i;
      wire signed [PART_W-1:0] high_q;
      wire signed [PART_W:0] low_i;
      wire signed [PART_W:0] low_q;
      wire [JOIN_W-1:0] join_i;
      wire [JOIN_W-1:0] join_q;
      wire [HALF_W:0] low_sum;
      wire [HALF_W-1:0] high_sum;
      reg signed [MRM_CIR_W-1:0] shifted_i_s1;
      reg signed [MRM_CIR_W-1:0] shifted_q_s1;
      reg round_i_s1;
      reg round_q_s1;
      reg signed [AMP_W-1:0] amp_i_s2;
      reg signed [AMP_W-1:0] amp_q_s2;
      reg [2*PART_W-2:0] high_square_i_s3;
      reg [2*PART_W-2:0] high_square_q_s3;
      reg signed [2*PART_W-1:0] cross_i_s3;
      reg signed [2*PART_W-1:0] cross_q_s3;
      reg [2*PART_W-1:0] low_square_i_s3;
      reg [2*PART_W-1:0] low_square_q_s3;
      reg [SQ_W-1:0] square_i_s4;
      reg [SQ_W-1:0] square_q_s4;
      reg [HALF_W-1:0] low_s5;
      reg carry_s5;
      reg [SQ_W-HALF_W-1:0] high_i_s5;
      reg [SQ_W-HALF_W-1:0] high_q_s5;
      reg [ENERGY_W-1:0] energy_s6;
      reg signed [AMP_W-1:0] amp_i_s3;
      reg signed [AMP_W-1:0] amp_q_s3;
      reg signed [AMP_W-1:0] amp_i_s4;
      reg signed [AMP_W-1:0] amp_q_s4;
      reg signed [AMP_W-1:0] amp_i_s5;
      reg signed [AMP_W-1:0] amp_q_s5;
      reg signed [AMP_W-1:0] amp_i_s6;
      reg signed [AMP_W-1:0] amp_q_s6;

      assign cir_i = in_i[lane*MRM_CIR_W+:MRM_CIR_W];
      assign cir_q = in_q[lane*MRM_CIR_W+:MRM_CIR_W];

      // Shift and keep the rounding bit
      always @(posedge clk) begin
        shifted_i_s1 <= cir_i >>> fp_shift;
        shifted_q_s1 <= cir_q >>> fp_shift;
        round_i_s1   <= round_on && cir_i[{1'b0, fp_shift-1'b1}];
        round_q_s1   <= round_on && cir_q[{1'b0, fp_shift-1'b1}];
      end

      // Round half up and clamp
      assign rounded_i = shifted_i_s1 + {{(MRM_CIR_W - 1) {1'b0}}, round_i_s1};
      assign rounded_q = shifted_q_s1 + {{(MRM_CIR_W - 1) {1'b0}}, round_q_s1};

      always @(posedge clk) begin
        if (rounded_i > AMP_MAX) begin
          amp_i_s2 <= AMP_MAX[AMP_W-1:0];
        end else if (rounded_i < AMP_MIN) begin
          amp_i_s2 <= AMP_MIN[AMP_W-1:0];
        end else begin
          amp_i_s2 <= rounded_i[AMP_W-1:0];
        end
        if (rounded_q > AMP_MAX) begin
          amp_q_s2 <= AMP_MAX[AMP_W-1:0];
        end else if (rounded_q < AMP_MIN) begin
          amp_q_s2 <= AMP_MIN[AMP_W-1:0];
        end else begin
          amp_q_s2 <= rounded_q[AMP_W-1:0];
        end
      end

      // Form the 9 x 9 partial products
      assign high_i = amp_i_s2[AMP_W-1:PART_W];
      assign high_q = amp_q_s2[AMP_W-1:PART_W];
      assign low_i  = {1'b0, amp_i_s2[PART_W-1:0]};
      assign low_q  = {1'b0, amp_q_s2[PART_W-1:0]};

      always @(posedge clk) begin
        high_square_i_s3 <= high_i * high_i;
        high_square_q_s3 <= high_q * high_q;
        cross_i_s3       <= high_i * low_i;
        cross_q_s3       <= high_q * low_q;
        low_square_i_s3  <= amp_i_s2[PART_W-1:0] * amp_i_s2[PART_W-1:0];
        low_square_q_s3  <= amp_q_s2[PART_W-1:0] * amp_q_s2[PART_W-1:0];
      end

      // Join the products with one 25-bit add. A square is at most 2^34,
      // which leaves 25 bits above the low ten.
      assign join_i = {high_square_i_s3, low_square_i_s3[2*PART_W-1:CROSS_SHIFT]} +
          {{(JOIN_W - 2 * PART_W) {cross_i_s3[2*PART_W-1]}}, cross_i_s3};
      assign join_q = {high_square_q_s3, low_square_q_s3[2*PART_W-1:CROSS_SHIFT]} +
          {{(JOIN_W - 2 * PART_W) {cross_q_s3[2*PART_W-1]}}, cross_q_s3};

      always @(posedge clk) begin
        square_i_s4 <= {1'b0, join_i, low_square_i_s3[CROSS_SHIFT-1:0]};
        square_q_s4 <= {1'b0, join_q, low_square_q_s3[CROSS_SHIFT-1:0]};
      end

      // Add the low halves, then the high halves with the carry
      assign low_sum  = {1'b0, square_i_s4[HALF_W-1:0]} + {1'b0, square_q_s4[HALF_W-1:0]};

      assign high_sum = high_i_s5 + high_q_s5 + {{(HALF_W - 1) {1'b0}}, carry_s5};

      always @(posedge clk) begin
        low_s5    <= low_sum[HALF_W-1:0];
        carry_s5  <= low_sum[HALF_W];
        high_i_s5 <= square_i_s4[SQ_W-1:HALF_W];
        high_q_s5 <= square_q_s4[SQ_W-1:HALF_W];
        energy_s6 <= {high_sum, low_s5};
      end

      // Carry the amplitudes beside the energy
      always @(posedge clk) begin
        amp_i_s3 <= amp_i_s2;
        amp_q_s3 <= amp_q_s2;
        amp_i_s4 <= amp_i_s3;
        amp_q_s4 <= amp_q_s3;
        amp_i_s5 <= amp_i_s4;
        amp_q_s5 <= amp_q_s4;
        amp_i_s6 <= amp_i_s5;
        amp_q_s6 <= amp_q_s5;
      end

      assign out_energy[lane*ENERGY_W+:ENERGY_W] = energy_s6;
      assign out_amp_i[lane*AMP_W+:AMP_W] = amp_i_s6;
      assign out_amp_q[lane*AMP_W+:AMP_W] = amp_q_s6;
    end
  endgenerate

  assign out_valid = valid_q[STAGES-1];
  assign out_word  = word_q[STAGES-1];

endmodule
