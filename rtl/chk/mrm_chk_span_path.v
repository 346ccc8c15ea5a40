// Span check path of the checker

module mrm_chk_span_path #(
    parameter integer ALIAS_EN = 1
) (
    clk,
    rst_n,
    job_start,
    abort,
    desc,
    prepare,
    count,
    ev_valid,
    ev_event,
    go,
    skip,
    index,
    busy,
    lag_rd,
    lag_e,
    lag_t_i,
    lag_t_q,
    sch_jit_valid,
    sch_jit_s1,
    sch_jit_s2,
    fp_thr_full,
    fp_span_valid,
    fp_span_ready,
    fp_span_first,
    fp_span_last,
    fp_span_end,
    fp_span_inside,
    fp_span_x_i,
    fp_span_x_q,
    fp_span_tail,
    fp_span_slope,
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

  localparam integer OFFSET_W = $clog2(MRM_CHK_LAGS);
  localparam integer EXPL_FIELDS = MRM_CHK_SPAN_MAX + 2;
  localparam integer SLOT_W = 4;
  localparam integer RESULT_W = MRM_SPAN_ALIAS_W + MRM_SPAN_SLOPE_W + MRM_SPAN_CENTRE_W + 1;
  // One queue entry for each lag of the stream, which has at most
  // MRM_SPAN_LAGS_MAX (15)
  localparam integer RESULT_DEPTH = 16;
  localparam integer RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire abort;

  // Only the span fields of the job's descriptor are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_DESC_W-1:0] desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // N is final
  input wire prepare;
  input wire [MRM_CHECKED_W-1:0] count;

  // Pulse events as the checker takes them
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ev_valid;
  input wire [MRM_EV_W-1:0] ev_event;
  /* verilator lint_on UNUSEDSIGNAL */

  // Run at the first path, or take and drop the stream
  input wire go;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire skip;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OFFSET_W-1:0] index;
  output wire busy;
  output wire [OFFSET_W-1:0] lag_rd;
  input wire [MRM_ENERGY_W-1:0] lag_e;
  input wire [MRM_CIR_W-1:0] lag_t_i;
  input wire [MRM_CIR_W-1:0] lag_t_q;

  // Residual sums and first-path stream, inline build only
  input wire sch_jit_valid;
  input wire [MRM_JIT_S1_W-1:0] sch_jit_s1;
  input wire [MRM_JIT_S2_W-1:0] sch_jit_s2;
  input wire [MRM_FP_ENERGY_W-1:0] fp_thr_full;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fp_span_valid;
  output wire fp_span_ready;
  input wire fp_span_first;
  input wire fp_span_last;
  input wire fp_span_end;
  input wire fp_span_inside;
  input wire [MRM_SPAN_AMP_W-1:0] fp_span_x_i;
  input wire [MRM_SPAN_AMP_W-1:0] fp_span_x_q;
  input wire [MRM_SPAN_TAIL_W-1:0] fp_span_tail;
  input wire [MRM_SPAN_SLOPE_RAW_W-1:0] fp_span_slope;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results
  output wire done;
  output wire outside;
  output wire [MRM_SPAN_REASON_W-1:0] reason;
  output wire [MRM_MET_SPAN_BEATS_W-1:0] beats;
  input wire [SLOT_W-1:0] beat_rd;
  output wire [MRM_AXI_DATA_W-1:0] beat_data;

  // Slice the span fields. The verify build has no alias engine, so it
  // reads only SPAN_EN here.
  wire                         span_en;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  MRM_D_SPACING_W-1:0] spacing;
  wire [MRM_ALIAS_DEPTH_W-1:0] depth_field;
  wire [MRM_ALIAS_DEPTH_W-1:0] alias_depth;
  wire [ MRM_D_FP_SHIFT_W-1:0] fp_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  assign span_en     = desc[MRM_D_SPAN_EN_LSB];
  assign spacing     = desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W];
  assign depth_field = desc[MRM_D_ALIAS_DEPTH_LSB+:MRM_D_ALIAS_DEPTH_W];
  assign fp_shift    = desc[MRM_D_FP_SHIFT_LSB+:MRM_D_FP_SHIFT_W];

  // Zero the depth with SPAN_EN clear. The polarity sums run on every job,
  // and an ignored field must not reach them.
  assign alias_depth = span_en ? depth_field : {MRM_ALIAS_DEPTH_W{1'b0}};

  // Alias results
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         recip_valid;
  wire [      MRM_RECIP_W-1:0] recip;
  wire [  MRM_COUNT_LEN_W-1:0] count_len;
  wire                         alias_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         alias_valid;
  wire [ MRM_SPAN_ALIAS_W-1:0] alias_value;
  wire [ MRM_SPAN_SLOPE_W-1:0] alias_slope;
  wire [MRM_SPAN_CENTRE_W-1:0] alias_centre;
  wire                         alias_wide;

  // Engine and queue state, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         sink;
  wire                         started;
  wire                         alias_start;
  wire                         result_valid;
  wire                         held_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (ALIAS_EN != 0) begin : g_alias
      reg                                   sink_q;
      reg                                   started_q;
      wire                                  pairs_done;
      wire [MRM_CORR_SUMS*MRM_POLSUM_W-1:0] corr_sums;
      wire [MRM_PAIR_SUMS*MRM_POLSUM_W-1:0] pair_sums;
      wire                                  gate;
      wire                                  engine_ready;
      wire [                  RESULT_W-1:0] result;
      wire                                  held_valid;
      wire [                  RESULT_W-1:0] held;
      // The span unit counts the lags itself, and the queue never fills
      /* verilator lint_off UNUSEDSIGNAL */
      wire                                  alias_last;
      wire [            RESULT_COUNT_W-1:0] held_count;
      /* verilator lint_on UNUSEDSIGNAL */

      // Sum pulse polarity pairs while the pulses stream
      mrm_chk_pairs pairs (
          .clk        (clk),
          .rst_n      (rst_n),
          .job_start  (job_start),
          .job_end    (abort),
          .spacing    (spacing),
          .alias_depth(alias_depth),
          .in_valid   (ev_valid),
          .in_event   (ev_event),
          .done       (pairs_done),
          .corr_sums  (corr_sums),
          .pair_sums  (pair_sums)
      );

      // Drop the stream of a job whose span check does not run
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sink_q <= 1'b0;
        end else if (job_start || abort) begin
          sink_q <= 1'b0;
        end else if (skip) begin
          sink_q <= 1'b1;
        end
      end

      // Start the engine once RECIP and the sums are final
      assign alias_start = span_en && recip_valid && pairs_done && !started_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          started_q <= 1'b0;
        end else if (job_start || abort) begin
          started_q <= 1'b0;
        end else if (alias_start) begin
          started_q <= 1'b1;
        end
      end

      // Let beats in from the engine's start. Its results wait in a queue
      // for the span unit, so the engine runs beside the evaluation.
      assign sink = sink_q;
      assign started = started_q;
      assign gate = started_q && !sink_q;
      assign fp_span_ready = sink_q || (gate && engine_ready);

      mrm_chk_alias alias_engine (
          .clk        (clk),
          .rst_n      (rst_n),
          .start      (alias_start),
          .abort      (job_start || abort),
          .alias_depth(alias_depth),
          .count      (count),
          .recip      (recip),
          .count_len  (count_len),
          .fp_shift   (fp_shift),
          .corr_sums  (corr_sums),
          .pair_sums  (pair_sums),
          .in_valid   (fp_span_valid && gate),
          .in_ready   (engine_ready),
          .in_first   (fp_span_first),
          .in_last    (fp_span_last),
          .in_end     (fp_span_end),
          .in_inside  (fp_span_inside),
          .in_x_i     (fp_span_x_i),
          .in_x_q     (fp_span_x_q),
          .in_tail    (fp_span_tail),
          .in_slope   (fp_span_slope),
          .out_valid  (result_valid),
          .out_last   (alias_last),
          .out_alias  (result[MRM_SPAN_ALIAS_W-1:0]),
          .out_slope  (result[MRM_SPAN_ALIAS_W+:MRM_SPAN_SLOPE_W]),
          .out_centre (result[MRM_SPAN_ALIAS_W+MRM_SPAN_SLOPE_W+:MRM_SPAN_CENTRE_W]),
          .out_wide   (result[RESULT_W-1])
      );

      // Queue one job's results, one for each streamed lag
      mrm_fifo #(
          .DEPTH(RESULT_DEPTH),
          .WIDTH(RESULT_W)
      ) results (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (job_start || abort),
          .in_valid (result_valid),
          .in_ready (held_in_ready),
          .in_data  (result),
          .out_valid(held_valid),
          .out_ready(alias_ready),
          .out_data (held),
          .count    (held_count)
      );

      assign alias_valid  = held_valid && alias_ready;
      assign alias_value  = held[MRM_SPAN_ALIAS_W-1:0];
      assign alias_slope  = held[MRM_SPAN_ALIAS_W+:MRM_SPAN_SLOPE_W];
      assign alias_centre = held[MRM_SPAN_ALIAS_W+MRM_SPAN_SLOPE_W+:MRM_SPAN_CENTRE_W];
      assign alias_wide   = held[RESULT_W-1];
    end else begin : g_no_alias
      assign sink          = 1'b0;
      assign started       = 1'b0;
      assign alias_start   = 1'b0;
      assign result_valid  = 1'b0;
      assign held_in_ready = 1'b1;
      assign fp_span_ready = 1'b0;
      assign alias_valid   = 1'b0;
      assign alias_value   = {MRM_SPAN_ALIAS_W{1'b0}};
      assign alias_slope   = {MRM_SPAN_SLOPE_W{1'b0}};
      assign alias_centre  = {MRM_SPAN_CENTRE_W{1'b0}};
      assign alias_wide    = 1'b0;
    end
  endgenerate

  // Test the span lags
  mrm_chk_span #(
      .ALIAS_EN(ALIAS_EN)
  ) span (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .abort       (abort),
      .chk_span    (desc[MRM_D_CHK_SPAN_LSB+:MRM_D_CHK_SPAN_W]),
      .pre_span    (desc[MRM_D_PRE_SPAN_LSB+:MRM_D_PRE_SPAN_W]),
      .pre_scale   (desc[MRM_D_PRE_SCALE_LSB+:MRM_D_PRE_SCALE_W]),
      .uex_rel     (desc[MRM_D_UEX_REL_LSB+:MRM_D_UEX_REL_W]),
      .uex_gain    (desc[MRM_D_UEX_GAIN_LSB+:MRM_D_UEX_GAIN_W]),
      .uex_thr     (desc[MRM_D_UEX_THR_LSB+:MRM_D_UEX_THR_W]),
      .coh_min     (desc[MRM_D_COH_MIN_LSB+:MRM_D_COH_MIN_W]),
      .slf_frac    (desc[MRM_D_SLF_FRAC_LSB+:MRM_D_SLF_FRAC_W]),
      .narrow_min  (desc[MRM_D_NARROW_MIN_LSB+:MRM_D_NARROW_MIN_W]),
      .narrow_frac (desc[MRM_D_NARROW_FRAC_LSB+:MRM_D_NARROW_FRAC_W]),
      .expl        (desc[MRM_D_EXPL0_LSB+:EXPL_FIELDS*MRM_D_EXPL_W]),
      .prepare     (prepare && span_en),
      .count       (count),
      .recip_valid (recip_valid),
      .recip       (recip),
      .count_len   (count_len),
      .jit_valid   (sch_jit_valid),
      .jit_s1      (sch_jit_s1),
      .jit_s2      (sch_jit_s2),
      .thr_full    (fp_thr_full),
      .go          (go),
      .index       (index),
      .busy        (busy),
      .lag_rd      (lag_rd),
      .lag_e       (lag_e),
      .lag_t_i     (lag_t_i),
      .lag_t_q     (lag_t_q),
      .alias_ready (alias_ready),
      .alias_valid (alias_valid),
      .alias_value (alias_value),
      .alias_slope (alias_slope),
      .alias_centre(alias_centre),
      .alias_wide  (alias_wide),
      .done        (done),
      .outside     (outside),
      .reason      (reason),
      .beats       (beats),
      .beat_rd     (beat_rd),
      .beat_data   (beat_data)
  );

endmodule
