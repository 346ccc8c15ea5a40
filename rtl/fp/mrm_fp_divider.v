// Fraction divider

module mrm_fp_divider (
    clk,
    rst_n,
    clear,
    start,
    num,
    den,
    done,
    frac
);

  `include "mrm_defs.vh"

  localparam integer VALUE_W = MRM_FP_DA_W;
  localparam integer SLICE_W = VALUE_W / 2;
  localparam integer FRAC_W = MRM_FP_FRAC_W;
  localparam integer QUOT_W = FRAC_W - 1;
  localparam integer BIT_W = 4;
  localparam [QUOT_W-1:0] QUOT_MAX = {QUOT_W{1'b1}};
  localparam [BIT_W-1:0] LAST_BIT = QUOT_W[BIT_W-1:0] - 1'b1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ABS = 3'd1;
  localparam [2:0] ST_RANGE = 3'd2;
  localparam [2:0] ST_DIVIDE = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [VALUE_W-1:0] num;
  input wire [VALUE_W-1:0] den;
  output wire done;
  output wire [FRAC_W-1:0] frac;

  reg  [        2:0] state_q;
  reg                phase_q;
  reg  [  BIT_W-1:0] bit_q;
  reg                negative_q;
  reg                den_ok_q;
  reg  [VALUE_W-1:0] value_q;
  reg  [VALUE_W-1:0] den_q;
  reg  [SLICE_W-1:0] low_q;
  reg                carry_q;
  reg  [ QUOT_W-1:0] quotient_q;
  reg  [ FRAC_W-1:0] frac_q;
  reg                done_q;
  wire [  SLICE_W:0] abs_low;
  wire [SLICE_W-1:0] abs_high;
  wire [  SLICE_W:0] sub_low;
  wire [SLICE_W-1:0] sub_high;
  wire [VALUE_W-1:0] doubled;
  wire [VALUE_W-1:0] operand;
  wire [ FRAC_W-1:0] magnitude;

  // Take the magnitude in two slices
  assign abs_low = negative_q ? {1'b0, ~value_q[SLICE_W-1:0]} + 1'b1 : {1'b0, value_q[SLICE_W-1:0]};
  assign abs_high = (negative_q ? ~value_q[VALUE_W-1:SLICE_W] : value_q[VALUE_W-1:SLICE_W]) +
      {{(SLICE_W - 1) {1'b0}}, carry_q};

  // Subtract DEN in two slices
  assign doubled = {value_q[VALUE_W-2:0], 1'b0};
  assign operand = (state_q == ST_RANGE) ? value_q : doubled;
  assign sub_low = {1'b0, operand[SLICE_W-1:0]} - {1'b0, den_q[SLICE_W-1:0]};
  assign sub_high = operand[VALUE_W-1:SLICE_W] - den_q[VALUE_W-1:SLICE_W] -
      {{(SLICE_W - 1) {1'b0}}, carry_q};

  // Round the extra quotient bit
  assign magnitude = {2'b00, quotient_q[QUOT_W-1:1]} + {{(FRAC_W - 1) {1'b0}}, quotient_q[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      phase_q    <= 1'b0;
      bit_q      <= {BIT_W{1'b0}};
      negative_q <= 1'b0;
      den_ok_q   <= 1'b0;
      value_q    <= {VALUE_W{1'b0}};
      den_q      <= {VALUE_W{1'b0}};
      low_q      <= {SLICE_W{1'b0}};
      carry_q    <= 1'b0;
      quotient_q <= {QUOT_W{1'b0}};
      frac_q     <= {FRAC_W{1'b0}};
    end else if (clear) begin
      state_q <= ST_IDLE;
      phase_q <= 1'b0;
      carry_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            value_q    <= num;
            den_q      <= den;
            negative_q <= num[VALUE_W-1];
            den_ok_q   <= !den[VALUE_W-1] && (den != {VALUE_W{1'b0}});
            phase_q    <= 1'b0;
            carry_q    <= 1'b0;
            quotient_q <= {QUOT_W{1'b0}};
            state_q    <= ST_ABS;
          end
        end
        ST_ABS: begin
          phase_q <= ~phase_q;
          if (!phase_q) begin
            low_q   <= abs_low[SLICE_W-1:0];
            carry_q <= abs_low[SLICE_W];
          end else begin
            value_q <= {abs_high, low_q};
            carry_q <= 1'b0;
            state_q <= den_ok_q ? ST_RANGE : ST_DONE;
          end
        end
        ST_RANGE, ST_DIVIDE: begin
          phase_q <= ~phase_q;
          if (!phase_q) begin
            low_q   <= sub_low[SLICE_W-1:0];
            carry_q <= sub_low[SLICE_W];
          end else begin
            carry_q <= 1'b0;
            if (state_q == ST_RANGE) begin
              // Saturate when |NUM| >= DEN
              if (!sub_high[SLICE_W-1]) begin
                quotient_q <= QUOT_MAX;
                state_q    <= ST_DONE;
              end else begin
                bit_q   <= {BIT_W{1'b0}};
                state_q <= ST_DIVIDE;
              end
            end else begin
              quotient_q <= {quotient_q[QUOT_W-2:0], !sub_high[SLICE_W-1]};
              value_q    <= sub_high[SLICE_W-1] ? doubled : {sub_high, low_q};
              bit_q      <= bit_q + 1'b1;
              if (bit_q == LAST_BIT) begin
                state_q <= ST_DONE;
              end
            end
          end
        end
        ST_DONE: begin
          frac_q  <= negative_q ? -magnitude : magnitude;
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clear) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (state_q == ST_DONE);
    end
  end

  assign done = done_q;
  assign frac = frac_q;

endmodule
