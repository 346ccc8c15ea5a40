// Checker lane accumulators

module mrm_chk_lanes #(
    parameter integer LANES      = 16,
    parameter integer GROUPS     = 4,
    parameter integer SAMPLE_W   = 12,
    parameter integer SUM_W      = 26,
    parameter integer BLOCK_W    = 20,
    parameter integer PE_W       = 16,
    parameter integer ENERGY_W   = 32,
    parameter integer COUNT_W    = 16,
    parameter integer BLOCK_ID_W = 6,
    parameter integer GROUP_W    = $clog2(GROUPS),
    parameter integer LAG_W      = $clog2(LANES * GROUPS)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [              PE_W-1:0] ovr_thr,
    input  wire                          in_valid,
    input  wire [           GROUP_W-1:0] in_group,
    input  wire                          in_neg,
    input  wire                          in_first,
    input  wire                          in_block_start,
    input  wire                          in_block_last,
    input  wire [        BLOCK_ID_W-1:0] in_block_id,
    input  wire                          in_last,
    input  wire [  LANES*2*SAMPLE_W-1:0] in_data,
    output reg                           blk_wr_en,
    output reg  [BLOCK_ID_W+GROUP_W-1:0] blk_wr_addr,
    output wire [   LANES*2*BLOCK_W-1:0] blk_wr_data,
    output reg                           last_done,
    input  wire [             LAG_W-1:0] met_lag,
    output wire [             SUM_W-1:0] met_t_i,
    output wire [             SUM_W-1:0] met_t_q,
    output wire [          ENERGY_W-1:0] met_e,
    output wire [           COUNT_W-1:0] met_cnt,
    input  wire [             LAG_W-1:0] eval_lag,
    output wire [             SUM_W-1:0] eval_t_i,
    output wire [             SUM_W-1:0] eval_t_q,
    output wire [          ENERGY_W-1:0] eval_e,
    output wire [           COUNT_W-1:0] eval_cnt
);

  localparam integer LAGS = LANES * GROUPS;
  localparam integer HALF_W = ENERGY_W / 2;
  localparam integer SQUARE_W = 2 * SAMPLE_W;
  localparam integer PE_SHIFT = SQUARE_W - PE_W;
  localparam signed [SQUARE_W-1:0] PE_ROUND = 1 << (PE_SHIFT - 1);
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};

  // Stage the task fields
  reg                      valid_s1;
  reg  [      GROUP_W-1:0] group_s1;
  reg                      first_s1;
  reg                      block_start_s1;
  reg                      block_last_s1;
  reg  [   BLOCK_ID_W-1:0] block_id_s1;
  reg                      last_s1;

  reg                      valid_s2;
  reg  [      GROUP_W-1:0] group_s2;
  reg                      first_s2;
  reg                      last_s2;

  reg                      valid_s3;
  reg  [      GROUP_W-1:0] group_s3;
  reg                      first_s3;
  reg                      last_s3;

  reg                      valid_s4;
  reg  [      GROUP_W-1:0] group_s4;
  reg                      first_s4;
  reg                      last_s4;

  // Flatten every lag
  wire [   LAGS*SUM_W-1:0] all_sum_i;
  wire [   LAGS*SUM_W-1:0] all_sum_q;
  wire [LAGS*ENERGY_W-1:0] all_energy;
  wire [ LAGS*COUNT_W-1:0] all_count;

  // Register task
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    group_s1       <= in_group;
    first_s1       <= in_first;
    block_start_s1 <= in_block_start;
    block_last_s1  <= in_block_last;
    block_id_s1    <= in_block_id;
    last_s1        <= in_last;
    group_s2       <= group_s1;
    first_s2       <= first_s1;
    last_s2        <= last_s1;
    group_s3       <= group_s2;
    first_s3       <= first_s2;
    last_s3        <= last_s2;
    group_s4       <= group_s3;
    first_s4       <= first_s3;
    last_s4        <= last_s3;
  end

  genvar lane;
  genvar group;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg  [   SUM_W-1:0] sum_i        [0:GROUPS-1];
      reg  [   SUM_W-1:0] sum_q        [0:GROUPS-1];
      reg  [ BLOCK_W-1:0] block_i      [0:GROUPS-1];
      reg  [ BLOCK_W-1:0] block_q      [0:GROUPS-1];
      reg  [  HALF_W-1:0] energy_low   [0:GROUPS-1];
      reg  [  HALF_W-1:0] energy_high  [0:GROUPS-1];
      reg  [ COUNT_W-1:0] over_count   [0:GROUPS-1];

      reg  [SAMPLE_W-1:0] v_i_s1;
      reg  [SAMPLE_W-1:0] v_q_s1;
      wire [   SUM_W-1:0] v_i_wide_s1;
      wire [   SUM_W-1:0] v_q_wide_s1;
      wire [   SUM_W-1:0] next_sum_i;
      wire [   SUM_W-1:0] next_sum_q;
      wire [ BLOCK_W-1:0] next_block_i;
      wire [ BLOCK_W-1:0] next_block_q;
      reg  [SQUARE_W-1:0] square_i_s2;
      reg  [SQUARE_W-1:0] square_q_s2;
      // The low byte is dropped by the energy shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SQUARE_W-1:0] energy_sum;
      /* verilator lint_on UNUSEDSIGNAL */
      reg  [    PE_W-1:0] pe_s3;
      wire [    HALF_W:0] next_low;
      reg                 carry_s4;
      reg                 over_s4;

      // Apply polarity
      always @(posedge clk) begin
        if (in_neg) begin
          v_i_s1 <= -in_data[lane*2*SAMPLE_W+:SAMPLE_W];
          v_q_s1 <= -in_data[lane*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W];
        end else begin
          v_i_s1 <= in_data[lane*2*SAMPLE_W+:SAMPLE_W];
          v_q_s1 <= in_data[lane*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W];
        end
      end

      assign v_i_wide_s1 = {{(SUM_W - SAMPLE_W) {v_i_s1[SAMPLE_W-1]}}, v_i_s1};
      assign v_q_wide_s1 = {{(SUM_W - SAMPLE_W) {v_q_s1[SAMPLE_W-1]}}, v_q_s1};

      // Accumulate coherent and block sums
      assign next_sum_i = (first_s1 ? {SUM_W{1'b0}} : sum_i[group_s1]) + v_i_wide_s1;
      assign next_sum_q = (first_s1 ? {SUM_W{1'b0}} : sum_q[group_s1]) + v_q_wide_s1;
      assign next_block_i = (block_start_s1 ? {BLOCK_W{1'b0}} : block_i[group_s1]) +
          v_i_wide_s1[BLOCK_W-1:0];
      assign next_block_q = (block_start_s1 ? {BLOCK_W{1'b0}} : block_q[group_s1]) +
          v_q_wide_s1[BLOCK_W-1:0];

      always @(posedge clk) begin
        if (valid_s1) begin
          sum_i[group_s1]   <= next_sum_i;
          sum_q[group_s1]   <= next_sum_q;
          block_i[group_s1] <= next_block_i;
          block_q[group_s1] <= next_block_q;
        end
      end

      // Hold the finished block sum
      reg [2*BLOCK_W-1:0] blk_wr_data_q;

      always @(posedge clk) begin
        blk_wr_data_q <= {next_block_q, next_block_i};
      end

      assign blk_wr_data[lane*2*BLOCK_W+:2*BLOCK_W] = blk_wr_data_q;

      // Square both components. The rounding half joins the I square in the
      // multiplier, so the energy stage holds a single add.
      always @(posedge clk) begin
        square_i_s2 <= $signed(v_i_s1) * $signed(v_i_s1) + PE_ROUND;
        square_q_s2 <= $signed(v_q_s1) * $signed(v_q_s1);
      end

      // Form rounded pulse energy
      assign energy_sum = square_i_s2 + square_q_s2;

      always @(posedge clk) begin
        pe_s3 <= energy_sum[PE_SHIFT+:PE_W];
      end

      // Accumulate energy low half
      assign next_low = {1'b0, (first_s3 ? {HALF_W{1'b0}} : energy_low[group_s3])} +
          {{(HALF_W + 1 - PE_W) {1'b0}}, pe_s3};

      always @(posedge clk) begin
        carry_s4 <= next_low[HALF_W];
        over_s4  <= pe_s3 > ovr_thr;
        if (valid_s3) begin
          energy_low[group_s3] <= next_low[HALF_W-1:0];
        end
      end

      // Accumulate high half and count
      always @(posedge clk) begin
        if (valid_s4) begin
          energy_high[group_s4] <= (first_s4 ? {HALF_W{1'b0}} : energy_high[group_s4]) +
              {{(HALF_W - 1) {1'b0}}, carry_s4};
          over_count[group_s4] <= (first_s4 ? {COUNT_W{1'b0}} : over_count[group_s4]) +
              {{(COUNT_W - 1) {1'b0}}, over_s4};
        end
      end

      for (group = 0; group < GROUPS; group = group + 1) begin : g_view
        localparam integer LAG = group * LANES + lane;

        assign all_sum_i[LAG*SUM_W+:SUM_W] = sum_i[group];
        assign all_sum_q[LAG*SUM_W+:SUM_W] = sum_q[group];
        assign all_energy[LAG*ENERGY_W+:ENERGY_W] = {energy_high[group], energy_low[group]};
        assign all_count[LAG*COUNT_W+:COUNT_W] = over_count[group];
      end
    end
  endgenerate

  // Write finished block sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_wr_en <= 1'b0;
    end else begin
      blk_wr_en <= valid_s1 && block_last_s1;
    end
  end

  always @(posedge clk) begin
    blk_wr_addr <= {block_id_s1, group_s1};
  end

  // Flag the last task landed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_done <= 1'b0;
    end else begin
      last_done <= valid_s4 && last_s4 && (group_s4 == LAST_GROUP);
    end
  end

  // Drive the read ports
  assign met_t_i  = all_sum_i[met_lag*SUM_W+:SUM_W];
  assign met_t_q  = all_sum_q[met_lag*SUM_W+:SUM_W];
  assign met_e    = all_energy[met_lag*ENERGY_W+:ENERGY_W];
  assign met_cnt  = all_count[met_lag*COUNT_W+:COUNT_W];
  assign eval_t_i = all_sum_i[eval_lag*SUM_W+:SUM_W];
  assign eval_t_q = all_sum_q[eval_lag*SUM_W+:SUM_W];
  assign eval_e   = all_energy[eval_lag*ENERGY_W+:ENERGY_W];
  assign eval_cnt = all_count[eval_lag*COUNT_W+:COUNT_W];

endmodule
