// First set lag in a range

module mrm_fp_search (
    clk,
    rst_n,
    clear,
    start,
    bitmap,
    low_lag,
    high_lag,
    done,
    found,
    lag
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WMAX = 1024;
  parameter integer LAG_W = 10;

  localparam integer GROUP_W = MRM_FP_BLOCK_LAGS;
  localparam integer GROUP_BITS = MRM_FP_BLOCK_LSB;
  localparam integer GROUPS = WMAX / GROUP_W;
  localparam integer SEL_W = LAG_W - GROUP_BITS;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [WMAX-1:0] bitmap;
  input wire [LAG_W-1:0] low_lag;
  input wire [LAG_W-1:0] high_lag;
  output wire done;
  output wire found;
  output wire [LAG_W-1:0] lag;

  reg [           3:0] step_q;
  reg [     LAG_W-1:0] low_q;
  reg [     LAG_W-1:0] high_q;
  reg [      WMAX-1:0] masked_q;
  reg [    GROUPS-1:0] any_q;
  reg [GROUP_BITS-1:0] first_q  [0:GROUPS-1];
  reg                  found_q;
  reg [     LAG_W-1:0] lag_q;

  function automatic [GROUP_BITS-1:0] first_set;
    input [GROUP_W-1:0] bits;
    integer i;
    begin
      first_set = {GROUP_BITS{1'b0}};
      for (i = GROUP_W - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          first_set = i[GROUP_BITS-1:0];
        end
      end
    end
  endfunction

  function automatic [SEL_W-1:0] first_group;
    input [GROUPS-1:0] bits;
    integer i;
    begin
      first_group = {SEL_W{1'b0}};
      for (i = GROUPS - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          first_group = i[SEL_W-1:0];
        end
      end
    end
  endfunction

  // Step through the stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 4'd0;
    end else if (clear) begin
      step_q <= 4'd0;
    end else begin
      step_q <= {step_q[2:0], start};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      low_q  <= low_lag;
      high_q <= high_lag;
    end
  end

  // Mask the bitmap to the range
  /* verilator lint_off UNSIGNED */
  /* verilator lint_off CMPCONST */
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WMAX; bit_index = bit_index + 1) begin : g_mask
      localparam [LAG_W-1:0] INDEX = bit_index;

      always @(posedge clk) begin
        if (step_q[0]) begin
          masked_q[bit_index] <= bitmap[bit_index] && (INDEX >= low_q) && (INDEX <= high_q);
        end
      end
    end
  endgenerate
  /* verilator lint_on CMPCONST */
  /* verilator lint_on UNSIGNED */

  // Encode each group, then the first group
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      always @(posedge clk) begin
        if (step_q[1]) begin
          any_q[group]   <= |masked_q[group*GROUP_W+:GROUP_W];
          first_q[group] <= first_set(masked_q[group*GROUP_W+:GROUP_W]);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      lag_q   <= {LAG_W{1'b0}};
    end else if (step_q[2]) begin
      found_q <= |any_q;
      lag_q   <= {first_group(any_q), first_q[first_group(any_q)]};
    end
  end

  assign done  = step_q[3];
  assign found = found_q;
  assign lag   = lag_q;

endmodule
