// Descriptor validation

module mrm_seq_validate #(
    parameter VERIFY = 0
) (
    clk,
    rst_n,
    start,
    desc,
    taps_confined,
    done,
    invalid
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [MRM_DESC_W-1:0] desc;
  input wire taps_confined;
  output wire done;
  output wire invalid;

  localparam [MRM_D_SEG_LEN_W-1:0] SEG_MIN = 64;
  localparam [MRM_D_SEG_LEN_W-1:0] SEG_MAX = 4096;
  localparam [MRM_D_WINDOW_W-1:0] WINDOW_MIN = 256;
  localparam [MRM_D_WINDOW_W-1:0] WINDOW_MAX = 1024;
  localparam [MRM_D_WINDOW_W-1:0] WINDOW_MAX_SPACING_4 = 512;
  localparam integer LAG_SUM_W = MRM_LAG_W + 1;
  localparam integer SEGMENTS = 4;
  localparam integer DRIFT_HALF_W = MRM_D_DRIFT_W / 2;
  localparam integer WINDOW_ALIGN_W = 7;
  localparam [MRM_D_SPACING_W-1:0] SPACING_RESERVED = 3;
  localparam [MRM_D_NSEG_W-1:0] NSEG_ONE = 0;
  localparam [MRM_D_NSEG_W-1:0] NSEG_TWO = 1;
  localparam [MRM_D_NSEG_W-1:0] NSEG_THREE = 2;
  localparam [MRM_D_NSEG_W-1:0] NSEG_FOUR = 3;
  localparam [DRIFT_HALF_W-1:0] DRIFT_LOW_POS = MRM_DRIFT_MAX[DRIFT_HALF_W-1:0];
  localparam [DRIFT_HALF_W-1:0] DRIFT_LOW_NEG = -MRM_DRIFT_MAX[DRIFT_HALF_W-1:0];
  localparam [MRM_D_STS_OFFSET_W-1:0] STS_OFFSET_MIN = 16;
  localparam [MRM_D_DC_LOG2_W-1:0] DC_LOG2_MIN = 4;
  localparam [MRM_D_DC_LOG2_W-1:0] DC_LOG2_MAX = 10;
  localparam [MRM_D_MF_SHIFT_W-1:0] MF_SHIFT_MAX = 12;
  localparam [MRM_D_FP_SHIFT_W-1:0] FP_SHIFT_MAX = 10;
  localparam [MRM_D_NF_LOG2_W-1:0] NF_LOG2_MIN = 3;
  localparam [MRM_D_NF_LOG2_W-1:0] NF_LOG2_MAX = 8;
  localparam integer ADDR_ALIGN_W = 3;

  // Span check limits
  localparam integer EXPL_FIELDS = 6;
  localparam integer EXPL_EXP_LSB = 11;
  localparam integer CODE_EXP_W = 5;
  localparam integer COH_EXP_LSB = 7;
  localparam integer COUNT_W = MRM_D_SEG_LEN_W + 2;
  localparam integer DEPTH_SHIFT = 4;
  localparam integer DEPTH_HIGH_W = COUNT_W - DEPTH_SHIFT - MRM_D_ALIAS_DEPTH_W;
  localparam [MRM_D_CHK_SPAN_W-1:0] CHK_SPAN_MAX = MRM_CHK_SPAN_MAX[MRM_D_CHK_SPAN_W-1:0];
  localparam [MRM_D_PRE_SPAN_W-1:0] PRE_SPAN_MAX = MRM_PRE_SPAN_MAX[MRM_D_PRE_SPAN_W-1:0];
  localparam [MRM_D_ALIAS_DEPTH_W-1:0] DEPTH_MAX = MRM_ALIAS_DEPTH_MAX[MRM_D_ALIAS_DEPTH_W-1:0];
  localparam [CODE_EXP_W-1:0] EXPL_EXP_MAX = 21;
  localparam [CODE_EXP_W-1:0] COH_EXP_MAX = 24;
  localparam [MRM_D_THR_FACTOR_W-1:0] THR_FACTOR_SPAN_MIN = 16;

  // Fields
  wire    [    MRM_D_SPACING_W-1:0] spacing;
  wire    [       MRM_D_NSEG_W-1:0] nseg;
  wire                              place;
  wire                              snap_en;
  wire                              met_en;
  wire                              dc_en;
  wire    [    MRM_D_DC_LOG2_W-1:0] dc_log2;
  wire    [   MRM_D_MF_SHIFT_W-1:0] mf_shift;
  wire    [   MRM_D_FP_SHIFT_W-1:0] fp_shift;
  wire    [    MRM_D_NF_LOG2_W-1:0] nf_log2;
  wire    [     MRM_D_WINDOW_W-1:0] window;
  wire    [ MRM_D_STS_OFFSET_W-1:0] sts_offset;
  wire    [    MRM_D_SEG_LEN_W-1:0] seg_len           [   0:SEGMENTS-1];
  wire    [      MRM_D_DRIFT_W-1:0] drift;
  wire    [          MRM_LAG_W-1:0] place_lag;
  wire    [ MRM_D_PRE_OFFSET_W-1:0] pre_offset;
  wire    [ MRM_D_EARLY_SPAN_W-1:0] early_span;
  wire    [       ADDR_ALIGN_W-1:0] snap_addr_low;
  wire    [       ADDR_ALIGN_W-1:0] met_addr_low;

  // Span check fields
  wire                              span_en;
  wire    [   MRM_D_CHK_SPAN_W-1:0] chk_span;
  wire    [MRM_D_ALIAS_DEPTH_W-1:0] alias_depth;
  wire    [   MRM_D_PRE_SPAN_W-1:0] pre_span;
  wire    [  MRM_D_PRE_SCALE_W-1:0] pre_scale;
  wire    [    MRM_D_UEX_THR_W-1:0] uex_thr;
  wire    [    MRM_D_COH_MIN_W-1:0] coh_min;
  wire    [   MRM_D_SLF_FRAC_W-1:0] slf_frac;
  wire    [ MRM_D_NARROW_MIN_W-1:0] narrow_min;
  wire    [MRM_D_NARROW_FRAC_W-1:0] narrow_frac;
  wire    [ MRM_D_THR_FACTOR_W-1:0] thr_factor;
  wire    [         CODE_EXP_W-1:0] expl_exp          [0:EXPL_FIELDS-1];
  wire    [         CODE_EXP_W-1:0] uex_thr_exp;
  wire    [         CODE_EXP_W-1:0] coh_min_exp;
  wire    [         CODE_EXP_W-1:0] narrow_min_exp;
  wire    [        EXPL_FIELDS-1:0] expl_exp_over;
  wire                              expl_exp_bad;
  wire    [            COUNT_W-1:0] seg_count         [   0:SEGMENTS-1];

  // Stage 1
  reg                               busy_s1;
  reg     [           SEGMENTS-1:0] seg_bad_s1;
  reg                               spacing_bad_s1;
  reg                               window_bad_s1;
  reg                               drift_bad_s1;
  reg                               dc_bad_s1;
  reg                               shift_bad_s1;
  reg                               early_bad_s1;
  reg                               place_mode_bad_s1;
  reg                               addr_bad_s1;
  reg                               place_reg_s1;
  reg     [          MRM_LAG_W-1:0] place_lag_s1;
  reg     [ MRM_D_PRE_OFFSET_W-1:0] pre_offset_s1;
  reg     [          LAG_SUM_W-1:0] place_end_s1;
  reg     [          LAG_SUM_W-1:0] window_pre_s1;
  reg                               span_range_bad_s1;
  reg                               span_code_bad_s1;
  reg                               span_build_bad_s1;
  reg                               depth_check_s1;
  reg     [MRM_D_ALIAS_DEPTH_W-1:0] alias_depth_s1;
  reg     [            COUNT_W-1:0] count_pair_s1     [            0:1];
  // The low bits of N fall below the depth bound
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            COUNT_W-1:0] count_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              depth_bad;

  // Stage 2
  reg                               done_s2;
  reg                               invalid_s2;

  wire    [     MRM_D_WINDOW_W-1:0] window_limit;
  reg     [ MRM_D_STS_OFFSET_W-1:0] dc_offset_min;
  wire                              dc_log2_bad;
  reg     [           SEGMENTS-1:0] seg_bad;

  integer                           segment;

  assign spacing = desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W];
  assign nseg = desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W];
  assign place = desc[MRM_D_PLACE_LSB];
  assign snap_en = desc[MRM_D_SNAP_EN_LSB];
  assign met_en = desc[MRM_D_MET_EN_LSB];
  assign dc_en = desc[MRM_D_DC_EN_LSB];
  assign dc_log2 = desc[MRM_D_DC_LOG2_LSB+:MRM_D_DC_LOG2_W];
  assign mf_shift = desc[MRM_D_MF_SHIFT_LSB+:MRM_D_MF_SHIFT_W];
  assign fp_shift = desc[MRM_D_FP_SHIFT_LSB+:MRM_D_FP_SHIFT_W];
  assign nf_log2 = desc[MRM_D_NF_LOG2_LSB+:MRM_D_NF_LOG2_W];
  assign window = desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  assign sts_offset = desc[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W];
  assign seg_len[0] = desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W];
  assign seg_len[1] = desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W];
  assign seg_len[2] = desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W];
  assign seg_len[3] = desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W];
  assign drift = desc[MRM_D_DRIFT_LSB+:MRM_D_DRIFT_W];
  assign place_lag = desc[MRM_D_PLACE_LAG_LSB+:MRM_LAG_W];
  assign pre_offset = desc[MRM_D_PRE_OFFSET_LSB+:MRM_D_PRE_OFFSET_W];
  assign early_span = desc[MRM_D_EARLY_SPAN_LSB+:MRM_D_EARLY_SPAN_W];
  assign snap_addr_low = desc[MRM_D_SNAP_ADDR_LSB+:ADDR_ALIGN_W];
  assign met_addr_low = desc[MRM_D_MET_ADDR_LSB+:ADDR_ALIGN_W];

  assign span_en = desc[MRM_D_SPAN_EN_LSB];
  assign chk_span = desc[MRM_D_CHK_SPAN_LSB+:MRM_D_CHK_SPAN_W];
  assign alias_depth = desc[MRM_D_ALIAS_DEPTH_LSB+:MRM_D_ALIAS_DEPTH_W];
  assign pre_span = desc[MRM_D_PRE_SPAN_LSB+:MRM_D_PRE_SPAN_W];
  assign pre_scale = desc[MRM_D_PRE_SCALE_LSB+:MRM_D_PRE_SCALE_W];
  assign uex_thr = desc[MRM_D_UEX_THR_LSB+:MRM_D_UEX_THR_W];
  assign coh_min = desc[MRM_D_COH_MIN_LSB+:MRM_D_COH_MIN_W];
  assign slf_frac = desc[MRM_D_SLF_FRAC_LSB+:MRM_D_SLF_FRAC_W];
  assign narrow_min = desc[MRM_D_NARROW_MIN_LSB+:MRM_D_NARROW_MIN_W];
  assign narrow_frac = desc[MRM_D_NARROW_FRAC_LSB+:MRM_D_NARROW_FRAC_W];
  assign thr_factor = desc[MRM_D_THR_FACTOR_LSB+:MRM_D_THR_FACTOR_W];

  // Pick the exponents of the coded energies
  genvar expl;
  generate
    for (expl = 0; expl < EXPL_FIELDS - 1; expl = expl + 1) begin : g_expl
      assign expl_exp[expl] = desc[MRM_D_EXPL0_LSB+expl*MRM_D_EXPL_W+EXPL_EXP_LSB+:CODE_EXP_W];
    end
  endgenerate
  assign expl_exp[EXPL_FIELDS-1] = desc[MRM_D_EXPL_PRE_LSB+EXPL_EXP_LSB+:CODE_EXP_W];
  assign uex_thr_exp = uex_thr[EXPL_EXP_LSB+:CODE_EXP_W];
  assign coh_min_exp = coh_min[COH_EXP_LSB+:CODE_EXP_W];
  assign narrow_min_exp = narrow_min[COH_EXP_LSB+:CODE_EXP_W];

  // Flag coded energies past their exponent limit
  generate
    for (expl = 0; expl < EXPL_FIELDS; expl = expl + 1) begin : g_expl_over
      assign expl_exp_over[expl] = (expl_exp[expl] > EXPL_EXP_MAX);
    end
  endgenerate

  assign expl_exp_bad = (uex_thr_exp > EXPL_EXP_MAX) || (|expl_exp_over);

  // Count the checked pulses, every used segment but the placing one
  assign seg_count[0] = place ? {COUNT_W{1'b0}} : {2'b00, seg_len[0]};
  assign seg_count[1] = (nseg >= NSEG_TWO) ? {2'b00, seg_len[1]} : {COUNT_W{1'b0}};
  assign seg_count[2] = (nseg >= NSEG_THREE) ? {2'b00, seg_len[2]} : {COUNT_W{1'b0}};
  assign seg_count[3] = (nseg == NSEG_FOUR) ? {2'b00, seg_len[3]} : {COUNT_W{1'b0}};

  // Limit the window by spacing
  assign window_limit = (spacing == MRM_SPACING_4) ? WINDOW_MAX_SPACING_4 : WINDOW_MAX;

  // Look up the least STS offset, 2^DC_LOG2 + 16
  assign dc_log2_bad = (dc_log2 < DC_LOG2_MIN) || (dc_log2 > DC_LOG2_MAX);
  always @(*) begin
    case (dc_log2)
      4: dc_offset_min = 32;
      5: dc_offset_min = 48;
      6: dc_offset_min = 80;
      7: dc_offset_min = 144;
      8: dc_offset_min = 272;
      9: dc_offset_min = 528;
      10: dc_offset_min = 1040;
      default: dc_offset_min = STS_OFFSET_MIN;
    endcase
    if (!dc_en) begin
      dc_offset_min = STS_OFFSET_MIN;
    end
  end

  // Flag bad used segments
  always @(*) begin
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      seg_bad[segment] = (segment[MRM_D_NSEG_W-1:0] <= nseg) &&
          ((seg_len[segment] < SEG_MIN) || (seg_len[segment] > SEG_MAX));
    end
  end

  // Check each rule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_s1           <= 1'b0;
      seg_bad_s1        <= {SEGMENTS{1'b0}};
      spacing_bad_s1    <= 1'b0;
      window_bad_s1     <= 1'b0;
      drift_bad_s1      <= 1'b0;
      dc_bad_s1         <= 1'b0;
      shift_bad_s1      <= 1'b0;
      early_bad_s1      <= 1'b0;
      place_mode_bad_s1 <= 1'b0;
      addr_bad_s1       <= 1'b0;
      place_reg_s1      <= 1'b0;
      place_lag_s1      <= {MRM_LAG_W{1'b0}};
      pre_offset_s1     <= {MRM_D_PRE_OFFSET_W{1'b0}};
      place_end_s1      <= {LAG_SUM_W{1'b0}};
      window_pre_s1     <= {LAG_SUM_W{1'b0}};
      span_range_bad_s1 <= 1'b0;
      span_code_bad_s1  <= 1'b0;
      span_build_bad_s1 <= 1'b0;
      depth_check_s1    <= 1'b0;
      alias_depth_s1    <= {MRM_D_ALIAS_DEPTH_W{1'b0}};
      count_pair_s1[0]  <= {COUNT_W{1'b0}};
      count_pair_s1[1]  <= {COUNT_W{1'b0}};
    end else begin
      busy_s1 <= start;
      if (start) begin
        seg_bad_s1 <= seg_bad;
        spacing_bad_s1 <= (spacing == SPACING_RESERVED);
        window_bad_s1 <= (window[WINDOW_ALIGN_W-1:0] != {WINDOW_ALIGN_W{1'b0}}) || (window < WINDOW_MIN) ||
            (window > WINDOW_MAX) || (window > window_limit);

        // Compare drift by half words
        drift_bad_s1 <= drift[MRM_D_DRIFT_W-1] ?
            ((drift[MRM_D_DRIFT_W-1:DRIFT_HALF_W] != {DRIFT_HALF_W{1'b1}}) ||
             (drift[DRIFT_HALF_W-1:0] < DRIFT_LOW_NEG)) :
            ((drift[MRM_D_DRIFT_W-1:DRIFT_HALF_W] != {DRIFT_HALF_W{1'b0}}) ||
             (drift[DRIFT_HALF_W-1:0] > DRIFT_LOW_POS));

        dc_bad_s1 <= (dc_en && dc_log2_bad) || (sts_offset < dc_offset_min);
        shift_bad_s1 <= (mf_shift > MF_SHIFT_MAX) || (fp_shift > FP_SHIFT_MAX) ||
            (nf_log2 < NF_LOG2_MIN) || (nf_log2 > NF_LOG2_MAX);
        early_bad_s1 <= (early_span > pre_offset);
        // The verify build binds only at EARLIEST, so EARLY_EN must be set
        place_mode_bad_s1 <= (place && ((nseg == NSEG_ONE) || (VERIFY != 0))) ||
            ((VERIFY != 0) && !desc[MRM_D_EARLY_EN_LSB]);
        addr_bad_s1 <= (snap_en && (snap_addr_low != {ADDR_ALIGN_W{1'b0}})) ||
            (met_en && (met_addr_low != {ADDR_ALIGN_W{1'b0}}));
        place_reg_s1 <= !place;
        place_lag_s1 <= place_lag;
        pre_offset_s1 <= pre_offset;
        place_end_s1 <= {1'b0, place_lag} + MRM_CHK_LAGS[LAG_SUM_W-1:0];
        window_pre_s1 <= {1'b0, window} + {{(LAG_SUM_W - MRM_D_PRE_OFFSET_W) {1'b0}}, pre_offset};

        // Check the span fields
        span_range_bad_s1 <= span_en && ((chk_span > CHK_SPAN_MAX) ||
            (pre_span > PRE_SPAN_MAX) ||
            ({{(MRM_D_PRE_OFFSET_W - MRM_D_PRE_SPAN_W) {1'b0}}, pre_span} > pre_offset) ||
            (uex_thr == {MRM_D_UEX_THR_W{1'b0}}) ||
            ((pre_span != {MRM_D_PRE_SPAN_W{1'b0}}) && (pre_scale == {MRM_D_PRE_SCALE_W{1'b0}})));
        span_code_bad_s1 <= span_en && (expl_exp_bad || (coh_min_exp > COH_EXP_MAX) ||
            (narrow_min_exp > COH_EXP_MAX) ||
            ((narrow_frac != {MRM_D_NARROW_FRAC_W{1'b0}}) &&
             (narrow_min == {MRM_D_NARROW_MIN_W{1'b0}})));
        span_build_bad_s1 <= span_en && (!taps_confined ||
            ((VERIFY != 0) && ((alias_depth != {MRM_D_ALIAS_DEPTH_W{1'b0}}) ||
             (slf_frac != {MRM_D_SLF_FRAC_W{1'b0}}) || (coh_min == {MRM_D_COH_MIN_W{1'b0}}) ||
             (narrow_frac != {MRM_D_NARROW_FRAC_W{1'b0}}))) ||
            ((VERIFY == 0) && ((alias_depth > DEPTH_MAX) || (thr_factor < THR_FACTOR_SPAN_MIN))));
        depth_check_s1 <= span_en && (VERIFY == 0);
        alias_depth_s1 <= alias_depth;
        count_pair_s1[0] <= seg_count[0] + seg_count[1];
        count_pair_s1[1] <= seg_count[2] + seg_count[3];
      end
    end
  end

  // Bound the depth by N / 16
  assign count_sum = count_pair_s1[0] + count_pair_s1[1];
  assign depth_bad = depth_check_s1 && (count_sum[COUNT_W-1-:DEPTH_HIGH_W] == {DEPTH_HIGH_W{1'b0}}) &&
      (count_sum[DEPTH_SHIFT+:MRM_D_ALIAS_DEPTH_W] < alias_depth_s1);

  // Combine the rules
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s2    <= 1'b0;
      invalid_s2 <= 1'b0;
    end else begin
      done_s2 <= busy_s1;
      if (busy_s1) begin
        invalid_s2 <= (|seg_bad_s1) || spacing_bad_s1 || window_bad_s1 || drift_bad_s1 ||
            dc_bad_s1 || shift_bad_s1 || early_bad_s1 || place_mode_bad_s1 || addr_bad_s1 ||
            span_range_bad_s1 || span_code_bad_s1 || span_build_bad_s1 || depth_bad ||
            (place_reg_s1 && ((place_lag_s1 < {{(MRM_LAG_W - MRM_D_PRE_OFFSET_W) {1'b0}}, pre_offset_s1}) ||
                              (place_end_s1 > window_pre_s1)));
      end
    end
  end

  assign done    = done_s2;
  assign invalid = invalid_s2;

endmodule
