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
    out_energy
);

  `include "mrm_defs.vh"

  parameter integer PAR = 4;
  parameter integer WORD_W = 8;

  localparam integer STAGES = 5;
  localparam integer AMP_W = MRM_FP_AMP_W;
  localparam integer SQ_W = 2 * AMP_W;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer HALF_W = ENERGY_W / 2;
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
      wire signed [2*AMP_W-1:0] product_i;
      wire signed [2*AMP_W-1:0] product_q;
      wire [HALF_W:0] low_sum;
      wire [HALF_W-1:0] high_sum;
      reg signed [MRM_CIR_W-1:0] shifted_i_s1;
      reg signed [MRM_CIR_W-1:0] shifted_q_s1;
      reg round_i_s1;
      reg round_q_s1;
      reg signed [AMP_W-1:0] amp_i_s2;
      reg signed [AMP_W-1:0] amp_q_s2;
      reg [SQ_W-1:0] square_i_s3;
      reg [SQ_W-1:0] square_q_s3;
      reg [HALF_W-1:0] low_s4;
      reg carry_s4;
      reg [SQ_W-HALF_W-1:0] high_i_s4;
      reg [SQ_W-HALF_W-1:0] high_q_s4;
      reg [ENERGY_W-1:0] energy_s5;

      assign cir_i = in_i[lane*MRM_CIR_W+:MRM_CIR_W];
      assign cir_q = in_q[lane*MRM_CIR_W+:MRM_CIR_W];

      // Shift, keeping the last bit shifted out for the rounding
      always @(posedge clk) begin
        shifted_i_s1 <= cir_i >>> fp_shift;
        shifted_q_s1 <= cir_q >>> fp_shift;
        round_i_s1   <= round_on && cir_i[{1'b0, fp_shift-1'b1}];
        round_q_s1   <= round_on && cir_q[{1'b0, fp_shift-1'b1}];
      end

      // Round half up and clamp to the amplitude range. Adding the bit below
      // the shift after the shift equals adding RND before it, and the sum
      // cannot wrap because a shifted value is at most 25 bits.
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

      // Square
      assign product_i = amp_i_s2 * amp_i_s2;
      assign product_q = amp_q_s2 * amp_q_s2;

      always @(posedge clk) begin
        square_i_s3 <= product_i;
        square_q_s3 <= product_q;
      end

      // Add the low halves, then the high halves with the carry
      assign low_sum  = {1'b0, square_i_s3[HALF_W-1:0]} + {1'b0, square_q_s3[HALF_W-1:0]};

      assign high_sum = high_i_s4 + high_q_s4 + {{(HALF_W - 1) {1'b0}}, carry_s4};

      always @(posedge clk) begin
        low_s4    <= low_sum[HALF_W-1:0];
        carry_s4  <= low_sum[HALF_W];
        high_i_s4 <= square_i_s3[SQ_W-1:HALF_W];
        high_q_s4 <= square_q_s3[SQ_W-1:HALF_W];
        energy_s5 <= {high_sum, low_s4};
      end

      assign out_energy[lane*ENERGY_W+:ENERGY_W] = energy_s5;
    end
  endgenerate

  assign out_valid = valid_q[STAGES-1];
  assign out_word  = word_q[STAGES-1];

endmodule
