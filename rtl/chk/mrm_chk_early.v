// Checker early-lag energy

module mrm_chk_early #(
    parameter integer ENERGY_W     = 32,
    parameter integer OFFSET_W     = 6,
    parameter integer THR_W        = 8,
    parameter integer SIGNAL_DELAY = 3,
    parameter integer SUM_W        = ENERGY_W + OFFSET_W
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire                launch,
    input  wire [OFFSET_W-1:0] offset,
    input  wire [OFFSET_W-1:0] early_span,
    input  wire [ENERGY_W-1:0] signal,
    input  wire [ENERGY_W-1:0] e_noise,
    input  wire [   THR_W-1:0] early_thr,
    output wire [OFFSET_W-1:0] lag_rd,
    input  wire [ENERGY_W-1:0] lag_e,
    output wire                done,
    output reg                 pass,
    output wire [   SUM_W-1:0] sum
);

  localparam integer EARLY_LOW_W = SUM_W / 2;
  localparam integer EARLY_HIGH_W = SUM_W - EARLY_LOW_W;
  localparam integer SCALE_SHIFT = 4;
  localparam integer COMPARE_W = SUM_W + SCALE_SHIFT;
  localparam integer HALF_E = ENERGY_W / 2;
  localparam integer RATE_W = ENERGY_W + THR_W;
  localparam integer NOISE_PART_W = HALF_E + OFFSET_W;
  localparam integer STATE_W = 3;
  localparam integer ADD_SLICES = 2;
  localparam integer PRODUCT_STAGES = 1;

  // Count the test steps from the adders the compare waits on. With a zero
  // span the test starts three cycles after launch, the rate is registered
  // after the signal, its product and its adder, and the excess after its own
  // adder from step 0. The result is taken one step after the compare settles.
  localparam integer TEST_START = 3;
  localparam integer RATE_STEP = SIGNAL_DELAY + PRODUCT_STAGES + ADD_SLICES + 1 - TEST_START;
  localparam integer EXCESS_STEP = ADD_SLICES + 1;
  localparam integer SETTLE_STEP = ((RATE_STEP > EXCESS_STEP) ? RATE_STEP : EXCESS_STEP) + ADD_SLICES;
  localparam integer LAST_STEP_COUNT = SETTLE_STEP + 1;
  localparam integer STEP_W = $clog2(LAST_STEP_COUNT + 1);
  localparam [STEP_W-1:0] LAST_STEP = LAST_STEP_COUNT[STEP_W-1:0];

  localparam [STATE_W-1:0] EARLY_IDLE = 3'd0;
  localparam [STATE_W-1:0] EARLY_RUN = 3'd1;
  localparam [STATE_W-1:0] EARLY_FLUSH = 3'd2;
  localparam [STATE_W-1:0] EARLY_TEST = 3'd3;
  localparam [STATE_W-1:0] EARLY_DONE = 3'd4;

  reg  [     STATE_W-1:0] early_state_q;

  // Sum early-lag energy
  reg  [    OFFSET_W-1:0] early_left_q;
  reg  [    OFFSET_W-1:0] early_lag_q;
  reg                     early_value_valid_q;
  reg  [    ENERGY_W-1:0] early_value_q;
  reg  [ EARLY_LOW_W-1:0] early_low_q;
  reg  [EARLY_HIGH_W-1:0] early_high_q;
  reg                     early_carry_q;
  reg  [      STEP_W-1:0] early_step_q;
  wire [   EARLY_LOW_W:0] early_low_next;
  wire [       SUM_W-1:0] early_sum;

  assign early_low_next = {1'b0, early_low_q} + {1'b0, early_value_q[EARLY_LOW_W-1:0]};
  assign early_sum = {early_high_q, early_low_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_state_q       <= EARLY_IDLE;
      early_left_q        <= {OFFSET_W{1'b0}};
      early_lag_q         <= {OFFSET_W{1'b0}};
      early_value_valid_q <= 1'b0;
      early_low_q         <= {EARLY_LOW_W{1'b0}};
      early_high_q        <= {EARLY_HIGH_W{1'b0}};
      early_carry_q       <= 1'b0;
      early_step_q        <= {STEP_W{1'b0}};
    end else if (clear) begin
      early_state_q       <= EARLY_IDLE;
      early_value_valid_q <= 1'b0;
      early_low_q         <= {EARLY_LOW_W{1'b0}};
      early_high_q        <= {EARLY_HIGH_W{1'b0}};
      early_carry_q       <= 1'b0;
    end else begin
      early_value_valid_q <= (early_state_q == EARLY_RUN) && (early_left_q != {OFFSET_W{1'b0}});
      if (early_value_valid_q) begin
        early_low_q <= early_low_next[EARLY_LOW_W-1:0];
        early_carry_q <= early_low_next[EARLY_LOW_W];
        early_high_q  <= early_high_q + {{(EARLY_HIGH_W - ENERGY_W + EARLY_LOW_W) {1'b0}},
            early_value_q[ENERGY_W-1:EARLY_LOW_W]} + {{(EARLY_HIGH_W - 1) {1'b0}}, early_carry_q};
      end else if (early_state_q == EARLY_FLUSH) begin
        early_high_q  <= early_high_q + {{(EARLY_HIGH_W - 1) {1'b0}}, early_carry_q};
        early_carry_q <= 1'b0;
      end
      case (early_state_q)
        EARLY_IDLE: begin
          if (launch) begin
            early_left_q  <= early_span;
            early_lag_q   <= offset - 1'b1;
            early_state_q <= EARLY_RUN;
          end
        end
        EARLY_RUN: begin
          if (early_left_q != {OFFSET_W{1'b0}}) begin
            early_left_q <= early_left_q - 1'b1;
            early_lag_q  <= early_lag_q - 1'b1;
          end else if (!early_value_valid_q) begin
            early_state_q <= EARLY_FLUSH;
          end
        end
        EARLY_FLUSH: begin
          early_step_q  <= {STEP_W{1'b0}};
          early_state_q <= EARLY_TEST;
        end
        EARLY_TEST: begin
          early_step_q <= early_step_q + 1'b1;
          if (early_step_q == LAST_STEP) begin
            early_state_q <= EARLY_DONE;
          end
        end
        default: begin
          early_state_q <= early_state_q;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    early_value_q <= lag_e;
  end

  // Scale noise by the span
  reg  [NOISE_PART_W-1:0] noise_low_q;
  reg  [NOISE_PART_W-1:0] noise_high_q;
  wire [       SUM_W-1:0] noise_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    noise_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    noise_low_q  <= e_noise[HALF_E-1:0] * early_span;
    noise_high_q <= e_noise[ENERGY_W-1:HALF_E] * early_span;
  end

  mrm_chk_add #(
      .WIDTH (SUM_W),
      .SLICES(ADD_SLICES)
  ) noise_add (
      .clk      (clk),
      .a        ({noise_high_q, {HALF_E{1'b0}}}),
      .b        ({{(SUM_W - NOISE_PART_W) {1'b0}}, noise_low_q}),
      .carry_in (1'b0),
      .sum      (noise_sum),
      .carry_out(noise_carry)
  );

  // Remove noise, clamped at zero
  reg  [SUM_W-1:0] excess_q;
  wire [SUM_W-1:0] excess_sum;
  wire             excess_positive;

  mrm_chk_add #(
      .WIDTH (SUM_W),
      .SLICES(ADD_SLICES)
  ) excess_add (
      .clk      (clk),
      .a        (early_sum),
      .b        (~noise_sum),
      .carry_in (1'b1),
      .sum      (excess_sum),
      .carry_out(excess_positive)
  );

  always @(posedge clk) begin
    excess_q <= excess_positive ? excess_sum : {SUM_W{1'b0}};
  end

  // Scale signal by the bound
  reg  [HALF_E+THR_W-1:0] rate_low_q;
  reg  [HALF_E+THR_W-1:0] rate_high_q;
  reg  [      RATE_W-1:0] rate_q;
  wire [      RATE_W-1:0] rate_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    rate_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rate_low_q  <= signal[HALF_E-1:0] * early_thr;
    rate_high_q <= signal[ENERGY_W-1:HALF_E] * early_thr;
    rate_q      <= rate_sum;
  end

  mrm_chk_add #(
      .WIDTH (RATE_W),
      .SLICES(ADD_SLICES)
  ) rate_add (
      .clk      (clk),
      .a        ({rate_high_q, {HALF_E{1'b0}}}),
      .b        ({{HALF_E{1'b0}}, rate_low_q}),
      .carry_in (1'b0),
      .sum      (rate_sum),
      .carry_out(rate_carry)
  );

  // Compare excess against the rate
  wire                 early_fits;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COMPARE_W-1:0] compare_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (COMPARE_W),
      .SLICES(ADD_SLICES)
  ) compare_add (
      .clk      (clk),
      .a        ({{(COMPARE_W - RATE_W) {1'b0}}, rate_q}),
      .b        (~{excess_q, {SCALE_SHIFT{1'b0}}}),
      .carry_in (1'b1),
      .sum      (compare_sum),
      .carry_out(early_fits)
  );

  // Take the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass <= 1'b0;
    end else if (early_state_q == EARLY_TEST && early_step_q == LAST_STEP) begin
      pass <= early_fits;
    end
  end

  assign lag_rd = early_lag_q;
  assign done   = early_state_q == EARLY_DONE;
  assign sum    = early_sum;

endmodule
