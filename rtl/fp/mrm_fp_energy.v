// Lag energy lanes

module mrm_fp_energy (
    clk,
    rst_n,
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

  localparam integer AMP_W = 16;
  localparam integer SQ_W = 2 * AMP_W;
  localparam integer HALF_W = MRM_ENERGY_W / 2;
  localparam signed [MRM_CIR_W-1:0] AMP_MAX = 32767;
  localparam signed [MRM_CIR_W-1:0] AMP_MIN = -32768;

  input wire clk;
  input wire rst_n;
  input wire [MRM_D_FP_SHIFT_W-1:0] fp_shift;
  input wire in_valid;
  input wire [WORD_W-1:0] in_word;
  input wire [PAR*MRM_CIR_W-1:0] in_i;
  input wire [PAR*MRM_CIR_W-1:0] in_q;
  output wire out_valid;
  output wire [WORD_W-1:0] out_word;
  output wire [PAR*MRM_ENERGY_W-1:0] out_energy;

  reg [3:0] valid_q;
  reg [WORD_W-1:0] word_s1;
  reg [WORD_W-1:0] word_s2;
  reg [WORD_W-1:0] word_s3;
  reg [WORD_W-1:0] word_s4;

  // Advance the valid and word tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 4'd0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    word_s1 <= in_word;
    word_s2 <= word_s1;
    word_s3 <= word_s2;
    word_s4 <= word_s3;
  end

  genvar lane;
  generate
    for (lane = 0; lane < PAR; lane = lane + 1) begin : g_lane
      wire signed [MRM_CIR_W-1:0] shifted_i;
      wire signed [MRM_CIR_W-1:0] shifted_q;
      reg signed [AMP_W-1:0] amp_i_s1;
      reg signed [AMP_W-1:0] amp_q_s1;
      reg [SQ_W-1:0] square_i_s2;
      reg [SQ_W-1:0] square_q_s2;
      reg [HALF_W-1:0] low_s3;
      reg carry_s3;
      reg [SQ_W-HALF_W-1:0] high_i_s3;
      reg [SQ_W-HALF_W-1:0] high_q_s3;
      reg [MRM_ENERGY_W-1:0] energy_s4;
      wire [HALF_W:0] low_sum;
      wire [HALF_W-1:0] high_sum;
      wire signed [2*AMP_W-1:0] product_i;
      wire signed [2*AMP_W-1:0] product_q;

      assign shifted_i = $signed(in_i[lane*MRM_CIR_W+:MRM_CIR_W]) >>> fp_shift;
      assign shifted_q = $signed(in_q[lane*MRM_CIR_W+:MRM_CIR_W]) >>> fp_shift;

      // Shift and clamp
      always @(posedge clk) begin
        if (shifted_i > AMP_MAX) begin
          amp_i_s1 <= AMP_MAX[AMP_W-1:0];
        end else if (shifted_i < AMP_MIN) begin
          amp_i_s1 <= AMP_MIN[AMP_W-1:0];
        end else begin
          amp_i_s1 <= shifted_i[AMP_W-1:0];
        end
        if (shifted_q > AMP_MAX) begin
          amp_q_s1 <= AMP_MAX[AMP_W-1:0];
        end else if (shifted_q < AMP_MIN) begin
          amp_q_s1 <= AMP_MIN[AMP_W-1:0];
        end else begin
          amp_q_s1 <= shifted_q[AMP_W-1:0];
        end
      end

      // Square
      assign product_i = amp_i_s1 * amp_i_s1;
      assign product_q = amp_q_s1 * amp_q_s1;

      always @(posedge clk) begin
        square_i_s2 <= product_i;
        square_q_s2 <= product_q;
      end

      // Add the low halves, then the high halves with the carry
      assign low_sum  = {1'b0, square_i_s2[HALF_W-1:0]} + {1'b0, square_q_s2[HALF_W-1:0]};

      assign high_sum = high_i_s3 + high_q_s3 + {{(HALF_W - 1) {1'b0}}, carry_s3};

      always @(posedge clk) begin
        low_s3    <= low_sum[HALF_W-1:0];
        carry_s3  <= low_sum[HALF_W];
        high_i_s3 <= square_i_s2[SQ_W-1:HALF_W];
        high_q_s3 <= square_q_s2[SQ_W-1:HALF_W];
        energy_s4 <= {high_sum, low_s3};
      end

      assign out_energy[lane*MRM_ENERGY_W+:MRM_ENERGY_W] = energy_s4;
    end
  endgenerate

  assign out_valid = valid_q[3];
  assign out_word  = word_s4;

endmodule
