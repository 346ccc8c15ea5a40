// Marmande-UWB frame path

module mrm_core_frame #(
    parameter VERIFY = 0
) (
    clk,
    rst_n,
    seq_desc,
    seq_arm,
    seq_end,
    seq_mf_gen,
    seq_key_req,
    sts_key_ack,
    sts_key_ok,
    sts_zeroize_job,
    reg_mf_tap_we,
    reg_mf_tap_idx,
    reg_mf_tap_wdata,
    reg_mf_commit,
    mf_taps,
    mf_gen_active,
    mf_gen_committed,
    mf_pending,
    mf_building,
    reg_key_stage_we,
    reg_key_stage_idx,
    reg_key_stage_wdata,
    reg_key_cmd_we,
    reg_key_cmd,
    sts_loaded,
    sts_exhausted,
    sts_busy,
    ing_bind,
    ing_span_done,
    ing_valid,
    ing_sof,
    ing_idx,
    ing_i0,
    ing_q0,
    ing_i1,
    ing_q1,
    mf_valid,
    mf_sof,
    mf_idx,
    mf_i0,
    mf_q0,
    mf_i1,
    mf_q1,
    sch_c_valid,
    sch_c_ready,
    sch_c_event,
    sch_span_valid,
    sch_span_end,
    sch_resid_valid,
    sch_resid_q10,
    fp_place_valid,
    fp_place_found,
    fp_place_lag,
    fp_done,
    fp_no_path,
    fp_lag,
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
    chk_done_span,
    chk_overrun,
    chk_reason,
    chk_n,
    chk_e_fp,
    chk_early,
    chk_agree,
    chk_disp,
    chk_cnt,
    chk_t_i,
    chk_t_q,
    chk_span_reason,
    chk_span_beats,
    dma_met_req,
    dma_met_idx,
    chk_met_valid,
    chk_met_data
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam integer TAP_IDX_W = 4;
  localparam integer TABLE_SET_W = 128;
  localparam integer KEY_IDX_W = 2;
  localparam integer KEY_WORD_W = 32;
  localparam integer KEY_CMD_W = 11;
  localparam integer KEY_BLOCK_W = 128;
  localparam integer COUNT16_W = 16;
  localparam integer CHK_REASON_W = 6;
  localparam integer CHK_TALLY_W = 7;
  localparam integer MET_IDX_W = MRM_MET_IDX_W;

  input wire clk;
  input wire rst_n;

  // Job
  input wire [MRM_DESC_W-1:0] seq_desc;
  input wire seq_arm;
  input wire seq_end;
  input wire [MRM_GEN_W-1:0] seq_mf_gen;
  input wire seq_key_req;
  output wire sts_key_ack;
  output wire sts_key_ok;
  output wire sts_zeroize_job;

  // Filter taps and keys
  input wire reg_mf_tap_we;
  input wire [TAP_IDX_W-1:0] reg_mf_tap_idx;
  input wire [MRM_TAP_W-1:0] reg_mf_tap_wdata;
  input wire reg_mf_commit;
  output wire [TABLE_SET_W-1:0] mf_taps;
  output wire [MRM_GEN_W-1:0] mf_gen_active;
  output wire [MRM_GEN_W-1:0] mf_gen_committed;
  output wire mf_pending;
  output wire mf_building;
  input wire reg_key_stage_we;
  input wire [KEY_IDX_W-1:0] reg_key_stage_idx;
  input wire [KEY_WORD_W-1:0] reg_key_stage_wdata;
  input wire reg_key_cmd_we;
  input wire [KEY_CMD_W-1:0] reg_key_cmd;
  output wire [MRM_KEY_SLOTS-1:0] sts_loaded;
  output wire [MRM_KEY_SLOTS-1:0] sts_exhausted;
  output wire sts_busy;

  // Front end
  input wire ing_bind;
  input wire ing_span_done;
  input wire ing_valid;
  input wire ing_sof;
  input wire [MRM_IDX_W-1:0] ing_idx;
  input wire [MRM_ING_W-1:0] ing_i0;
  input wire [MRM_ING_W-1:0] ing_q0;
  input wire [MRM_ING_W-1:0] ing_i1;
  input wire [MRM_ING_W-1:0] ing_q1;

  // Correlator
  output wire mf_valid;
  output wire mf_sof;
  output wire [MRM_IDX_W-1:0] mf_idx;
  output wire [MRM_MF_W-1:0] mf_i0;
  output wire [MRM_MF_W-1:0] mf_q0;
  output wire [MRM_MF_W-1:0] mf_i1;
  output wire [MRM_MF_W-1:0] mf_q1;
  output wire sch_c_valid;
  input wire sch_c_ready;
  output wire [MRM_EV_W-1:0] sch_c_event;

  // Span and residual
  output wire sch_span_valid;
  output wire [MRM_IDX_W-1:0] sch_span_end;
  output wire sch_resid_valid;
  output wire [COUNT16_W-1:0] sch_resid_q10;

  // First path
  input wire fp_place_valid;
  input wire fp_place_found;
  input wire [MRM_LAG_W-1:0] fp_place_lag;
  input wire fp_done;
  input wire fp_no_path;
  input wire [MRM_LAG_W-1:0] fp_lag;

  // First-path span stream, inline build only
  input wire [MRM_FP_ENERGY_W-1:0] fp_thr_full;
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

  // Checker results
  output wire chk_done_span;
  output wire chk_overrun;
  output wire [CHK_REASON_W-1:0] chk_reason;
  output wire [COUNT16_W-1:0] chk_n;
  output wire [MRM_ENERGY_W-1:0] chk_e_fp;
  output wire [MRM_ENERGY_W-1:0] chk_early;
  output wire [CHK_TALLY_W-1:0] chk_agree;
  output wire [CHK_TALLY_W-1:0] chk_disp;
  output wire [COUNT16_W-1:0] chk_cnt;
  output wire [MRM_CIR_W-1:0] chk_t_i;
  output wire [MRM_CIR_W-1:0] chk_t_q;
  output wire [MRM_SPAN_REASON_W-1:0] chk_span_reason;
  output wire [MRM_MET_SPAN_BEATS_W-1:0] chk_span_beats;
  input wire dma_met_req;
  input wire [MET_IDX_W-1:0] dma_met_idx;
  output wire chk_met_valid;
  output wire [MRM_AXI_DATA_W-1:0] chk_met_data;

  // Derotated samples
  wire                    rot_valid;
  wire                    rot_sof;
  wire [   MRM_IDX_W-1:0] rot_idx;
  wire [   MRM_ROT_W-1:0] rot_i0;
  wire [   MRM_ROT_W-1:0] rot_q0;
  wire [   MRM_ROT_W-1:0] rot_i1;
  wire [   MRM_ROT_W-1:0] rot_q1;

  // Keystream and checker events
  wire                    sts_blk_valid;
  wire                    sts_blk_ready;
  wire [ KEY_BLOCK_W-1:0] sts_blk_data;
  wire                    sch_k_valid;
  wire                    sch_k_ready;
  wire [    MRM_EV_W-1:0] sch_k_event;
  wire [   COUNT16_W-1:0] sch_n_checked;
  wire                    sch_jit_valid;
  wire [MRM_JIT_S1_W-1:0] sch_jit_s1;
  wire [MRM_JIT_S2_W-1:0] sch_jit_s2;

  // Checker outputs that stay here
  wire                    chk_done;
  wire [   MRM_LAG_W-1:0] chk_base;

  // Hold the checker's done until the whole span is in
  generate
    if (VERIFY) begin : g_span_hold
      // With a low base the verify checker finishes early, and SAT_CNT and a
      // late gap must still cover the span. A held done is dropped in the
      // job-end cycle, as the checker drops its own.
      reg chk_done_held_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chk_done_held_q <= 1'b0;
        end else if (seq_end || ing_span_done) begin
          chk_done_held_q <= 1'b0;
        end else if (chk_done) begin
          chk_done_held_q <= 1'b1;
        end
      end

      assign chk_done_span = (chk_done || chk_done_held_q) && ing_span_done && !seq_end;
    end else begin : g_no_hold
      assign chk_done_span = chk_done;
    end
  endgenerate

  mrm_derot derot (
      .clk      (clk),
      .rst_n    (rst_n),
      .seq_desc (seq_desc),
      .ing_valid(ing_valid),
      .ing_sof  (ing_sof),
      .ing_idx  (ing_idx),
      .ing_i0   (ing_i0),
      .ing_q0   (ing_q0),
      .ing_i1   (ing_i1),
      .ing_q1   (ing_q1),
      .rot_valid(rot_valid),
      .rot_sof  (rot_sof),
      .rot_idx  (rot_idx),
      .rot_i0   (rot_i0),
      .rot_q0   (rot_q0),
      .rot_i1   (rot_i1),
      .rot_q1   (rot_q1)
  );

  mrm_mf mf (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_desc        (seq_desc),
      .seq_mf_gen      (seq_mf_gen),
      .ing_bind        (ing_bind),
      .rot_valid       (rot_valid),
      .rot_sof         (rot_sof),
      .rot_idx         (rot_idx),
      .rot_i0          (rot_i0),
      .rot_q0          (rot_q0),
      .rot_i1          (rot_i1),
      .rot_q1          (rot_q1),
      .reg_mf_tap_we   (reg_mf_tap_we),
      .reg_mf_tap_idx  (reg_mf_tap_idx),
      .reg_mf_tap_wdata(reg_mf_tap_wdata),
      .reg_mf_commit   (reg_mf_commit),
      .mf_taps         (mf_taps),
      .mf_gen_active   (mf_gen_active),
      .mf_gen_committed(mf_gen_committed),
      .mf_pending      (mf_pending),
      .mf_building     (mf_building),
      .mf_valid        (mf_valid),
      .mf_sof          (mf_sof),
      .mf_idx          (mf_idx),
      .mf_i0           (mf_i0),
      .mf_q0           (mf_q0),
      .mf_i1           (mf_i1),
      .mf_q1           (mf_q1)
  );

  mrm_stsgen stsgen (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(reg_key_stage_wdata),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .sts_loaded         (sts_loaded),
      .sts_exhausted      (sts_exhausted),
      .sts_busy           (sts_busy),
      .seq_desc           (seq_desc),
      .seq_key_req        (seq_key_req),
      .sts_key_ack        (sts_key_ack),
      .sts_key_ok         (sts_key_ok),
      .seq_arm            (seq_arm),
      .seq_end            (seq_end),
      .sts_zeroize_job    (sts_zeroize_job),
      .sts_blk_valid      (sts_blk_valid),
      .sts_blk_ready      (sts_blk_ready),
      .sts_blk_data       (sts_blk_data)
  );

  mrm_sched sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_desc       (seq_desc),
      .seq_arm        (seq_arm),
      .seq_end        (seq_end),
      .sts_blk_valid  (sts_blk_valid),
      .sts_blk_ready  (sts_blk_ready),
      .sts_blk_data   (sts_blk_data),
      .sch_c_valid    (sch_c_valid),
      .sch_c_ready    (sch_c_ready),
      .sch_c_event    (sch_c_event),
      .sch_k_valid    (sch_k_valid),
      .sch_k_ready    (sch_k_ready),
      .sch_k_event    (sch_k_event),
      .sch_span_valid (sch_span_valid),
      .sch_span_end   (sch_span_end),
      .sch_resid_valid(sch_resid_valid),
      .sch_resid_q10  (sch_resid_q10),
      .sch_n_checked  (sch_n_checked),
      .sch_jit_valid  (sch_jit_valid),
      .sch_jit_s1     (sch_jit_s1),
      .sch_jit_s2     (sch_jit_s2)
  );

  mrm_chk #(
      .DELAY_EN(VERIFY ? 0 : 1)
  ) chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_desc       (seq_desc),
      .seq_arm        (seq_arm),
      .seq_end        (seq_end),
      .mf_valid       (mf_valid),
      .mf_sof         (mf_sof),
      .mf_idx         (mf_idx),
      .mf_i0          (mf_i0),
      .mf_q0          (mf_q0),
      .mf_i1          (mf_i1),
      .mf_q1          (mf_q1),
      .sch_k_valid    (sch_k_valid),
      .sch_k_ready    (sch_k_ready),
      .sch_k_event    (sch_k_event),
      .fp_place_valid (fp_place_valid),
      .fp_place_found (fp_place_found),
      .fp_place_lag   (fp_place_lag),
      .fp_done        (fp_done),
      .fp_no_path     (fp_no_path),
      .fp_lag         (fp_lag),
      .sch_jit_valid  (sch_jit_valid),
      .sch_jit_s1     (sch_jit_s1),
      .sch_jit_s2     (sch_jit_s2),
      .fp_thr_full    (fp_thr_full),
      .fp_span_valid  (fp_span_valid),
      .fp_span_ready  (fp_span_ready),
      .fp_span_first  (fp_span_first),
      .fp_span_last   (fp_span_last),
      .fp_span_end    (fp_span_end),
      .fp_span_inside (fp_span_inside),
      .fp_span_x_i    (fp_span_x_i),
      .fp_span_x_q    (fp_span_x_q),
      .fp_span_tail   (fp_span_tail),
      .fp_span_slope  (fp_span_slope),
      .chk_done       (chk_done),
      .chk_overrun    (chk_overrun),
      .chk_reason     (chk_reason),
      .chk_base       (chk_base),
      .chk_n          (chk_n),
      .chk_e_fp       (chk_e_fp),
      .chk_early      (chk_early),
      .chk_agree      (chk_agree),
      .chk_disp       (chk_disp),
      .chk_cnt        (chk_cnt),
      .chk_t_i        (chk_t_i),
      .chk_t_q        (chk_t_q),
      .chk_span_reason(chk_span_reason),
      .chk_span_beats (chk_span_beats),
      .dma_met_req    (dma_met_req),
      .dma_met_idx    (dma_met_idx),
      .chk_met_valid  (chk_met_valid),
      .chk_met_data   (chk_met_data)
  );

endmodule
