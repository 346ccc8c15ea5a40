// Checker sliced adder

module mrm_chk_add #(
    parameter integer WIDTH  = 40,
    parameter integer SLICES = 2
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] a,
    input  wire [WIDTH-1:0] b,
    input  wire             carry_in,
    output wire [WIDTH-1:0] sum,
    output wire             carry_out
);

  localparam integer SLICE_WIDTH = (WIDTH + SLICES - 1) / SLICES;

  wire [SLICES:0] carry;

  assign carry[0]  = carry_in;
  assign carry_out = carry[SLICES];

  genvar slice;
  genvar stage;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam integer LOW = slice * SLICE_WIDTH;
      localparam integer SW = (slice == SLICES - 1) ? WIDTH - LOW : SLICE_WIDTH;

      wire [SW-1:0] a_at      [         0:slice];
      wire [SW-1:0] b_at      [         0:slice];
      wire [SW-1:0] sum_at    [0:SLICES-1-slice];
      wire [  SW:0] slice_sum;
      reg  [SW-1:0] sum_q;
      reg           carry_q;

      assign a_at[0] = a[LOW+:SW];
      assign b_at[0] = b[LOW+:SW];

      // Skew operands per slice
      for (stage = 0; stage < slice; stage = stage + 1) begin : g_skew
        reg [SW-1:0] a_q;
        reg [SW-1:0] b_q;

        always @(posedge clk) begin
          a_q <= a_at[stage];
          b_q <= b_at[stage];
        end

        assign a_at[stage+1] = a_q;
        assign b_at[stage+1] = b_q;
      end

      // Add one slice per cycle
      assign slice_sum = {1'b0, a_at[slice]} + {1'b0, b_at[slice]} + {{SW{1'b0}}, carry[slice]};

      always @(posedge clk) begin
        sum_q   <= slice_sum[SW-1:0];
        carry_q <= slice_sum[SW];
      end

      assign carry[slice+1] = carry_q;
      assign sum_at[0] = sum_q;

      // Deskew the result
      for (stage = 0; stage < SLICES - 1 - slice; stage = stage + 1) begin : g_deskew
        reg [SW-1:0] sum_d;

        always @(posedge clk) begin
          sum_d <= sum_at[stage];
        end

        assign sum_at[stage+1] = sum_d;
      end

      assign sum[LOW+:SW] = sum_at[SLICES-1-slice];
    end
  endgenerate

endmodule
