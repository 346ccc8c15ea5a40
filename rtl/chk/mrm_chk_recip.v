// Reciprocal of the checked pulse count

module mrm_chk_recip (
    clk,
    rst_n,
    start,
    abort,
    count,
    valid,
    recip,
    count_len
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = MRM_CHECKED_W;
  localparam integer STEPS = MRM_RECIP_W;
  localparam integer STEP_W = $clog2(STEPS + 1);
  localparam integer DIVIDEND_W = MRM_RECIP_BITS + COUNT_W + 1;
  localparam integer REM_W = COUNT_W + 1;
  localparam [STEP_W-1:0] LAST_STEP = STEPS[STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire abort;
  input wire [COUNT_W-1:0] count;
  output reg valid;
  output reg [MRM_RECIP_W-1:0] recip;
  output reg [MRM_COUNT_LEN_W-1:0] count_len;

  // Find the bit length of N
  function [MRM_COUNT_LEN_W-1:0] bit_length;
    input [COUNT_W-1:0] value;
    integer index;
    begin
      bit_length = {MRM_COUNT_LEN_W{1'b0}};
      for (index = 0; index < COUNT_W; index = index + 1) begin
        if (value[index]) begin
          bit_length = index[MRM_COUNT_LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Form 2^(14 + L) + N / 2, whose terms share no bit
  wire [MRM_COUNT_LEN_W-1:0] length;
  wire [     DIVIDEND_W-1:0] dividend;

  assign length = bit_length(count);
  assign dividend = ({{(DIVIDEND_W - 1) {1'b0}}, 1'b1} << (MRM_RECIP_BITS + {27'd0, length})) |
      {{(DIVIDEND_W - COUNT_W + 1) {1'b0}}, count[COUNT_W-1:1]};

  // Divide by shift and subtract, one quotient bit per cycle
  reg  [ STEP_W-1:0] step_q;
  reg                busy_q;
  // The remainder stays below N, so its top bit is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  REM_W-1:0] rem_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  STEPS-1:0] low_q;
  reg  [COUNT_W-1:0] divisor_q;
  wire [  REM_W-1:0] shifted;
  wire [    REM_W:0] trial;

  assign shifted = {rem_q[REM_W-2:0], low_q[STEPS-1]};
  assign trial   = {1'b0, shifted} - {2'b00, divisor_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q    <= {STEP_W{1'b0}};
      busy_q    <= 1'b0;
      valid     <= 1'b0;
      recip     <= {MRM_RECIP_W{1'b0}};
      count_len <= {MRM_COUNT_LEN_W{1'b0}};
    end else if (abort) begin
      busy_q <= 1'b0;
      valid  <= 1'b0;
    end else if (start) begin
      step_q    <= {STEP_W{1'b0}};
      busy_q    <= 1'b1;
      valid     <= 1'b0;
      count_len <= length;
    end else if (busy_q) begin
      step_q <= step_q + 1'b1;
      recip  <= {recip[MRM_RECIP_W-2:0], !trial[REM_W]};
      if (step_q == LAST_STEP - 1'b1) begin
        busy_q <= 1'b0;
        valid  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      divisor_q <= count;
      rem_q     <= {{(REM_W - DIVIDEND_W + STEPS) {1'b0}}, dividend[DIVIDEND_W-1:STEPS]};
      low_q     <= dividend[STEPS-1:0];
    end else if (busy_q) begin
      rem_q <= trial[REM_W] ? shifted : trial[REM_W-1:0];
      low_q <= {low_q[STEPS-2:0], 1'b0};
    end
  end

endmodule
