// Checker metric evaluation

module mrm_chk_eval #(
    parameter integer LANES      = 16,
    parameter integer GROUPS     = 4,
    parameter integer BLOCKS     = 64,
    parameter integer SUM_W      = 26,
    parameter integer BLOCK_W    = 20,
    parameter integer ENERGY_W   = 32,
    parameter integer COUNT_W    = 16,
    parameter integer LAG_W      = 11,
    parameter integer THR_W      = 8,
    parameter integer TOL_W      = 2,
    parameter integer REASON_W   = 6,
    parameter integer OFFSET_W   = $clog2(LANES * GROUPS),
    parameter integer BLK_ADDR_W = $clog2(BLOCKS * GROUPS),
    parameter integer TALLY_W    = $clog2(BLOCKS + 1)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       abort,
    input  wire                       no_path,
    input  wire [          LAG_W-1:0] first_lag,
    input  wire [          LAG_W-1:0] base,
    input  wire [        COUNT_W-1:0] checked,
    input  wire [       OFFSET_W-1:0] early_span,
    input  wire [          THR_W-1:0] coh_thr,
    input  wire [       ENERGY_W-1:0] e_floor,
    input  wire [       ENERGY_W-1:0] e_noise,
    input  wire [          TOL_W-1:0] pha_tol,
    input  wire [        TALLY_W-1:0] pha_min,
    input  wire [          THR_W-1:0] disp_hi,
    input  wire [          THR_W-1:0] disp_lo,
    input  wire [        TALLY_W-1:0] disp_max,
    input  wire [          THR_W-1:0] early_thr,
    input  wire [        COUNT_W-1:0] ovr_max,
    output wire [       OFFSET_W-1:0] lag_rd,
    input  wire [          SUM_W-1:0] lag_t_i,
    input  wire [          SUM_W-1:0] lag_t_q,
    input  wire [       ENERGY_W-1:0] lag_e,
    input  wire [        COUNT_W-1:0] lag_cnt,
    output wire                       blk_rd_en,
    output wire [     BLK_ADDR_W-1:0] blk_rd_addr,
    input  wire [LANES*2*BLOCK_W-1:0] blk_rd_data,
    output reg                        done,
    output reg  [       REASON_W-1:0] reason,
    output reg  [       ENERGY_W-1:0] e_fp,
    output reg  [       ENERGY_W-1:0] early,
    output reg  [        TALLY_W-1:0] agree,
    output reg  [        TALLY_W-1:0] disp,
    output reg  [        COUNT_W-1:0] cnt,
    output reg  [          SUM_W-1:0] t_i,
    output reg  [          SUM_W-1:0] t_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CS_W = BLOCK_W - 4;
  localparam integer POWER_W = 2 * CS_W;
  localparam integer LIMIT_W = POWER_W + 8;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer BLOCK_ID_W = $clog2(BLOCKS);
  localparam integer LENGTH_W = $clog2(SUM_W + 1);
  localparam integer SHIFT_W = LENGTH_W;
  localparam integer POWER_SUM_W = POWER_W + BLOCK_ID_W;
  localparam integer POWER_LOW_W = POWER_SUM_W / 2;
  localparam integer POWER_HIGH_W = POWER_SUM_W - POWER_LOW_W;
  localparam integer MEAN_W = POWER_SUM_W - BLOCK_ID_W;
  localparam integer HALF_MEAN = MEAN_W / 2;
  localparam integer EARLY_SUM_W = ENERGY_W + OFFSET_W;
  localparam [TALLY_W-1:0] LAST_BLOCK = BLOCKS[TALLY_W-1:0] - 1'b1;
  localparam [LENGTH_W-1:0] TS_BITS = CS_W[LENGTH_W-1:0] - 1'b1;

  localparam integer STATE_W = 4;
  localparam integer SIGNAL_SLICES = 2;
  localparam integer LIMIT_SLICES = 2;
  localparam integer SIGNAL_DELAY = SIGNAL_SLICES + 1;

  // Count the preparation and scale steps from the stages they wait on. The
  // shift is registered at step 0. The scale folds the last energy carry at
  // step 0 and registers the mean's products at step 1, then the limit adders
  // take LIMIT_SLICES more.
  localparam integer SHIFT_STAGES = 1;
  localparam integer CARRY_STAGES = 1;
  localparam integer PRODUCT_STAGES = 1;
  localparam integer PREP_STEPS = SHIFT_STAGES;
  localparam integer SCALE_STEPS = CARRY_STAGES + PRODUCT_STAGES + LIMIT_SLICES;
  localparam integer STEP_W = $clog2(SCALE_STEPS + 1);
  localparam [STEP_W-1:0] PREP_LAST = PREP_STEPS[STEP_W-1:0];
  localparam [STEP_W-1:0] SCALE_LAST = SCALE_STEPS[STEP_W-1:0];
  localparam [REASON_W-1:0] OUTSIDE_REASON = 1 << MRM_RSN_OUTSIDE;

  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_LOCATE = 4'd1;
  localparam [STATE_W-1:0] ST_FETCH = 4'd2;
  localparam [STATE_W-1:0] ST_PREP = 4'd3;
  localparam [STATE_W-1:0] ST_PASS1 = 4'd4;
  localparam [STATE_W-1:0] ST_SCALE = 4'd5;
  localparam [STATE_W-1:0] ST_PASS2 = 4'd6;
  localparam [STATE_W-1:0] ST_WAIT = 4'd7;
  localparam [STATE_W-1:0] ST_FINISH = 4'd8;

  reg  [ STATE_W-1:0] state_q;
  reg  [  STEP_W-1:0] step_q;
  reg  [     LAG_W:0] offset_q;
  reg                 no_path_q;
  reg                 outside_q;
  reg  [ TALLY_W-1:0] issue_q;
  reg  [ TALLY_W-1:0] result_q;
  reg  [ TALLY_W-1:0] agree_q;
  reg  [ TALLY_W-1:0] disp_q;
  reg                 issue_active_q;

  // Hold first-path values
  reg  [   SUM_W-1:0] fp_t_i_q;
  reg  [   SUM_W-1:0] fp_t_q_q;
  reg  [ENERGY_W-1:0] fp_e_q;
  reg  [ COUNT_W-1:0] fp_cnt_q;

  wire [OFFSET_W-1:0] offset_low;
  wire                outside;

  assign offset_low = offset_q[OFFSET_W-1:0];
  assign outside = offset_q[LAG_W] || (offset_q[LAG_W-1:OFFSET_W] != {(LAG_W - OFFSET_W) {1'b0}}) ||
      (offset_low < early_span);

  // Sequence the evaluation
  wire blocks_valid;
  wire blocks_agree;
  wire [POWER_W-1:0] blocks_power;
  wire blocks_high;
  wire blocks_low;
  wire last_result;
  wire coherence_valid;
  wire coherence_pass;
  reg coherence_done_q;
  reg coherence_pass_q;
  wire [OFFSET_W-1:0] early_lag;
  wire early_done;
  wire early_pass;
  wire [EARLY_SUM_W-1:0] early_sum;

  assign last_result = blocks_valid && (result_q == LAST_BLOCK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      step_q         <= {STEP_W{1'b0}};
      offset_q       <= {(LAG_W + 1) {1'b0}};
      no_path_q      <= 1'b0;
      outside_q      <= 1'b0;
      issue_q        <= {TALLY_W{1'b0}};
      result_q       <= {TALLY_W{1'b0}};
      issue_active_q <= 1'b0;
    end else if (abort) begin
      state_q        <= ST_IDLE;
      issue_active_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            offset_q  <= {1'b0, first_lag} - {1'b0, base};
            no_path_q <= no_path;
            outside_q <= 1'b0;
            state_q   <= ST_LOCATE;
          end
        end
        ST_LOCATE: begin
          if (no_path_q) begin
            state_q <= ST_FINISH;
          end else if (outside) begin
            outside_q <= 1'b1;
            state_q   <= ST_FINISH;
          end else begin
            state_q <= ST_FETCH;
          end
        end
        ST_FETCH: begin
          step_q  <= {STEP_W{1'b0}};
          state_q <= ST_PREP;
        end
        ST_PREP: begin
          step_q <= step_q + 1'b1;
          if (step_q == PREP_LAST) begin
            issue_q        <= {TALLY_W{1'b0}};
            result_q       <= {TALLY_W{1'b0}};
            issue_active_q <= 1'b1;
            state_q        <= ST_PASS1;
          end
        end
        ST_PASS1, ST_PASS2: begin
          if (issue_active_q) begin
            issue_q <= issue_q + 1'b1;
            if (issue_q == LAST_BLOCK) begin
              issue_active_q <= 1'b0;
            end
          end
          if (blocks_valid) begin
            result_q <= result_q + 1'b1;
          end
          if (last_result) begin
            step_q  <= {STEP_W{1'b0}};
            state_q <= (state_q == ST_PASS1) ? ST_SCALE : ST_WAIT;
          end
        end
        ST_SCALE: begin
          step_q <= step_q + 1'b1;
          if (step_q == SCALE_LAST) begin
            issue_q        <= {TALLY_W{1'b0}};
            result_q       <= {TALLY_W{1'b0}};
            issue_active_q <= 1'b1;
            state_q        <= ST_PASS2;
          end
        end
        ST_WAIT: begin
          if (coherence_done_q && early_done) begin
            state_q <= ST_FINISH;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Capture the first-path lag
  always @(posedge clk) begin
    if (state_q == ST_LOCATE) begin
      fp_t_i_q <= lag_t_i;
      fp_t_q_q <= lag_t_q;
      fp_e_q   <= lag_e;
      fp_cnt_q <= lag_cnt;
    end
  end

  // Remove noise, clamped at zero
  reg  [SIGNAL_DELAY-1:0] signal_pipe_q;
  reg  [    ENERGY_W-1:0] signal_q;
  wire [    ENERGY_W-1:0] signal_sum;
  wire                    signal_positive;

  mrm_chk_add #(
      .WIDTH (ENERGY_W),
      .SLICES(SIGNAL_SLICES)
  ) signal_add (
      .clk      (clk),
      .a        (fp_e_q),
      .b        (~e_noise),
      .carry_in (1'b1),
      .sum      (signal_sum),
      .carry_out(signal_positive)
  );

  always @(posedge clk) begin
    signal_q <= signal_positive ? signal_sum : {ENERGY_W{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_pipe_q <= {SIGNAL_DELAY{1'b0}};
    end else if (abort) begin
      signal_pipe_q <= {SIGNAL_DELAY{1'b0}};
    end else begin
      signal_pipe_q <= {signal_pipe_q[SIGNAL_DELAY-2:0], state_q == ST_FETCH};
    end
  end

  // Test coherence
  mrm_chk_coherence #(
      .SUM_W   (SUM_W),
      .ENERGY_W(ENERGY_W),
      .COUNT_W (COUNT_W),
      .THR_W   (THR_W)
  ) coherence (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (signal_pipe_q[SIGNAL_DELAY-1]),
      .t_i      (fp_t_i_q),
      .t_q      (fp_t_q_q),
      .signal   (signal_q),
      .count    (checked),
      .coh_thr  (coh_thr),
      .e_floor  (e_floor),
      .out_valid(coherence_valid),
      .out_pass (coherence_pass)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coherence_done_q <= 1'b0;
      coherence_pass_q <= 1'b0;
    end else if (start) begin
      coherence_done_q <= 1'b0;
      coherence_pass_q <= 1'b0;
    end else if (coherence_valid) begin
      coherence_done_q <= 1'b1;
      coherence_pass_q <= coherence_pass;
    end
  end

  // Normalize T to 16 bits
  function [LENGTH_W-1:0] bit_length;
    input [SUM_W-1:0] value;
    integer index;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (index = 0; index < SUM_W; index = index + 1) begin
        if (value[index]) begin
          bit_length = index[LENGTH_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  wire [   SUM_W-1:0] magnitude_i;
  wire [   SUM_W-1:0] magnitude_q;
  wire [LENGTH_W-1:0] length;
  reg  [   SUM_W-1:0] magnitude_or_q;
  reg  [ SHIFT_W-1:0] shift_q;
  reg  [    CS_W-1:0] ts_i_q;
  reg  [    CS_W-1:0] ts_q_q;
  wire [LENGTH_W-1:0] length_excess;
  // The shift leaves T within the low CS_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SUM_W-1:0] shifted_i;
  wire [   SUM_W-1:0] shifted_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign magnitude_i = fp_t_i_q[SUM_W-1] ? -fp_t_i_q : fp_t_i_q;
  assign magnitude_q = fp_t_q_q[SUM_W-1] ? -fp_t_q_q : fp_t_q_q;
  assign length = bit_length(magnitude_or_q);
  assign length_excess = (length > TS_BITS) ? length - TS_BITS : {LENGTH_W{1'b0}};
  assign shifted_i = $signed(fp_t_i_q) >>> shift_q;
  assign shifted_q = $signed(fp_t_q_q) >>> shift_q;

  always @(posedge clk) begin
    magnitude_or_q <= magnitude_i | magnitude_q;
    if (state_q == ST_PREP && step_q == {STEP_W{1'b0}}) begin
      shift_q <= length_excess[SHIFT_W-1:0];
    end
    if (state_q == ST_PREP && step_q == PREP_LAST) begin
      ts_i_q <= shifted_i[CS_W-1:0];
      ts_q_q <= shifted_q[CS_W-1:0];
    end
  end

  // Read first-path block sums
  reg               blk_rd_valid_q;
  reg [LIMIT_W-1:0] limit_high_q;
  reg [LIMIT_W-1:0] limit_low_q;

  assign blk_rd_en   = (state_q == ST_PASS1 || state_q == ST_PASS2) && issue_active_q;
  assign blk_rd_addr = {issue_q[BLOCK_ID_W-1:0], offset_low[OFFSET_W-1:LANE_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_rd_valid_q <= 1'b0;
    end else begin
      blk_rd_valid_q <= blk_rd_en;
    end
  end

  mrm_chk_blocks #(
      .LANES  (LANES),
      .BLOCK_W(BLOCK_W),
      .TOL_W  (TOL_W)
  ) blocks (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (blk_rd_valid_q),
      .in_data   (blk_rd_data),
      .lane      (offset_low[LANE_W-1:0]),
      .ts_i      (ts_i_q),
      .ts_q      (ts_q_q),
      .pha_tol   (pha_tol),
      .limit_high(limit_high_q),
      .limit_low (limit_low_q),
      .out_valid (blocks_valid),
      .out_agree (blocks_agree),
      .out_power (blocks_power),
      .out_high  (blocks_high),
      .out_low   (blocks_low)
  );

  // Count blocks and sum energy
  reg  [ POWER_LOW_W-1:0] power_low_q;
  reg  [POWER_HIGH_W-1:0] power_high_q;
  reg                     power_carry_q;
  wire [   POWER_LOW_W:0] power_low_next;

  assign power_low_next = {1'b0, power_low_q} + {1'b0, blocks_power[POWER_LOW_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agree_q       <= {TALLY_W{1'b0}};
      disp_q        <= {TALLY_W{1'b0}};
      power_low_q   <= {POWER_LOW_W{1'b0}};
      power_high_q  <= {POWER_HIGH_W{1'b0}};
      power_carry_q <= 1'b0;
    end else if (start) begin
      agree_q       <= {TALLY_W{1'b0}};
      disp_q        <= {TALLY_W{1'b0}};
      power_low_q   <= {POWER_LOW_W{1'b0}};
      power_high_q  <= {POWER_HIGH_W{1'b0}};
      power_carry_q <= 1'b0;
    end else if (state_q == ST_PASS1 && blocks_valid) begin
      agree_q <= agree_q + {{(TALLY_W - 1) {1'b0}}, blocks_agree};
      power_low_q <= power_low_next[POWER_LOW_W-1:0];
      power_carry_q <= power_low_next[POWER_LOW_W];
      power_high_q  <= power_high_q + {{(POWER_HIGH_W - POWER_W + POWER_LOW_W) {1'b0}},
          blocks_power[POWER_W-1:POWER_LOW_W]} + {{(POWER_HIGH_W - 1) {1'b0}}, power_carry_q};
    end else if (state_q == ST_SCALE && step_q == {STEP_W{1'b0}}) begin
      power_high_q  <= power_high_q + {{(POWER_HIGH_W - 1) {1'b0}}, power_carry_q};
      power_carry_q <= 1'b0;
    end else if (state_q == ST_PASS2 && blocks_valid) begin
      disp_q <= disp_q + {{(TALLY_W - 1) {1'b0}}, (blocks_high || blocks_low)};
    end
  end

  // Scale mean by both bounds
  // The mean drops the low bits of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_SUM_W-1:0] power_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     MEAN_W-1:0] mean;
  reg  [  HALF_MEAN+7:0] high_low_part_q;
  reg  [  HALF_MEAN+7:0] high_high_part_q;
  reg  [  HALF_MEAN+7:0] low_low_part_q;
  reg  [  HALF_MEAN+7:0] low_high_part_q;
  wire [    LIMIT_W-1:0] limit_high_sum;
  wire [    LIMIT_W-1:0] limit_low_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   limit_high_carry;
  wire                   limit_low_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign power_sum = {power_high_q, power_low_q};
  assign mean = power_sum[POWER_SUM_W-1:BLOCK_ID_W];

  always @(posedge clk) begin
    high_low_part_q  <= mean[HALF_MEAN-1:0] * disp_hi;
    high_high_part_q <= mean[MEAN_W-1:HALF_MEAN] * disp_hi;
    low_low_part_q   <= mean[HALF_MEAN-1:0] * disp_lo;
    low_high_part_q  <= mean[MEAN_W-1:HALF_MEAN] * disp_lo;
  end

  mrm_chk_add #(
      .WIDTH (LIMIT_W),
      .SLICES(LIMIT_SLICES)
  ) limit_high_add (
      .clk      (clk),
      .a        ({high_high_part_q, {HALF_MEAN{1'b0}}}),
      .b        ({{HALF_MEAN{1'b0}}, high_low_part_q}),
      .carry_in (1'b0),
      .sum      (limit_high_sum),
      .carry_out(limit_high_carry)
  );

  mrm_chk_add #(
      .WIDTH (LIMIT_W),
      .SLICES(LIMIT_SLICES)
  ) limit_low_add (
      .clk      (clk),
      .a        ({low_high_part_q, {HALF_MEAN{1'b0}}}),
      .b        ({{HALF_MEAN{1'b0}}, low_low_part_q}),
      .carry_in (1'b0),
      .sum      (limit_low_sum),
      .carry_out(limit_low_carry)
  );

  // Take the limits
  always @(posedge clk) begin
    if (state_q == ST_SCALE && step_q == SCALE_LAST) begin
      limit_high_q <= limit_high_sum;
      limit_low_q  <= limit_low_sum;
    end
  end

  // Test early-lag energy

  assign lag_rd = (state_q == ST_LOCATE) ? offset_low : early_lag;

  mrm_chk_early #(
      .ENERGY_W    (ENERGY_W),
      .OFFSET_W    (OFFSET_W),
      .THR_W       (THR_W),
      .SIGNAL_DELAY(SIGNAL_DELAY)
  ) early_energy (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start || abort),
      .launch    (state_q == ST_FETCH),
      .offset    (offset_low),
      .early_span(early_span),
      .signal    (signal_q),
      .e_noise   (e_noise),
      .early_thr (early_thr),
      .lag_rd    (early_lag),
      .lag_e     (lag_e),
      .done      (early_done),
      .pass      (early_pass),
      .sum       (early_sum)
  );

  // Collect failing tests
  wire [REASON_W-1:0] test_reason;

  assign test_reason[MRM_RSN_COHERENCE]   = !coherence_pass_q;
  assign test_reason[MRM_RSN_PHASE]       = agree_q < pha_min;
  assign test_reason[MRM_RSN_DISPERSION]  = disp_q > disp_max;
  assign test_reason[MRM_RSN_EARLY]       = !early_pass;
  assign test_reason[MRM_RSN_OVER_ENERGY] = fp_cnt_q > ovr_max;
  assign test_reason[MRM_RSN_OUTSIDE]     = 1'b0;

  // Publish results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done   <= 1'b0;
      reason <= {REASON_W{1'b0}};
      e_fp   <= {ENERGY_W{1'b0}};
      early  <= {ENERGY_W{1'b0}};
      agree  <= {TALLY_W{1'b0}};
      disp   <= {TALLY_W{1'b0}};
      cnt    <= {COUNT_W{1'b0}};
      t_i    <= {SUM_W{1'b0}};
      t_q    <= {SUM_W{1'b0}};
    end else if (start) begin
      done   <= 1'b0;
      reason <= {REASON_W{1'b0}};
      e_fp   <= {ENERGY_W{1'b0}};
      early  <= {ENERGY_W{1'b0}};
      agree  <= {TALLY_W{1'b0}};
      disp   <= {TALLY_W{1'b0}};
      cnt    <= {COUNT_W{1'b0}};
      t_i    <= {SUM_W{1'b0}};
      t_q    <= {SUM_W{1'b0}};
    end else if (state_q == ST_FINISH) begin
      done <= 1'b1;
      if (outside_q) begin
        reason <= OUTSIDE_REASON;
      end else if (!no_path_q) begin
        reason <= test_reason;
        e_fp <= fp_e_q;
        early <= (early_sum[EARLY_SUM_W-1:ENERGY_W] != {(EARLY_SUM_W - ENERGY_W) {1'b0}}) ?
            {ENERGY_W{1'b1}} : early_sum[ENERGY_W-1:0];
        agree <= agree_q;
        disp <= disp_q;
        cnt <= fp_cnt_q;
        t_i <= fp_t_i_q;
        t_q <= fp_t_q_q;
      end
    end else begin
      done <= 1'b0;
    end
  end

endmodule
