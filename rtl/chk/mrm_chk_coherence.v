// Checker coherence test

module mrm_chk_coherence #(
    parameter integer SUM_W    = 26,
    parameter integer ENERGY_W = 32,
    parameter integer COUNT_W  = 16,
    parameter integer THR_W    = 8
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    input  wire [   SUM_W-1:0] t_i,
    input  wire [   SUM_W-1:0] t_q,
    input  wire [ENERGY_W-1:0] signal,
    input  wire [ COUNT_W-1:0] count,
    input  wire [   THR_W-1:0] coh_thr,
    input  wire [ENERGY_W-1:0] e_floor,
    output wire                out_valid,
    output wire                out_pass
);

  localparam integer HALF_SUM = SUM_W / 2;
  localparam integer HALF_E = ENERGY_W / 2;
  localparam integer SCALE_W = THR_W + COUNT_W;
  localparam integer HALF_SCALE = SCALE_W / 2;
  localparam integer PART_W = 2 * HALF_SUM;
  localparam integer RATE_W = HALF_SCALE + HALF_E;
  localparam integer GUARD_W = 2;
  localparam integer WIDE_W = SCALE_W + ENERGY_W + GUARD_W;
  localparam integer ADD_SLICES = 3;
  localparam integer LATENCY = 4 + 2 * ADD_SLICES;

  reg [ LATENCY-1:0] valid_pipe;
  reg [ LATENCY-2:0] floor_pipe;

  // Take magnitudes and scale
  reg [   SUM_W-1:0] mag_i_s1;
  reg [   SUM_W-1:0] mag_q_s1;
  reg [ SCALE_W-1:0] scale_s1;
  reg [ENERGY_W-1:0] signal_s1;
  reg                high_gt_s1;
  reg                high_eq_s1;
  reg                low_gt_s1;

  always @(posedge clk) begin
    mag_i_s1   <= t_i[SUM_W-1] ? -t_i : t_i;
    mag_q_s1   <= t_q[SUM_W-1] ? -t_q : t_q;
    scale_s1   <= coh_thr * count;
    signal_s1  <= signal;
    high_gt_s1 <= signal[ENERGY_W-1:HALF_E] > e_floor[ENERGY_W-1:HALF_E];
    high_eq_s1 <= signal[ENERGY_W-1:HALF_E] == e_floor[ENERGY_W-1:HALF_E];
    low_gt_s1  <= signal[HALF_E-1:0] > e_floor[HALF_E-1:0];
  end

  // Form partial products
  reg [PART_W-1:0] i_low_low_s2;
  reg [PART_W-1:0] i_low_high_s2;
  reg [PART_W-1:0] i_high_high_s2;
  reg [PART_W-1:0] q_low_low_s2;
  reg [PART_W-1:0] q_low_high_s2;
  reg [PART_W-1:0] q_high_high_s2;
  reg [RATE_W-1:0] rate_00_s2;
  reg [RATE_W-1:0] rate_01_s2;
  reg [RATE_W-1:0] rate_10_s2;
  reg [RATE_W-1:0] rate_11_s2;

  always @(posedge clk) begin
    i_low_low_s2   <= mag_i_s1[HALF_SUM-1:0] * mag_i_s1[HALF_SUM-1:0];
    i_low_high_s2  <= mag_i_s1[HALF_SUM-1:0] * mag_i_s1[SUM_W-1:HALF_SUM];
    i_high_high_s2 <= mag_i_s1[SUM_W-1:HALF_SUM] * mag_i_s1[SUM_W-1:HALF_SUM];
    q_low_low_s2   <= mag_q_s1[HALF_SUM-1:0] * mag_q_s1[HALF_SUM-1:0];
    q_low_high_s2  <= mag_q_s1[HALF_SUM-1:0] * mag_q_s1[SUM_W-1:HALF_SUM];
    q_high_high_s2 <= mag_q_s1[SUM_W-1:HALF_SUM] * mag_q_s1[SUM_W-1:HALF_SUM];
    rate_00_s2     <= scale_s1[HALF_SCALE-1:0] * signal_s1[HALF_E-1:0];
    rate_01_s2     <= scale_s1[HALF_SCALE-1:0] * signal_s1[ENERGY_W-1:HALF_E];
    rate_10_s2     <= scale_s1[SCALE_W-1:HALF_SCALE] * signal_s1[HALF_E-1:0];
    rate_11_s2     <= scale_s1[SCALE_W-1:HALF_SCALE] * signal_s1[ENERGY_W-1:HALF_E];
  end

  // Sum square columns
  wire [WIDE_W-1:0] rate_row_0;
  wire [WIDE_W-1:0] rate_row_1;
  wire [WIDE_W-1:0] rate_row_2;
  wire [WIDE_W-1:0] rate_row_3;
  wire [WIDE_W-1:0] rate_save_1;
  wire [WIDE_W-1:0] rate_carry_1;
  wire [WIDE_W-1:0] rate_save_2;
  wire [WIDE_W-1:0] rate_carry_2;
  reg  [  PART_W:0] low_s3;
  reg  [  PART_W:0] middle_s3;
  reg  [  PART_W:0] high_s3;
  reg  [WIDE_W-1:0] rate_save_s3;
  reg  [WIDE_W-1:0] rate_carry_s3;

  assign rate_row_0 = {{(WIDE_W - RATE_W) {1'b0}}, rate_00_s2};
  assign rate_row_1 = {{(WIDE_W - RATE_W - HALF_E) {1'b0}}, rate_01_s2, {HALF_E{1'b0}}};
  assign rate_row_2 = {{(WIDE_W - RATE_W - HALF_SCALE) {1'b0}}, rate_10_s2, {HALF_SCALE{1'b0}}};
  assign rate_row_3 = {
    {(WIDE_W - RATE_W - HALF_SCALE - HALF_E) {1'b0}}, rate_11_s2, {(HALF_SCALE + HALF_E) {1'b0}}
  };

  // Compress rate rows
  assign rate_save_1 = rate_row_0 ^ rate_row_1 ^ rate_row_2;
  assign rate_carry_1 = {
    ((rate_row_0[WIDE_W-2:0] & rate_row_1[WIDE_W-2:0]) |
     (rate_row_0[WIDE_W-2:0] & rate_row_2[WIDE_W-2:0]) |
     (rate_row_1[WIDE_W-2:0] & rate_row_2[WIDE_W-2:0])),
    1'b0
  };
  assign rate_save_2 = rate_save_1 ^ rate_carry_1 ^ rate_row_3;
  assign rate_carry_2 = {
    ((rate_save_1[WIDE_W-2:0] & rate_carry_1[WIDE_W-2:0]) |
     (rate_save_1[WIDE_W-2:0] & rate_row_3[WIDE_W-2:0]) |
     (rate_carry_1[WIDE_W-2:0] & rate_row_3[WIDE_W-2:0])),
    1'b0
  };

  always @(posedge clk) begin
    low_s3        <= {1'b0, i_low_low_s2} + {1'b0, q_low_low_s2};
    middle_s3     <= {1'b0, i_low_high_s2} + {1'b0, q_low_high_s2};
    high_s3       <= {1'b0, i_high_high_s2} + {1'b0, q_high_high_s2};
    rate_save_s3  <= rate_save_2;
    rate_carry_s3 <= rate_carry_2;
  end

  // Compress square rows
  wire [WIDE_W-1:0] power_row_0;
  wire [WIDE_W-1:0] power_row_1;
  wire [WIDE_W-1:0] power_row_2;
  reg  [WIDE_W-1:0] power_save_s4;
  reg  [WIDE_W-1:0] power_carry_s4;
  reg  [WIDE_W-1:0] rate_save_s4;
  reg  [WIDE_W-1:0] rate_carry_s4;

  assign power_row_0 = {{(WIDE_W - PART_W - 1) {1'b0}}, low_s3};
  assign power_row_1 = {
    {(WIDE_W - PART_W - 2 - HALF_SUM) {1'b0}}, middle_s3, {(HALF_SUM + 1) {1'b0}}
  };
  assign power_row_2 = {
    {(WIDE_W - PART_W - 1 - 2 * HALF_SUM) {1'b0}}, high_s3, {(2 * HALF_SUM) {1'b0}}
  };

  always @(posedge clk) begin
    power_save_s4 <= power_row_0 ^ power_row_1 ^ power_row_2;
    power_carry_s4 <= {
      ((power_row_0[WIDE_W-2:0] & power_row_1[WIDE_W-2:0]) |
       (power_row_0[WIDE_W-2:0] & power_row_2[WIDE_W-2:0]) |
       (power_row_1[WIDE_W-2:0] & power_row_2[WIDE_W-2:0])),
      1'b0
    };
    rate_save_s4 <= rate_save_s3;
    rate_carry_s4 <= rate_carry_s3;
  end

  // Resolve both sides. Both fit the width, so only the compare carry is used.
  wire [WIDE_W-1:0] power_sum;
  wire [WIDE_W-1:0] rate_sum;
  wire              not_below;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] compare_sum;
  wire              power_carry;
  wire              rate_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(ADD_SLICES)
  ) power_add (
      .clk      (clk),
      .a        (power_save_s4),
      .b        (power_carry_s4),
      .carry_in (1'b0),
      .sum      (power_sum),
      .carry_out(power_carry)
  );

  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(ADD_SLICES)
  ) rate_add (
      .clk      (clk),
      .a        (rate_save_s4),
      .b        (rate_carry_s4),
      .carry_in (1'b0),
      .sum      (rate_sum),
      .carry_out(rate_carry)
  );

  // Compare power against rate
  mrm_chk_add #(
      .WIDTH (WIDE_W),
      .SLICES(ADD_SLICES)
  ) compare_add (
      .clk      (clk),
      .a        (power_sum),
      .b        (~rate_sum),
      .carry_in (1'b1),
      .sum      (compare_sum),
      .carry_out(not_below)
  );

  // Track valid and floor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LATENCY{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    floor_pipe <= {floor_pipe[LATENCY-3:0], high_gt_s1 || (high_eq_s1 && low_gt_s1)};
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_pass  = floor_pipe[LATENCY-2] && not_below;

endmodule
