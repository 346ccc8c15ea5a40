// Span check

module mrm_chk_span #(
    parameter integer ALIAS_EN = 1
) (
    clk,
    rst_n,
    job_start,
    abort,
    chk_span,
    pre_span,
    pre_scale,
    uex_rel,
    uex_gain,
    uex_thr,
    coh_min,
    slf_frac,
    narrow_min,
    narrow_frac,
    expl,
    prepare,
    count,
    recip_valid,
    recip,
    count_len,
    jit_valid,
    jit_s1,
    jit_s2,
    thr_full,
    go,
    index,
    busy,
    lag_rd,
    lag_e,
    lag_t_i,
    lag_t_q,
    alias_ready,
    alias_valid,
    alias_value,
    alias_slope,
    alias_centre,
    alias_wide,
    done,
    outside,
    reason,
    beats,
    beat_rd,
    beat_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAGS = MRM_CHK_LAGS;
  localparam integer OFFSET_W = $clog2(LAGS);
  localparam integer COUNT_W = MRM_CHECKED_W;
  localparam integer E_W = MRM_ENERGY_W;
  localparam integer T_W = MRM_CIR_W;
  localparam integer K_W = MRM_SPAN_K_W;
  localparam integer SLOT_W = 4;
  localparam integer KIND_W = 2;
  localparam integer TAG_W = KIND_W + SLOT_W;
  localparam integer SLOTS = MRM_MET_SPAN_BEATS_MAX;
  localparam integer BEAT_W = 64;
  localparam integer EXPL_FIELDS = MRM_CHK_SPAN_MAX + 2;
  localparam integer EXPL_VALUE_W = 32;
  localparam integer THR_VALUE_W = 34;
  localparam integer MANTISSA_W = 11;
  localparam integer COH_MANTISSA_W = 7;
  localparam integer COH_PRODUCT_W = COUNT_W + COH_MANTISSA_W;
  localparam integer LIMIT_W = 64;
  localparam integer REL_W = MRM_D_UEX_REL_W + 1;
  localparam integer REL_COUNT_W = COUNT_W + REL_W;
  localparam integer DOT_W = 2 * T_W + 1;
  localparam integer POWER_W = 2 * T_W;
  localparam integer THR_FULL_W = MRM_FP_ENERGY_W;
  localparam integer FRAC_W = MRM_D_NARROW_FRAC_W;
  localparam integer FRAC_POWER_W = POWER_W + FRAC_W;
  localparam integer SLF_PRODUCT_W = THR_FULL_W + MRM_D_SLF_FRAC_W;
  localparam integer SIDE_W = DOT_W + MRM_NARROW_FRACTION + 1;
  localparam integer CENTRE_W = MRM_SPAN_CENTRE_W;
  localparam integer ENERGY_CMP_W = CENTRE_W + 4;
  localparam integer COMPARE_SLICES = 3;
  localparam integer MUL_LAT = 7;
  localparam integer FINAL_STEPS = MUL_LAT + 2 * COMPARE_SLICES + 1;
  localparam integer FINAL_STEP_W = $clog2(FINAL_STEPS + 1);
  localparam integer PENDING_W = 5;

  localparam [KIND_W-1:0] KIND_LAG = 2'd0;
  localparam [KIND_W-1:0] KIND_BEFORE = 2'd1;
  localparam [KIND_W-1:0] KIND_AFTER = 2'd2;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_SETUP = 3'd1;
  localparam [STATE_W-1:0] ST_CENTRE = 3'd2;
  localparam [STATE_W-1:0] ST_NARROW = 3'd3;
  localparam [STATE_W-1:0] ST_LAGS = 3'd4;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd5;
  localparam [STATE_W-1:0] ST_FINAL = 3'd6;
  localparam [STATE_W-1:0] ST_DONE = 3'd7;

  localparam [BEAT_W-1:0] UNTESTED_BEAT = {1'b1, {(BEAT_W - 1) {1'b0}}};
  localparam [OFFSET_W-1:0] LAST_LAG = LAGS[OFFSET_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire abort;

  // Descriptor fields
  input wire [MRM_D_CHK_SPAN_W-1:0] chk_span;
  input wire [MRM_D_PRE_SPAN_W-1:0] pre_span;
  input wire [MRM_D_PRE_SCALE_W-1:0] pre_scale;
  input wire [MRM_D_UEX_REL_W-1:0] uex_rel;
  input wire [MRM_D_UEX_GAIN_W-1:0] uex_gain;
  input wire [MRM_D_UEX_THR_W-1:0] uex_thr;
  input wire [MRM_D_COH_MIN_W-1:0] coh_min;
  input wire [MRM_D_SLF_FRAC_W-1:0] slf_frac;
  input wire [MRM_D_NARROW_MIN_W-1:0] narrow_min;
  input wire [MRM_D_NARROW_FRAC_W-1:0] narrow_frac;
  input wire [EXPL_FIELDS*MRM_D_EXPL_W-1:0] expl;

  // Job values
  input wire prepare;
  input wire [COUNT_W-1:0] count;
  output wire recip_valid;
  output wire [MRM_RECIP_W-1:0] recip;
  output wire [MRM_COUNT_LEN_W-1:0] count_len;
  // The verify build forms no JITTER and has no alias engine
  /* verilator lint_off UNUSEDSIGNAL */
  input wire jit_valid;
  input wire [MRM_JIT_S1_W-1:0] jit_s1;
  input wire [MRM_JIT_S2_W-1:0] jit_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [THR_FULL_W-1:0] thr_full;

  // Run at the first path
  input wire go;
  input wire [OFFSET_W-1:0] index;
  output wire busy;
  output reg [OFFSET_W-1:0] lag_rd;
  input wire [E_W-1:0] lag_e;
  input wire [T_W-1:0] lag_t_i;
  input wire [T_W-1:0] lag_t_q;

  // Alias engine results
  output wire alias_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire alias_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MRM_SPAN_ALIAS_W-1:0] alias_value;
  input wire [MRM_SPAN_SLOPE_W-1:0] alias_slope;
  input wire [CENTRE_W-1:0] alias_centre;
  input wire alias_wide;

  // Results
  output reg done;
  output reg outside;
  output reg [MRM_SPAN_REASON_W-1:0] reason;
  output reg [MRM_MET_SPAN_BEATS_W-1:0] beats;
  input wire [SLOT_W-1:0] beat_rd;
  output wire [BEAT_W-1:0] beat_data;

  genvar field;

  // Decode EXPL and the thresholds
  function [EXPL_VALUE_W-1:0] expl_value;
    input [MRM_D_EXPL_W-1:0] value;
    begin
      expl_value = {{(EXPL_VALUE_W - MANTISSA_W) {1'b0}}, value[MANTISSA_W-1:0]} <<
          value[MRM_D_EXPL_W-1:MANTISSA_W];
    end
  endfunction

  wire [EXPL_FIELDS*EXPL_VALUE_W-1:0] expl_values;

  generate
    for (field = 0; field < EXPL_FIELDS; field = field + 1) begin : g_expl
      assign expl_values[field*EXPL_VALUE_W+:EXPL_VALUE_W] = expl_value(
          expl[field*MRM_D_EXPL_W+:MRM_D_EXPL_W]
      );
    end
  endgenerate

  reg [EXPL_VALUE_W-1:0] threshold_q;
  reg [THR_VALUE_W-1:0] pre_threshold_q;
  wire [MANTISSA_W+MRM_D_PRE_SCALE_W-1:0] scaled_mantissa;
  // The quarter drops the low two bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [THR_VALUE_W+1:0] pre_scaled;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scaled_mantissa = uex_thr[MANTISSA_W-1:0] * pre_scale;
  assign pre_scaled = {{(THR_VALUE_W + 2 - MANTISSA_W - MRM_D_PRE_SCALE_W) {1'b0}}, scaled_mantissa} <<
      uex_thr[MRM_D_UEX_THR_W-1:MANTISSA_W];

  always @(posedge clk) begin
    threshold_q     <= expl_value(uex_thr);
    pre_threshold_q <= pre_scaled[THR_VALUE_W+1:2];
  end

  // Form RECIP once N is final
  mrm_chk_recip reciprocal (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (prepare),
      .abort    (abort || job_start),
      .count    (count),
      .valid    (recip_valid),
      .recip    (recip),
      .count_len(count_len)
  );

  // Form N^2, N REL and the coherent limits
  wire [    2*COUNT_W-1:0] count_square;
  wire [  REL_COUNT_W-1:0] count_rel;
  wire [COH_PRODUCT_W-1:0] coh_product;
  wire [COH_PRODUCT_W-1:0] narrow_product;
  wire [        REL_W-1:0] rel;
  reg  [      LIMIT_W-1:0] coh_limit_q;
  reg  [      LIMIT_W-1:0] narrow_limit_q;

  assign rel = {1'b0, uex_rel} + MRM_REL_FLOOR[REL_W-1:0];

  mrm_chk_span_mul #(
      .A_W     (COUNT_W),
      .B_W     (COUNT_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) square_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (count),
      .b      (count),
      .product(count_square)
  );

  mrm_chk_span_mul #(
      .A_W     (COUNT_W),
      .B_W     (REL_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) rel_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (count),
      .b      (rel),
      .product(count_rel)
  );

  mrm_chk_span_mul #(
      .A_W     (COUNT_W),
      .B_W     (COH_MANTISSA_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) coh_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (count),
      .b      (coh_min[COH_MANTISSA_W-1:0]),
      .product(coh_product)
  );

  mrm_chk_span_mul #(
      .A_W     (COUNT_W),
      .B_W     (COH_MANTISSA_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) narrow_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (count),
      .b      (narrow_min[COH_MANTISSA_W-1:0]),
      .product(narrow_product)
  );

  // The limits are 256 N times the field's energy
  always @(posedge clk) begin
    coh_limit_q <= {{(LIMIT_W - COH_PRODUCT_W - 8) {1'b0}}, coh_product, 8'd0} <<
        coh_min[MRM_D_COH_MIN_W-1:COH_MANTISSA_W];
    narrow_limit_q <= {{(LIMIT_W - COH_PRODUCT_W - 8) {1'b0}}, narrow_product, 8'd0} <<
        narrow_min[MRM_D_NARROW_MIN_W-1:COH_MANTISSA_W];
  end

  // Form JITTER once RECIP and the residual sums are in
  wire [MRM_JITTER_W-1:0] jitter;
  wire                    setup_ready;

  generate
    if (ALIAS_EN != 0) begin : g_jitter
      reg  jitter_started_q;
      wire jitter_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          jitter_started_q <= 1'b0;
        end else if (abort || job_start) begin
          jitter_started_q <= 1'b0;
        end else if (recip_valid && jit_valid) begin
          jitter_started_q <= 1'b1;
        end
      end

      mrm_chk_jitter residual_spread (
          .clk       (clk),
          .rst_n     (rst_n),
          .start     (recip_valid && jit_valid && !jitter_started_q),
          .abort     (abort || job_start),
          .sum_first (jit_s1),
          .sum_second(jit_s2),
          .recip     (recip),
          .count_len (count_len),
          .valid     (jitter_valid),
          .jitter    (jitter)
      );

      assign setup_ready = recip_valid && jitter_valid;
    end else begin : g_no_jitter
      assign jitter      = {MRM_JITTER_W{1'b0}};
      assign setup_ready = recip_valid;
    end
  endgenerate

  // Sequence the lags
  reg  [         STATE_W-1:0] state_q;
  reg  [        OFFSET_W-1:0] index_q;
  reg  [             K_W-1:0] k_q;
  // The verify build starts at the earliest tested lag and never compares k
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [             K_W-1:0] k_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                         narrow_step_q;
  reg  [       PENDING_W-1:0] pending_q;
  reg  [    FINAL_STEP_W-1:0] final_step_q;
  reg  [             T_W-1:0] centre_i_q;
  reg  [             T_W-1:0] centre_q_q;
  reg  [        CENTRE_W-1:0] centre_energy_q;
  wire [             K_W-1:0] k_top;
  wire [          OFFSET_W:0] span_end;
  wire                        narrow_en;
  wire                        has_before;
  wire                        has_after;
  wire                        lag_issue;
  wire                        narrow_issue;
  wire                        item_valid;
  wire                        result_valid;
  wire                        k_last;
  wire [             K_W-1:0] k_earliest;
  wire [MRM_D_PRE_SPAN_W-1:0] k_reach;

  assign k_top = {{(K_W - MRM_D_CHK_SPAN_W) {1'b0}}, chk_span};
  assign span_end = {1'b0, index} + {{(OFFSET_W + 1 - MRM_D_CHK_SPAN_W) {1'b0}}, chk_span};
  assign narrow_en = (ALIAS_EN != 0) && (narrow_frac != {MRM_D_NARROW_FRAC_W{1'b0}});
  assign has_before = index_q != {OFFSET_W{1'b0}};
  assign has_after = index_q != LAST_LAG;
  assign k_last = k_q == k_top;
  assign k_reach = (index > {{(OFFSET_W - MRM_D_PRE_SPAN_W) {1'b0}}, pre_span}) ?
      pre_span : index[MRM_D_PRE_SPAN_W-1:0];
  assign k_earliest = -{{(K_W - MRM_D_PRE_SPAN_W) {1'b0}}, k_reach};

  generate
    if (ALIAS_EN != 0) begin : g_alias_items
      wire k_tested;

      assign k_tested = $signed(k_q) >= $signed(k_low_q);
      assign lag_issue = (state_q == ST_LAGS) && alias_valid && k_tested;
      assign result_valid = (state_q == ST_LAGS) && alias_valid;
    end else begin : g_plain_items
      assign lag_issue = state_q == ST_LAGS;
      assign result_valid = state_q == ST_LAGS;
    end
  endgenerate

  assign narrow_issue = (state_q == ST_NARROW) && (narrow_step_q ? has_after : has_before);
  assign item_valid = lag_issue || narrow_issue;
  assign alias_ready = (ALIAS_EN != 0) && (state_q == ST_LAGS);
  assign busy = (state_q == ST_CENTRE) || (state_q == ST_NARROW) || (state_q == ST_LAGS);

  // Read the lag of each step
  wire [OFFSET_W-1:0] k_offset;

  assign k_offset = {{(OFFSET_W - K_W) {k_q[K_W-1]}}, k_q};

  always @(*) begin
    case (state_q)
      ST_NARROW: lag_rd = narrow_step_q ? index_q + 1'b1 : index_q - 1'b1;
      ST_LAGS:   lag_rd = index_q + k_offset;
      default:   lag_rd = index_q;
    endcase
  end

  // The datapath sees results come back
  wire              lag_done;
  wire [ TAG_W-1:0] lag_done_tag;
  wire              lag_fail;
  wire [BEAT_W-1:0] lag_margin;
  wire              dot_valid;
  wire [ TAG_W-1:0] dot_tag;
  wire [ DOT_W-1:0] dot;
  wire              final_last;

  assign final_last = final_step_q == FINAL_STEPS[FINAL_STEP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      index_q       <= {OFFSET_W{1'b0}};
      k_q           <= {K_W{1'b0}};
      k_low_q       <= {K_W{1'b0}};
      narrow_step_q <= 1'b0;
      pending_q     <= {PENDING_W{1'b0}};
      final_step_q  <= {FINAL_STEP_W{1'b0}};
    end else if (abort || job_start) begin
      state_q   <= ST_IDLE;
      pending_q <= {PENDING_W{1'b0}};
    end else begin
      pending_q <= pending_q + {{(PENDING_W - 1) {1'b0}}, item_valid} -
          {{(PENDING_W - 1) {1'b0}}, lag_done};
      case (state_q)
        ST_IDLE: begin
          if (go) begin
            index_q <= index;
            k_low_q <= k_earliest;
            k_q <= (ALIAS_EN != 0) ? -{{(K_W - MRM_D_PRE_SPAN_W) {1'b0}}, pre_span} : k_earliest;
            state_q <= (span_end > {1'b0, LAST_LAG}) ? ST_DONE : ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (setup_ready) begin
            state_q <= ST_CENTRE;
          end
        end
        ST_CENTRE: begin
          narrow_step_q <= 1'b0;
          state_q <= narrow_en ? ST_NARROW : ST_LAGS;
        end
        ST_NARROW: begin
          narrow_step_q <= 1'b1;
          if (narrow_step_q) begin
            state_q <= ST_LAGS;
          end
        end
        ST_LAGS: begin
          if (result_valid) begin
            k_q <= k_q + 1'b1;
            if (k_last) begin
              state_q <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          final_step_q <= {FINAL_STEP_W{1'b0}};
          if (pending_q == {PENDING_W{1'b0}}) begin
            state_q <= ST_FINAL;
          end
        end
        ST_FINAL: begin
          final_step_q <= final_step_q + 1'b1;
          if (final_last) begin
            state_q <= ST_DONE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Keep T at F and the sidelobe-free energy
  always @(posedge clk) begin
    if (state_q == ST_CENTRE) begin
      centre_i_q <= lag_t_i;
      centre_q_q <= lag_t_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_energy_q <= {CENTRE_W{1'b0}};
    end else if (go) begin
      centre_energy_q <= {CENTRE_W{1'b0}};
    end else if ((ALIAS_EN != 0) && result_valid && (k_q == {K_W{1'b0}})) begin
      centre_energy_q <= alias_centre;
    end
  end

  // Pick the item's terms
  wire [MRM_D_CHK_SPAN_W-1:0] k_field;
  wire                        k_early;
  wire [    EXPL_VALUE_W-1:0] item_expl;
  wire [     THR_VALUE_W-1:0] item_thr;
  wire [          SLOT_W-1:0] item_slot;
  wire [          KIND_W-1:0] item_kind;
  wire [MRM_SPAN_ALIAS_W-1:0] item_alias;
  wire [MRM_SPAN_SLOPE_W-1:0] item_slope;
  wire                        item_wide;

  assign k_early = k_q[K_W-1];
  assign k_field = k_q[MRM_D_CHK_SPAN_W-1:0];
  assign item_expl = k_early ? expl_values[(EXPL_FIELDS-1)*EXPL_VALUE_W+:EXPL_VALUE_W] :
      expl_values[k_field*EXPL_VALUE_W+:EXPL_VALUE_W];
  assign item_thr = k_early ? pre_threshold_q : {{(THR_VALUE_W - EXPL_VALUE_W) {1'b0}}, threshold_q};
  assign item_slot = k_q[SLOT_W-1:0] + pre_span;
  assign item_kind = (state_q == ST_NARROW) ? (narrow_step_q ? KIND_AFTER : KIND_BEFORE) : KIND_LAG;
  assign item_alias = (ALIAS_EN != 0) ? alias_value : {MRM_SPAN_ALIAS_W{1'b0}};
  assign item_slope = (ALIAS_EN != 0) ? alias_slope : {MRM_SPAN_SLOPE_W{1'b0}};
  assign item_wide = (ALIAS_EN != 0) && alias_wide;

  mrm_chk_span_lag #(
      .TAG_W(TAG_W)
  ) lag_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort || job_start),
      .count       (count),
      .count_square(count_square),
      .count_rel   (count_rel),
      .jitter      (jitter),
      .gain        (uex_gain),
      .rel         (rel),
      .in_valid    (item_valid),
      .in_tag      ({item_kind, item_slot}),
      .in_e        (lag_e),
      .in_x_i      (lag_t_i),
      .in_x_q      (lag_t_q),
      .in_y_i      ((state_q == ST_NARROW) ? centre_i_q : lag_t_i),
      .in_y_q      ((state_q == ST_NARROW) ? centre_q_q : lag_t_q),
      .in_alias    (item_alias),
      .in_slope    (item_slope),
      .in_wide     (item_wide),
      .in_expl     (item_expl),
      .in_thr      (item_thr),
      .dot_valid   (dot_valid),
      .dot_tag     (dot_tag),
      .dot         (dot),
      .out_valid   (lag_done),
      .out_tag     (lag_done_tag),
      .out_fail    (lag_fail),
      .out_margin  (lag_margin)
  );

  // Collect fail masks, margins and coherent terms
  reg [BEAT_W-1:0] beat_q[0:SLOTS-1];
  reg fail_span_q;
  reg fail_pre_q;
  reg [DOT_W-1:0] power_q;
  reg [DOT_W-1:0] before_q;
  reg [DOT_W-1:0] after_q;
  reg before_valid_q;
  reg after_valid_q;
  wire [SLOT_W-1:0] done_slot;
  wire [KIND_W-1:0] done_kind;
  wire [SLOT_W-1:0] dot_slot;
  wire [KIND_W-1:0] dot_kind;
  wire [SLOT_W-1:0] energy_slot;
  integer slot;

  assign done_slot = lag_done_tag[SLOT_W-1:0];
  assign done_kind = lag_done_tag[TAG_W-1:SLOT_W];
  assign dot_slot = dot_tag[SLOT_W-1:0];
  assign dot_kind = dot_tag[TAG_W-1:SLOT_W];
  assign energy_slot = pre_span + chk_span + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_span_q    <= 1'b0;
      fail_pre_q     <= 1'b0;
      before_valid_q <= 1'b0;
      after_valid_q  <= 1'b0;
      power_q        <= {DOT_W{1'b0}};
    end else if (go || job_start) begin
      fail_span_q    <= 1'b0;
      fail_pre_q     <= 1'b0;
      before_valid_q <= 1'b0;
      after_valid_q  <= 1'b0;
      power_q        <= {DOT_W{1'b0}};
    end else begin
      if (lag_done && lag_fail && (done_kind == KIND_LAG)) begin
        if (done_slot < pre_span) begin
          fail_pre_q <= 1'b1;
        end else begin
          fail_span_q <= 1'b1;
        end
      end
      if (dot_valid && (dot_kind == KIND_LAG) && (dot_slot == pre_span)) begin
        power_q <= dot;
      end
      if (dot_valid && (dot_kind == KIND_BEFORE)) begin
        before_valid_q <= 1'b1;
      end
      if (dot_valid && (dot_kind == KIND_AFTER)) begin
        after_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dot_valid && (dot_kind == KIND_BEFORE)) begin
      before_q <= dot;
    end
    if (dot_valid && (dot_kind == KIND_AFTER)) begin
      after_q <= dot;
    end
  end

  // Keep the metrics beats, most negative at a lag left out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        beat_q[slot] <= UNTESTED_BEAT;
      end
    end else if (go) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        beat_q[slot] <= UNTESTED_BEAT;
      end
    end else if (lag_done && (done_kind == KIND_LAG)) begin
      beat_q[done_slot] <= lag_margin;
    end else if ((state_q == ST_FINAL) && final_last) begin
      beat_q[energy_slot] <= (ALIAS_EN != 0) ? {{(BEAT_W - CENTRE_W) {1'b0}}, centre_energy_q} :
          {{(BEAT_W - DOT_W) {1'b0}}, power_q};
    end
  end

  assign beat_data = beat_q[beat_rd];

  // Hold the terms of the final compares. They start with the final steps,
  // so the compares never depend on how long the results took to drain.
  reg  [   DOT_W-1:0] final_power_q;
  reg  [   DOT_W-1:0] final_before_q;
  reg  [   DOT_W-1:0] final_after_q;
  reg                 final_before_valid_q;
  reg                 final_after_valid_q;
  reg  [CENTRE_W-1:0] final_centre_q;
  wire                final_load;

  assign final_load = (state_q == ST_DRAIN) && (pending_q == {PENDING_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_before_valid_q <= 1'b0;
      final_after_valid_q  <= 1'b0;
    end else if (final_load) begin
      final_before_valid_q <= before_valid_q;
      final_after_valid_q  <= after_valid_q;
    end
  end

  always @(posedge clk) begin
    if (final_load) begin
      final_power_q  <= power_q;
      final_before_q <= before_q;
      final_after_q  <= after_q;
      final_centre_q <= centre_energy_q;
    end
  end

  // Compare the weak and narrow terms
  wire [FRAC_POWER_W-1:0] frac_power;
  wire [SLF_PRODUCT_W-1:0] slf_product;
  wire power_low_coh;
  wire power_low_narrow;
  wire after_larger;
  reg [DOT_W-1:0] side_q;
  wire side_small;
  wire centre_small;

  mrm_chk_span_mul #(
      .A_W     (POWER_W),
      .B_W     (FRAC_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) frac_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (final_power_q[POWER_W-1:0]),
      .b      (narrow_frac),
      .product(frac_power)
  );

  mrm_chk_span_mul #(
      .A_W     (THR_FULL_W),
      .B_W     (MRM_D_SLF_FRAC_W),
      .SIGNED_A(0),
      .SIGNED_B(0),
      .LATENCY (MUL_LAT)
  ) slf_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (thr_full),
      .b      (slf_frac),
      .product(slf_product)
  );

  // Each compare is a sliced subtract, true on a borrow
  // Only the borrows are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LIMIT_W-1:0] coh_difference;
  wire [LIMIT_W-1:0] narrow_difference;
  wire [DOT_W-1:0] side_difference;
  wire [SIDE_W-1:0] frac_difference;
  wire [ENERGY_CMP_W-1:0] centre_difference;
  wire coh_carry;
  wire narrow_carry;
  wire side_carry;
  wire frac_carry;
  wire centre_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_chk_add #(
      .WIDTH (LIMIT_W),
      .SLICES(COMPARE_SLICES)
  ) coh_compare (
      .clk      (clk),
      .a        ({{(LIMIT_W - DOT_W) {1'b0}}, final_power_q}),
      .b        (~coh_limit_q),
      .carry_in (1'b1),
      .sum      (coh_difference),
      .carry_out(coh_carry)
  );

  mrm_chk_add #(
      .WIDTH (LIMIT_W),
      .SLICES(COMPARE_SLICES)
  ) narrow_compare (
      .clk      (clk),
      .a        ({{(LIMIT_W - DOT_W) {1'b0}}, final_power_q}),
      .b        (~narrow_limit_q),
      .carry_in (1'b1),
      .sum      (narrow_difference),
      .carry_out(narrow_carry)
  );

  // Signed compares flip the sign bits
  mrm_chk_add #(
      .WIDTH (DOT_W),
      .SLICES(COMPARE_SLICES)
  ) side_compare (
      .clk      (clk),
      .a        ({!final_before_q[DOT_W-1], final_before_q[DOT_W-2:0]}),
      .b        (~{!final_after_q[DOT_W-1], final_after_q[DOT_W-2:0]}),
      .carry_in (1'b1),
      .sum      (side_difference),
      .carry_out(side_carry)
  );

  mrm_chk_add #(
      .WIDTH (SIDE_W),
      .SLICES(COMPARE_SLICES)
  ) frac_compare (
      .clk      (clk),
      .a        ({!side_q[DOT_W-1], side_q, {MRM_NARROW_FRACTION{1'b0}}}),
      .b        (~{1'b1, {(SIDE_W - 1 - FRAC_POWER_W) {1'b0}}, frac_power}),
      .carry_in (1'b1),
      .sum      (frac_difference),
      .carry_out(frac_carry)
  );

  mrm_chk_add #(
      .WIDTH (ENERGY_CMP_W),
      .SLICES(COMPARE_SLICES)
  ) centre_compare (
      .clk      (clk),
      .a        ({final_centre_q, 4'd0}),
      .b        (~{{(ENERGY_CMP_W - SLF_PRODUCT_W) {1'b0}}, slf_product}),
      .carry_in (1'b1),
      .sum      (centre_difference),
      .carry_out(centre_carry)
  );

  assign power_low_coh = !coh_carry;
  assign power_low_narrow = !narrow_carry;
  assign after_larger = !side_carry;
  assign side_small = !frac_carry;
  assign centre_small = !centre_carry;

  // Take the larger neighbour
  always @(posedge clk) begin
    if (!final_after_valid_q || (final_before_valid_q && !after_larger)) begin
      side_q <= final_before_q;
    end else begin
      side_q <= final_after_q;
    end
  end

  // Decide the reason bits. Results hold from done to the next job start,
  // through the job's end, as the evaluation's do.
  wire weak_path;
  wire narrow;

  assign weak_path = ((coh_min != {MRM_D_COH_MIN_W{1'b0}}) && power_low_coh) ||
      ((ALIAS_EN != 0) && (slf_frac != {MRM_D_SLF_FRAC_W{1'b0}}) && centre_small);
  assign narrow = narrow_en && !power_low_narrow && (final_before_valid_q || final_after_valid_q) &&
      side_small;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done    <= 1'b0;
      outside <= 1'b0;
      reason  <= {MRM_SPAN_REASON_W{1'b0}};
      beats   <= {MRM_MET_SPAN_BEATS_W{1'b0}};
    end else if (job_start) begin
      done    <= 1'b0;
      outside <= 1'b0;
      reason  <= {MRM_SPAN_REASON_W{1'b0}};
      beats   <= {MRM_MET_SPAN_BEATS_W{1'b0}};
    end else if (abort) begin
      done <= 1'b0;
    end else if (state_q == ST_IDLE && go) begin
      outside <= span_end > {1'b0, LAST_LAG};
    end else if (state_q == ST_FINAL && final_last) begin
      reason <= {weak_path, fail_pre_q, fail_span_q || narrow};
      beats  <= {1'b0, energy_slot} + 1'b1;
    end else begin
      done <= state_q == ST_DONE;
    end
  end

endmodule
