// Result record

module mrm_seq_record #(
    parameter VERIFY = 0
) (
    clk,
    rst_n,
    start,
    done,
    record,
    job_seq,
    job_tag,
    job_sts_offset,
    job_status,
    job_bound,
    job_frame_ts,
    job_strobes,
    job_sat_count,
    fp_q10,
    fp_peak_lag,
    fp_floor,
    fp_thr,
    sch_resid_q10,
    chk_reason,
    chk_span_reason,
    chk_n,
    chk_e_fp,
    chk_early,
    chk_agree,
    chk_disp,
    chk_cnt,
    chk_t_i,
    chk_t_q
);

  `include "mrm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  output wire done;
  output wire [MRM_REC_W-1:0] record;

  // Job
  input wire [MRM_SEQ_W-1:0] job_seq;
  input wire [MRM_D_TAG_W-1:0] job_tag;
  input wire [MRM_D_STS_OFFSET_W-1:0] job_sts_offset;
  input wire [MRM_STATUS_W-1:0] job_status;
  input wire job_bound;
  input wire [MRM_TS_W-1:0] job_frame_ts;
  input wire [MRM_STROBES_W-1:0] job_strobes;
  input wire [MRM_SAT_CNT_W-1:0] job_sat_count;

  // First path
  input wire [MRM_Q10_W-1:0] fp_q10;
  input wire [MRM_LAG_W-1:0] fp_peak_lag;
  input wire [MRM_ENERGY_W-1:0] fp_floor;
  input wire [MRM_ENERGY_W-1:0] fp_thr;
  input wire [MRM_RESID_W-1:0] sch_resid_q10;

  // Checker
  input wire [MRM_CHK_REASON_W-1:0] chk_reason;
  input wire [MRM_SPAN_REASON_W-1:0] chk_span_reason;
  input wire [MRM_CHECKED_W-1:0] chk_n;
  input wire [MRM_ENERGY_W-1:0] chk_e_fp;
  input wire [MRM_ENERGY_W-1:0] chk_early;
  input wire [MRM_TALLY_W-1:0] chk_agree;
  input wire [MRM_TALLY_W-1:0] chk_disp;
  input wire [MRM_CHECKED_W-1:0] chk_cnt;
  input wire [MRM_CIR_W-1:0] chk_t_i;
  input wire [MRM_CIR_W-1:0] chk_t_q;

  localparam integer STEP_W = 3;
  localparam [STEP_W-1:0] STEP_BASE_LOW = 0;
  localparam [STEP_W-1:0] STEP_BASE_HIGH = 1;
  localparam [STEP_W-1:0] STEP_SUM_LOW = 2;
  localparam [STEP_W-1:0] STEP_SUM_MID = 3;
  localparam [STEP_W-1:0] STEP_SUM_HIGH = 4;
  localparam [STEP_W-1:0] STEP_PACK = 5;
  localparam integer TS_LOW_W = 24;
  localparam integer TS_HIGH_W = MRM_TS_W - TS_LOW_W;
  localparam integer SUM_LOW_W = 22;
  localparam integer SUM_MID_W = 22;
  localparam integer Q6_TS_W = 64;
  localparam integer WORD_W = 32;
  localparam integer HALF_W = 16;
  localparam integer SUM_HIGH_W = Q6_TS_W - SUM_LOW_W - SUM_MID_W;
  localparam integer FINE_SHIFT = MRM_Q10_BITS - MRM_Q6_BITS;
  localparam integer DIFF_W = MRM_Q10_W + 1;
  localparam integer ROUND_W = DIFF_W - FINE_SHIFT;
  localparam integer RESID_Q6_W = MRM_RESID_W - FINE_SHIFT;
  localparam integer Q6_SHIFT = MRM_Q6_BITS;
  localparam [DIFF_W-1:0] ROUND_HALF = 1 << (FINE_SHIFT - 1);

  reg                     active_q;
  reg  [      STEP_W-1:0] step_q;
  reg  [   MRM_REC_W-1:0] record_q;

  // Timestamp slices
  reg  [      TS_LOW_W:0] base_low_q;
  reg  [     TS_HIGH_W:0] base_high_q;
  reg  [      DIFF_W-1:0] diff_q;
  reg  [     ROUND_W-1:0] diff_q6_q;
  reg  [    MRM_Q6_W-1:0] fp_q6_q;
  reg  [  RESID_Q6_W-1:0] resid_q6_q;
  reg  [     SUM_LOW_W:0] sum_low_q;
  reg  [     SUM_MID_W:0] sum_mid_q;
  reg  [  SUM_HIGH_W-1:0] sum_high_q;

  wire [     Q6_TS_W-1:0] base_q6;
  wire [     Q6_TS_W-1:0] diff_wide;
  // The bits below 1/64 fall away after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      DIFF_W-1:0] diff_round;
  wire [   MRM_Q10_W-1:0] fp_round;
  wire [ MRM_RESID_W-1:0] resid_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    status_ok;
  wire                    status_no_path;
  wire                    fp_valid;
  wire                    fp_stats_valid;
  wire                    resid_valid;
  wire [MRM_REASON_W-1:0] reason;
  wire                    pass;
  wire [     Q6_TS_W-1:0] ts_q6;

  // Walk steps once per record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      step_q   <= STEP_BASE_LOW;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        step_q   <= STEP_BASE_LOW;
      end else if (active_q) begin
        if (step_q == STEP_PACK) begin
          active_q <= 1'b0;
        end
        step_q <= step_q + 1'b1;
      end
    end
  end

  assign base_q6 = {
    {(Q6_TS_W - MRM_TS_W - 1 - Q6_SHIFT) {1'b0}},
    base_high_q,
    base_low_q[TS_LOW_W-1:0],
    {Q6_SHIFT{1'b0}}
  };
  assign diff_wide = {{(Q6_TS_W - ROUND_W) {diff_q6_q[ROUND_W-1]}}, diff_q6_q};

  // Round the fine values to 1/64 once
  assign diff_round = diff_q + ROUND_HALF;
  assign fp_round = fp_q10 + ROUND_HALF[MRM_Q10_W-1:0];
  assign resid_round = sch_resid_q10 + ROUND_HALF[MRM_RESID_W-1:0];

  // Form TS_Q6 slice by slice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_low_q  <= {(TS_LOW_W + 1) {1'b0}};
      base_high_q <= {(TS_HIGH_W + 1) {1'b0}};
      diff_q      <= {DIFF_W{1'b0}};
      diff_q6_q   <= {ROUND_W{1'b0}};
      fp_q6_q     <= {MRM_Q6_W{1'b0}};
      resid_q6_q  <= {RESID_Q6_W{1'b0}};
      sum_low_q   <= {(SUM_LOW_W + 1) {1'b0}};
      sum_mid_q   <= {(SUM_MID_W + 1) {1'b0}};
      sum_high_q  <= {SUM_HIGH_W{1'b0}};
    end else if (active_q) begin
      case (step_q)
        STEP_BASE_LOW: begin
          base_low_q <= {1'b0, job_frame_ts[TS_LOW_W-1:0]} +
              {{(TS_LOW_W + 1 - MRM_D_STS_OFFSET_W) {1'b0}}, job_sts_offset};
          diff_q <= {fp_q10[MRM_Q10_W-1], fp_q10} -
              {{(DIFF_W - MRM_RESID_W) {sch_resid_q10[MRM_RESID_W-1]}}, sch_resid_q10};
          fp_q6_q <= fp_round[MRM_Q10_W-1:FINE_SHIFT];
          resid_q6_q <= resid_round[MRM_RESID_W-1:FINE_SHIFT];
        end
        STEP_BASE_HIGH: begin
          base_high_q <= {1'b0, job_frame_ts[MRM_TS_W-1:TS_LOW_W]} +
              {{TS_HIGH_W{1'b0}}, base_low_q[TS_LOW_W]};
          diff_q6_q <= diff_round[DIFF_W-1:FINE_SHIFT];
        end
        STEP_SUM_LOW: begin
          sum_low_q <= {1'b0, base_q6[SUM_LOW_W-1:0]} + {1'b0, diff_wide[SUM_LOW_W-1:0]};
        end
        STEP_SUM_MID: begin
          sum_mid_q <= {1'b0, base_q6[SUM_LOW_W+:SUM_MID_W]} +
              {1'b0, diff_wide[SUM_LOW_W+:SUM_MID_W]} + {{SUM_MID_W{1'b0}}, sum_low_q[SUM_LOW_W]};
        end
        STEP_SUM_HIGH: begin
          sum_high_q <= base_q6[Q6_TS_W-1-:SUM_HIGH_W] + diff_wide[Q6_TS_W-1-:SUM_HIGH_W] +
              {{(SUM_HIGH_W - 1) {1'b0}}, sum_mid_q[SUM_MID_W]};
        end
        default: ;
      endcase
    end
  end

  assign ts_q6 = {sum_high_q, sum_mid_q[SUM_MID_W-1:0], sum_low_q[SUM_LOW_W-1:0]};

  // Select fields by status
  assign status_ok = (job_status == MRM_ST_OK);
  assign status_no_path = (job_status == MRM_ST_NO_PATH);
  assign fp_valid = status_ok && (VERIFY == 0);
  assign fp_stats_valid = (status_ok || status_no_path) && (VERIFY == 0);
  assign resid_valid = status_ok || status_no_path;
  assign reason = {
    status_ok ? chk_span_reason : {MRM_SPAN_REASON_W{1'b0}},
    status_no_path,
    status_ok ? chk_reason : {MRM_CHK_REASON_W{1'b0}}
  };
  assign pass = status_ok && (reason == {MRM_REASON_W{1'b0}});

  // Pack the record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= {MRM_REC_W{1'b0}};
    end else if (active_q && (step_q == STEP_PACK)) begin
      record_q <= {MRM_REC_W{1'b0}};
      record_q[MRM_R_SEQ_LSB+:MRM_SEQ_W] <= job_seq;
      record_q[MRM_R_STATUS_LSB+:MRM_STATUS_W] <= job_status;
      record_q[MRM_R_PASS_LSB] <= pass;
      record_q[MRM_R_REASON_LSB+:MRM_REASON_W] <= reason;
      record_q[MRM_R_TAG_LSB+:MRM_D_TAG_W] <= job_tag;
      if (job_bound) begin
        record_q[MRM_R_FRAME_TS_LSB+:MRM_TS_W] <= job_frame_ts;
        record_q[MRM_R_STROBES_LSB+:MRM_STROBES_W] <= job_strobes;
        record_q[MRM_R_SAT_CNT_LSB+:MRM_SAT_CNT_W] <= job_sat_count;
      end
      if (fp_valid) begin
        record_q[MRM_R_TS_Q6_LSB+:Q6_TS_W] <= ts_q6;
        record_q[MRM_R_FP_Q6_LSB+:WORD_W] <= {{(WORD_W - MRM_Q6_W) {fp_q6_q[MRM_Q6_W-1]}}, fp_q6_q};
      end
      if (resid_valid) begin
        record_q[MRM_R_RESID_Q6_LSB+:MRM_RESID_W] <= {
          {FINE_SHIFT{resid_q6_q[RESID_Q6_W-1]}}, resid_q6_q
        };
      end
      if (fp_stats_valid) begin
        record_q[MRM_R_PEAK_LAG_LSB+:HALF_W] <= {{(HALF_W - MRM_LAG_W) {1'b0}}, fp_peak_lag};
        record_q[MRM_R_FLOOR_LSB+:MRM_ENERGY_W] <= fp_floor;
        record_q[MRM_R_THRESHOLD_LSB+:MRM_ENERGY_W] <= fp_thr;
      end
      if (status_ok) begin
        record_q[MRM_R_E_FP_LSB+:MRM_ENERGY_W] <= chk_e_fp;
        record_q[MRM_R_EARLY_SUM_LSB+:MRM_ENERGY_W] <= chk_early;
        record_q[MRM_R_N_CHECKED_LSB+:MRM_CHECKED_W] <= chk_n;
        record_q[MRM_R_AGREE_LSB+:MRM_TALLY_W] <= chk_agree;
        record_q[MRM_R_DISP_CNT_LSB+:MRM_TALLY_W] <= chk_disp;
        record_q[MRM_R_OVR_CNT_LSB+:MRM_CHECKED_W] <= chk_cnt;
        record_q[MRM_R_T_I_LSB+:WORD_W] <= {{(WORD_W - MRM_CIR_W) {chk_t_i[MRM_CIR_W-1]}}, chk_t_i};
        record_q[MRM_R_T_Q_LSB+:WORD_W] <= {{(WORD_W - MRM_CIR_W) {chk_t_q[MRM_CIR_W-1]}}, chk_t_q};
      end
    end
  end

  assign done   = active_q && (step_q == STEP_PACK);
  assign record = record_q;

endmodule
