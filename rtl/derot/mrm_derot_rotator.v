// Table rotator for one sample

module mrm_derot_rotator (
    clk,
    angle_s3,
    sample_i_s5,
    sample_q_s5,
    rot_i,
    rot_q
);

  `include "mrm_defs.vh"

  localparam integer TABLE_W = MRM_TRIG_W - 1;
  localparam integer PRODUCT_W = MRM_TRIG_W + MRM_ING_W;
  localparam integer SUM_W = PRODUCT_W + 1;
  localparam [MRM_TRIG_W-1:0] QUARTER = 256;
  localparam [SUM_W-1:0] ROUND_HALF = 128;
  localparam integer FRACTION_W = 8;
  localparam integer QUADRANT_W = 2;
  localparam integer OFFSET_W = MRM_TRIG_ADDR_W - QUADRANT_W;

  input wire clk;
  input wire [MRM_TRIG_ADDR_W-1:0] angle_s3;
  input wire [MRM_ING_W-1:0] sample_i_s5;
  input wire [MRM_ING_W-1:0] sample_q_s5;
  output reg [MRM_ROT_W-1:0] rot_i;
  output reg [MRM_ROT_W-1:0] rot_q;

  wire        [QUADRANT_W-1:0] quadrant;
  wire        [  OFFSET_W-1:0] offset;
  wire        [    OFFSET_W:0] mirror;
  wire        [   TABLE_W-1:0] near_value;
  wire        [   TABLE_W-1:0] far_value;

  reg         [QUADRANT_W-1:0] quadrant_s4;
  reg         [   TABLE_W-1:0] near_s4;
  reg         [   TABLE_W-1:0] far_s4;
  reg signed  [MRM_TRIG_W-1:0] cos_s5;
  reg signed  [MRM_TRIG_W-1:0] sin_s5;
  reg signed  [ PRODUCT_W-1:0] ic_s6;
  reg signed  [ PRODUCT_W-1:0] qs_s6;
  reg signed  [ PRODUCT_W-1:0] qc_s6;
  reg signed  [ PRODUCT_W-1:0] is_s6;
  reg signed  [     SUM_W-1:0] sum_i_s7;
  reg signed  [     SUM_W-1:0] sum_q_s7;
  // The result fits ten bits, so the sign bit and fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [     SUM_W-1:0] round_i;
  wire signed [     SUM_W-1:0] round_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Look up C[k] and C[256 - k]
  assign quadrant = angle_s3[MRM_TRIG_ADDR_W-1:OFFSET_W];
  assign offset   = angle_s3[OFFSET_W-1:0];
  assign mirror   = QUARTER - {1'b0, offset};

  mrm_derot_cos_table near_table (
      .index({1'b0, offset}),
      .value(near_value)
  );

  mrm_derot_cos_table far_table (
      .index(mirror),
      .value(far_value)
  );

  always @(posedge clk) begin
    quadrant_s4 <= quadrant;
    near_s4     <= near_value;
    far_s4      <= far_value;
  end

  // Fold the quadrant into signs
  always @(posedge clk) begin
    case (quadrant_s4)
      2'd0: begin
        cos_s5 <= $signed({1'b0, near_s4});
        sin_s5 <= $signed({1'b0, far_s4});
      end
      2'd1: begin
        cos_s5 <= -$signed({1'b0, far_s4});
        sin_s5 <= $signed({1'b0, near_s4});
      end
      2'd2: begin
        cos_s5 <= -$signed({1'b0, near_s4});
        sin_s5 <= -$signed({1'b0, far_s4});
      end
      default: begin
        cos_s5 <= $signed({1'b0, far_s4});
        sin_s5 <= -$signed({1'b0, near_s4});
      end
    endcase
  end

  // Form the products
  always @(posedge clk) begin
    ic_s6 <= $signed(sample_i_s5) * cos_s5;
    qs_s6 <= $signed(sample_q_s5) * sin_s5;
    qc_s6 <= $signed(sample_q_s5) * cos_s5;
    is_s6 <= $signed(sample_i_s5) * sin_s5;
  end

  // Rotate by the negative phase
  always @(posedge clk) begin
    sum_i_s7 <= $signed({ic_s6[PRODUCT_W-1], ic_s6}) + $signed({qs_s6[PRODUCT_W-1], qs_s6});
    sum_q_s7 <= $signed({qc_s6[PRODUCT_W-1], qc_s6}) - $signed({is_s6[PRODUCT_W-1], is_s6});
  end

  // Round and drop the fraction
  assign round_i = sum_i_s7 + $signed(ROUND_HALF);
  assign round_q = sum_q_s7 + $signed(ROUND_HALF);

  always @(posedge clk) begin
    rot_i <= round_i[FRACTION_W+:MRM_ROT_W];
    rot_q <= round_q[FRACTION_W+:MRM_ROT_W];
  end

endmodule
