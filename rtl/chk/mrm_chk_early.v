// Checker early-lag energy

module mrm_chk_early #(
    parameter integer ENERGY_W = 32,
    parameter integer OFFSET_W = 6,
    parameter integer SUM_W    = ENERGY_W + OFFSET_W
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire                launch,
    input  wire [OFFSET_W-1:0] offset,
    input  wire [OFFSET_W-1:0] early_span,
    input  wire [ENERGY_W-1:0] energy,
    input  wire [         7:0] early_thr,
    output wire [OFFSET_W-1:0] lag_rd,
    input  wire [ENERGY_W-1:0] lag_e,
    output wire                done,
    output reg                 pass,
    output wire [   SUM_W-1:0] sum
);

  localparam integer EARLY_SUM_W = SUM_W;
  localparam integer EARLY_LOW_W = 19;
  localparam integer EARLY_HIGH_W = EARLY_SUM_W - EARLY_LOW_W;
  localparam integer EARLY_CMP_W = EARLY_SUM_W + 4;
  localparam integer HALF_E = ENERGY_W / 2;
  localparam integer RATE_W = ENERGY_W + 8;

  localparam [2:0] EARLY_IDLE = 3'd0;
  localparam [2:0] EARLY_RUN = 3'd1;
  localparam [2:0] EARLY_FLUSH = 3'd2;
  localparam [2:0] EARLY_TEST = 3'd3;
  localparam [2:0] EARLY_DONE = 3'd4;

  reg  [             2:0] early_state_q;

  // Sum early-lag energy
  reg  [    OFFSET_W-1:0] early_left_q;
  reg  [    OFFSET_W-1:0] early_lag_q;
  reg                     early_value_valid_q;
  reg  [    ENERGY_W-1:0] early_value_q;
  reg  [ EARLY_LOW_W-1:0] early_low_q;
  reg  [EARLY_HIGH_W-1:0] early_high_q;
  reg                     early_carry_q;
  reg  [             1:0] early_step_q;
  wire [   EARLY_LOW_W:0] early_low_next;
  wire [ EARLY_SUM_W-1:0] early_sum;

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
      early_step_q        <= 2'd0;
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
          early_step_q  <= 2'd0;
          early_state_q <= EARLY_TEST;
        end
        EARLY_TEST: begin
          early_step_q <= early_step_q + 1'b1;
          if (early_step_q == 2'd3) begin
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

  // Compare 16 x EARLY against EARLY_THR x E[F]
  reg  [     HALF_E+7:0] rate_low_q;
  reg  [     HALF_E+7:0] rate_high_q;
  reg  [     RATE_W-1:0] rate_q;
  wire [     RATE_W-1:0] rate_sum;
  wire [EARLY_CMP_W-1:0] early_diff;
  wire                   early_fits;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   rate_carry;
  wire [EARLY_CMP_W-1:0] early_diff_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rate_low_q  <= energy[HALF_E-1:0] * early_thr;
    rate_high_q <= energy[ENERGY_W-1:HALF_E] * early_thr;
    rate_q      <= rate_sum;
  end

  mrm_chk_add #(
      .WIDTH (RATE_W),
      .SLICES(2)
  ) rate_add (
      .clk      (clk),
      .a        ({rate_high_q, {HALF_E{1'b0}}}),
      .b        ({{HALF_E{1'b0}}, rate_low_q}),
      .carry_in (1'b0),
      .sum      (rate_sum),
      .carry_out(rate_carry)
  );

  assign early_diff = {{(EARLY_CMP_W - EARLY_SUM_W - 4) {1'b0}}, early_sum, 4'b0000};

  // The rate settles four cycles after FETCH, so the result is taken at the
  // fourth test step even when the early span is zero
  mrm_chk_add #(
      .WIDTH (EARLY_CMP_W),
      .SLICES(2)
  ) early_add (
      .clk      (clk),
      .a        ({{(EARLY_CMP_W - RATE_W) {1'b0}}, rate_q}),
      .b        (~early_diff),
      .carry_in (1'b1),
      .sum      (early_diff_sum),
      .carry_out(early_fits)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass <= 1'b0;
    end else if (early_state_q == EARLY_TEST && early_step_q == 2'd3) begin
      pass <= early_fits;
    end
  end

  assign lag_rd = early_lag_q;
  assign done   = early_state_q == EARLY_DONE;
  assign sum    = early_sum;


endmodule
