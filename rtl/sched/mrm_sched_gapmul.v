// Gap step multiplier

module mrm_sched_gapmul (
    clk,
    rst_n,
    start,
    ratio,
    base_step,
    gap0,
    gap1,
    gap2,
    ready,
    gap_step0,
    gap_step1,
    gap_step2
);

  `include "mrm_defs.vh"

  localparam integer RATIO_W = 31;
  localparam integer SLICE_W = MRM_POS_W / 2;
  localparam integer GAPS = 3;
  localparam integer ITER_W = 4;
  localparam [ITER_W-1:0] LAST_ITER = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [RATIO_W-1:0] ratio;
  input wire [MRM_POS_W-1:0] base_step;
  input wire [MRM_D_GAP_W-1:0] gap0;
  input wire [MRM_D_GAP_W-1:0] gap1;
  input wire [MRM_D_GAP_W-1:0] gap2;
  output wire ready;
  output wire [MRM_POS_W-1:0] gap_step0;
  output wire [MRM_POS_W-1:0] gap_step1;
  output wire [MRM_POS_W-1:0] gap_step2;

  reg                   busy_q;
  reg                   ready_q;
  reg                   half_q;
  reg [     ITER_W-1:0] iter_q;
  reg [  MRM_POS_W-1:0] multiplicand_q;
  reg [    SLICE_W-1:0] low_q          [0:GAPS-1];
  reg [    SLICE_W-1:0] high_q         [0:GAPS-1];
  reg [       GAPS-1:0] carry_q;
  reg [       GAPS-1:0] take_q;
  reg [MRM_D_GAP_W-1:0] gap_q          [0:GAPS-1];

  // Sequence the iterations. Each takes two cycles so that the 50-bit sums
  // are two 25-bit slices with a registered carry, and the three products
  // share one shifted multiplicand.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      ready_q        <= 1'b0;
      half_q         <= 1'b0;
      iter_q         <= {ITER_W{1'b0}};
      multiplicand_q <= {MRM_POS_W{1'b0}};
    end else if (start) begin
      busy_q         <= 1'b1;
      ready_q        <= 1'b0;
      half_q         <= 1'b0;
      iter_q         <= {ITER_W{1'b0}};
      multiplicand_q <= {{(MRM_POS_W - RATIO_W - 1) {1'b0}}, ratio, 1'b0};
    end else if (busy_q) begin
      half_q <= ~half_q;
      if (half_q) begin
        iter_q         <= iter_q + 1'b1;
        multiplicand_q <= {multiplicand_q[MRM_POS_W-2:0], 1'b0};
        if (iter_q == LAST_ITER) begin
          busy_q  <= 1'b0;
          ready_q <= 1'b1;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < GAPS; g = g + 1) begin : g_gap
      wire [MRM_D_GAP_W-1:0] gap_in;
      wire [      SLICE_W:0] low_sum;
      wire [    SLICE_W-1:0] high_addend;

      assign gap_in = (g == 0) ? gap0 : (g == 1) ? gap1 : gap2;
      assign low_sum = {1'b0, low_q[g]} + {1'b0, multiplicand_q[SLICE_W-1:0]};
      assign high_addend = take_q[g] ? multiplicand_q[MRM_POS_W-1:SLICE_W] : {SLICE_W{1'b0}};

      // Add the low slice, then the high slice with its carry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          low_q[g]   <= {SLICE_W{1'b0}};
          high_q[g]  <= {SLICE_W{1'b0}};
          carry_q[g] <= 1'b0;
          take_q[g]  <= 1'b0;
          gap_q[g]   <= {MRM_D_GAP_W{1'b0}};
        end else if (start) begin
          low_q[g]   <= base_step[SLICE_W-1:0];
          high_q[g]  <= base_step[MRM_POS_W-1:SLICE_W];
          carry_q[g] <= 1'b0;
          take_q[g]  <= 1'b0;
          gap_q[g]   <= gap_in;
        end else if (busy_q) begin
          if (!half_q) begin
            take_q[g] <= gap_q[g][0];
            if (gap_q[g][0]) begin
              low_q[g]   <= low_sum[SLICE_W-1:0];
              carry_q[g] <= low_sum[SLICE_W];
            end else begin
              carry_q[g] <= 1'b0;
            end
          end else begin
            high_q[g] <= high_q[g] + high_addend + {{(SLICE_W - 1) {1'b0}}, carry_q[g]};
            gap_q[g]  <= {1'b0, gap_q[g][MRM_D_GAP_W-1:1]};
          end
        end
      end
    end
  endgenerate

  assign ready     = ready_q;
  assign gap_step0 = {high_q[0], low_q[0]};
  assign gap_step1 = {high_q[1], low_q[1]};
  assign gap_step2 = {high_q[2], low_q[2]};

endmodule
