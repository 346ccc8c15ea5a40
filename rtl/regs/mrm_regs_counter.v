// Event counter

module mrm_regs_counter #(
    parameter INC_W = 1
) (
    clk,
    rst_n,
    inc,
    count
);

  `include "mrm_defs.vh"

  localparam integer HALF_W = MRM_COUNTER_W / 2;
  localparam [HALF_W:0] HALF_RANGE = 1 << HALF_W;

  input wire clk;
  input wire rst_n;
  input wire [INC_W-1:0] inc;
  output wire [MRM_COUNTER_W-1:0] count;

  reg  [HALF_W-1:0] low_q;
  reg  [HALF_W-1:0] high_q;
  wire              carry;

  // Carry into the upper half from a compare on the lower half, so no path
  // holds a 32-bit add and a read never sees the halves out of step.
  assign carry = ({1'b0, low_q} + {{(HALF_W + 1 - INC_W) {1'b0}}, inc}) >= HALF_RANGE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q  <= {HALF_W{1'b0}};
      high_q <= {HALF_W{1'b0}};
    end else begin
      low_q <= low_q + {{(HALF_W - INC_W) {1'b0}}, inc};
      if (carry) begin
        high_q <= high_q + 1'b1;
      end
    end
  end

  assign count = {high_q, low_q};

endmodule
