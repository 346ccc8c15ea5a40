// Residual mean

module mrm_sched_resid (
    clk,
    rst_n,
    clear,
    in_valid,
    in_add,
    in_last,
    in_resid,
    n_cir,
    resid_valid,
    resid_q10
);

  `include "mrm_defs.vh"

  localparam integer RESID_IN_W = MRM_FRAC_W;
  localparam integer SLICE_W = 22;
  localparam integer SUM_W = 2 * SLICE_W;
  localparam integer COUNT_W = 15;
  localparam integer DROP_W = RESID_IN_W - MRM_Q10_BITS - 1;
  localparam integer SCALED_W = SUM_W - DROP_W;
  localparam integer WORK_W = 26;
  localparam integer QUOT_W = MRM_Q10_BITS + 1;
  localparam integer STEP_W = 4;
  localparam integer OUT_W = MRM_RESID_W;
  localparam [STEP_W-1:0] LAST_STEP = QUOT_W[STEP_W-1:0] - 1'b1;
  localparam [QUOT_W-1:0] QUOT_OFFSET = 1 << (QUOT_W - 2);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HIGH = 3'd1;
  localparam [2:0] ST_ROUND = 3'd2;
  localparam [2:0] ST_OFFSET = 3'd3;
  localparam [2:0] ST_DIVIDE = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_add;
  input wire in_last;
  input wire [RESID_IN_W-1:0] in_resid;
  input wire [COUNT_W-1:0] n_cir;
  output wire resid_valid;
  output wire [OUT_W-1:0] resid_q10;

  reg  [ SLICE_W-1:0] low_q;
  reg  [ SLICE_W-1:0] high_q;
  reg                 carry_s1;
  reg  [ SLICE_W-1:0] high_addend_s1;
  reg                 valid_s1;
  reg                 last_s1;
  reg  [         2:0] state_q;
  reg  [  WORK_W-1:0] work_q;
  reg  [  WORK_W-1:0] divisor_q;
  reg  [  QUOT_W-1:0] quotient_q;
  reg  [  STEP_W-1:0] step_q;
  wire [   SLICE_W:0] low_sum;
  wire [ SLICE_W-1:0] low_addend;
  wire [SCALED_W-1:0] scaled;
  wire [  WORK_W-1:0] rounded;
  wire [  WORK_W-1:0] trial;

  assign low_addend = in_add ? in_resid[SLICE_W-1:0] : {SLICE_W{1'b0}};
  assign low_sum = {1'b0, low_q} + {1'b0, low_addend};

  // Accumulate the low slice. The high slice follows one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q          <= {SLICE_W{1'b0}};
      carry_s1       <= 1'b0;
      high_addend_s1 <= {SLICE_W{1'b0}};
      valid_s1       <= 1'b0;
      last_s1        <= 1'b0;
    end else if (clear) begin
      low_q          <= {SLICE_W{1'b0}};
      carry_s1       <= 1'b0;
      high_addend_s1 <= {SLICE_W{1'b0}};
      valid_s1       <= 1'b0;
      last_s1        <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      last_s1  <= in_valid && in_last;
      if (in_valid) begin
        low_q <= low_sum[SLICE_W-1:0];
        carry_s1 <= low_sum[SLICE_W];
        high_addend_s1 <= in_add ?
            {{(SUM_W - RESID_IN_W) {in_resid[RESID_IN_W-1]}}, in_resid[RESID_IN_W-1:SLICE_W]} :
            {SLICE_W{1'b0}};
      end
    end
  end

  // Accumulate the high slice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q <= {SLICE_W{1'b0}};
    end else if (clear) begin
      high_q <= {SLICE_W{1'b0}};
    end else if (valid_s1) begin
      high_q <= high_q + high_addend_s1 + {{(SLICE_W - 1) {1'b0}}, carry_s1};
    end
  end

  // Round: floor((floor(RSUM / 2^19) + N) / 2)
  assign scaled = {high_q, low_q[SLICE_W-1:DROP_W]};
  assign rounded = {{(WORK_W - SCALED_W) {scaled[SCALED_W-1]}}, scaled} +
      {{(WORK_W - COUNT_W) {1'b0}}, n_cir};
  assign trial = work_q - divisor_q;

  // Divide by N, eleven quotient bits. The quotient is offset by 512 so that
  // the divider works on unsigned values.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      work_q     <= {WORK_W{1'b0}};
      divisor_q  <= {WORK_W{1'b0}};
      quotient_q <= {QUOT_W{1'b0}};
      step_q     <= {STEP_W{1'b0}};
    end else if (clear) begin
      state_q    <= ST_IDLE;
      quotient_q <= {QUOT_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (last_s1) begin
            state_q <= ST_HIGH;
          end
        end
        ST_HIGH: begin
          state_q <= ST_ROUND;
        end
        ST_ROUND: begin
          work_q  <= {rounded[WORK_W-1], rounded[WORK_W-1:1]};
          state_q <= ST_OFFSET;
        end
        ST_OFFSET: begin
          work_q <= work_q +
              {{(WORK_W - COUNT_W - QUOT_W + 2) {1'b0}}, n_cir, {(QUOT_W - 2) {1'b0}}};
          divisor_q <= {{(WORK_W - COUNT_W - QUOT_W + 1) {1'b0}}, n_cir, {(QUOT_W - 1) {1'b0}}};
          step_q <= {STEP_W{1'b0}};
          state_q <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (!trial[WORK_W-1]) begin
            work_q <= trial;
          end
          quotient_q <= {quotient_q[QUOT_W-2:0], ~trial[WORK_W-1]};
          divisor_q  <= {1'b0, divisor_q[WORK_W-1:1]};
          step_q     <= step_q + 1'b1;
          if (step_q == LAST_STEP) begin
            state_q <= ST_DONE;
          end
        end
        default: begin
          state_q <= state_q;
        end
      endcase
    end
  end

  assign resid_valid = (state_q == ST_DONE);
  assign resid_q10 = {{(OUT_W - QUOT_W) {1'b0}}, quotient_q} - {{(OUT_W - QUOT_W) {1'b0}}, QUOT_OFFSET};

endmodule
