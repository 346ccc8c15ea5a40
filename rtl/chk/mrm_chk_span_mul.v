// Fixed-latency span check multiplier

module mrm_chk_span_mul #(
    parameter integer A_W      = 16,
    parameter integer B_W      = 16,
    parameter integer SIGNED_A = 0,
    parameter integer SIGNED_B = 0,
    parameter integer LATENCY  = 7
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] product
);

  `include "mrm_mul_defs.vh"

  // The multiplier forms one row per bit of its second operand, so the
  // narrower operand goes there
  localparam integer SWAP = (B_W > A_W) ? 1 : 0;
  localparam integer WIDE_W = (SWAP != 0) ? B_W : A_W;
  localparam integer NARROW_W = (SWAP != 0) ? A_W : B_W;
  localparam integer SIGNED_WIDE = (SWAP != 0) ? SIGNED_B : SIGNED_A;
  localparam integer SIGNED_NARROW = (SWAP != 0) ? SIGNED_A : SIGNED_B;
  localparam integer PAD = LATENCY - mrm_mul_latency(WIDE_W, NARROW_W);
  localparam integer WIDTH = A_W + B_W;

  wire [  WIDE_W-1:0] wide;
  wire [NARROW_W-1:0] narrow;
  wire [   WIDTH-1:0] raw;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                raw_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (SWAP != 0) begin : g_swap
      assign wide   = b;
      assign narrow = a;
    end else begin : g_keep
      assign wide   = a;
      assign narrow = b;
    end
  endgenerate

  mrm_chk_mul #(
      .A_W     (WIDE_W),
      .B_W     (NARROW_W),
      .SIGNED_A(SIGNED_WIDE),
      .SIGNED_B(SIGNED_NARROW)
  ) multiplier (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .a        (wide),
      .b        (narrow),
      .out_valid(raw_valid),
      .product  (raw)
  );

  // Pad to the stated latency
  generate
    if (PAD <= 0) begin : g_no_pad
      assign product = raw;
    end else begin : g_pad
      reg [WIDTH-1:0] pad_q[0:PAD-1];
      integer stage;

      always @(posedge clk) begin
        pad_q[0] <= raw;
        for (stage = 1; stage < PAD; stage = stage + 1) begin
          pad_q[stage] <= pad_q[stage-1];
        end
      end

      assign product = pad_q[PAD-1];
    end
  endgenerate

endmodule
