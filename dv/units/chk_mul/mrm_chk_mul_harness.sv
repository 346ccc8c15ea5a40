// Multiplier harness of one width pair

`timescale 1ns / 1ps

module mrm_chk_mul_harness #(
    parameter int A_W       = 16,
    parameter int B_W       = 16,
    parameter int SIGNED_A  = 1,
    parameter int SIGNED_B  = 1,
    parameter int VALID_PCT = 70,
    parameter int SEED      = 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   checks,
    output int   errors
);

  `include "mrm_mul_defs.vh"

  localparam int ProductW = A_W + B_W;
  localparam int Latency = mrm_mul_latency(A_W, B_W);

  logic                in_valid;
  logic [     A_W-1:0] a;
  logic [     B_W-1:0] b;
  logic                out_valid;
  logic [ProductW-1:0] product;

  mrm_chk_mul #(
      .A_W     (A_W),
      .B_W     (B_W),
      .SIGNED_A(SIGNED_A),
      .SIGNED_B(SIGNED_B)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .out_valid(out_valid),
      .product  (product)
  );

  // Expected product by the simulator's own wide multiply
  function automatic logic [ProductW-1:0] expected_product(logic [A_W-1:0] x, logic [B_W-1:0] y);
    logic signed [255:0] wide_x;
    logic signed [255:0] wide_y;
    logic signed [255:0] wide_p;
    wide_x = (SIGNED_A != 0) ? 256'($signed(x)) : 256'(x);
    wide_y = (SIGNED_B != 0) ? 256'($signed(y)) : 256'(y);
    wide_p = wide_x * wide_y;
    return wide_p[ProductW-1:0];
  endfunction

  // Draw an operand, corners a third of the time
  function automatic logic [255:0] operand(int width);
    logic [255:0] value;
    int pick;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    pick  = $urandom_range(0, 14);
    case (pick)
      0: value = '0;
      1: value = '1;
      2: value = 256'(1) << (width - 1);
      3: value = (256'(1) << (width - 1)) - 1;
      4: value = 256'(1);
      5: value = (256'(1) << (width - 1)) + 1;
      default: ;
    endcase
    return value;
  endfunction

  typedef struct {
    int                  due;
    logic [ProductW-1:0] value;
  } result_t;

  result_t pending[$];
  int cycle = 0;
  logic [255:0] draw_a;
  logic [255:0] draw_b;

  initial begin
    void'($urandom(SEED));
    checks = 0;
    errors = 0;
  end

  // Drive operands and keep the expected product
  always @(posedge clk) begin
    cycle <= cycle + 1;
    draw_a = operand(A_W);
    draw_b = operand(B_W);
    in_valid <= rst_n && ($urandom_range(0, 99) < VALID_PCT);
    a <= draw_a[A_W-1:0];
    b <= draw_b[B_W-1:0];
  end

  // Check every product at exactly the latency
  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (in_valid) begin
        result_t entry;
        entry.due   = cycle + Latency;
        entry.value = expected_product(a, b);
        pending.push_back(entry);
      end
      if (out_valid) begin
        checks++;
        if (pending.size() == 0) begin
          errors++;
          $display("ERROR %0dx%0d: out_valid with nothing pending at cycle %0d", A_W, B_W, cycle);
        end else begin
          result_t head;
          head = pending.pop_front();
          if (head.due != cycle || head.value !== product) begin
            errors++;
            if (errors < 10)
              $display(
                  "ERROR %0dx%0d: cycle %0d product %h, expected %h due at %0d",
                  A_W,
                  B_W,
                  cycle,
                  product,
                  head.value,
                  head.due
              );
          end
        end
      end else if (pending.size() != 0 && pending[0].due <= cycle) begin
        errors++;
        $display("ERROR %0dx%0d: product due at %0d missing", A_W, B_W, pending[0].due);
        void'(pending.pop_front());
      end
    end
  end

endmodule
