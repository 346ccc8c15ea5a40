// Sample timestamp counter

module mrm_ingress_ts #(
    parameter integer SLICE_W = 16
) (
    clk,
    rst_n,
    ts
);

  `include "mrm_defs.vh"

  input wire clk;
  input wire rst_n;
  output wire [MRM_TS_W-1:0] ts;

  localparam integer SLICES = MRM_TS_W / SLICE_W;
  localparam [SLICE_W:0] STEP = 2;

  reg  [SLICE_W-1:0] slice_q  [0:SLICES-1];
  reg                carry_q  [0:SLICES-1];
  wire [  SLICE_W:0] slice_sum[0:SLICES-1];

  genvar s;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      // Add two in slice 0, the carry elsewhere
      if (s == 0) begin : g_low
        assign slice_sum[s] = {1'b0, slice_q[s]} + STEP;
      end else begin : g_high
        assign slice_sum[s] = {1'b0, slice_q[s]} + carry_q[s-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slice_q[s] <= {SLICE_W{1'b0}};
          carry_q[s] <= 1'b0;
        end else begin
          slice_q[s] <= slice_sum[s][SLICE_W-1:0];
          carry_q[s] <= slice_sum[s][SLICE_W];
        end
      end

      // Deskew so every slice shows the same count. The output runs SLICES - 1
      // cycles behind the low slice, so a user holds its inputs SLICES - 2
      // cycles after their first register to meet timestamp 2c at clock c.
      if (s == SLICES - 1) begin : g_top
        assign ts[s*SLICE_W+:SLICE_W] = slice_q[s];
      end else begin : g_delay
        localparam integer DEPTH = SLICES - 1 - s;
        reg [SLICE_W-1:0] delay_q[0:DEPTH-1];
        integer d;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            for (d = 0; d < DEPTH; d = d + 1) begin
              delay_q[d] <= {SLICE_W{1'b0}};
            end
          end else begin
            delay_q[0] <= slice_q[s];
            for (d = 1; d < DEPTH; d = d + 1) begin
              delay_q[d] <= delay_q[d-1];
            end
          end
        end

        assign ts[s*SLICE_W+:SLICE_W] = delay_q[DEPTH-1];
      end
    end
  endgenerate

endmodule
