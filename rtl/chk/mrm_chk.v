// Marmande-UWB checker

module mrm_chk #(
    parameter integer DELAY_EN    = 1,
    parameter integer WINDOW_ROWS = 16
) (
    clk,
    rst_n,
    seq_desc,
    seq_arm,
    seq_end,
    mf_valid,
    mf_sof,
    mf_idx,
    mf_i0,
    mf_q0,
    mf_i1,
    mf_q1,
    sch_k_valid,
    sch_k_ready,
    sch_k_event,
    fp_place_valid,
    fp_place_found,
    fp_place_lag,
    fp_done,
    fp_no_path,
    fp_lag,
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
    chk_done,
    chk_overrun,
    chk_reason,
    chk_base,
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

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = MRM_CHK_LANES;
  localparam integer LAGS = MRM_CHK_LAGS;
  localparam integer GROUPS = LAGS / LANES;
  localparam integer GROUP_W = $clog2(GROUPS);
  localparam integer OFFSET_W = $clog2(LAGS);
  localparam integer BLOCK_ID_W = MRM_EV_BLOCK_W;
  localparam integer BLK_ADDR_W = BLOCK_ID_W + GROUP_W;
  localparam integer BLK_WORD_W = LANES * 2 * MRM_BLK_W;
  localparam integer SAMPLE_W = 2 * MRM_MF_W;
  localparam integer WINDOW_SAMPLES = LANES * WINDOW_ROWS;
  localparam integer WINDOW_INDEX_W = $clog2(WINDOW_SAMPLES);
  localparam integer COUNT_W = MRM_IDX_W + 1;
  localparam integer TAG_W = GROUP_W + 5 + BLOCK_ID_W;
  localparam integer WORD_W = 32;
  localparam integer DELAY_CYCLES = MRM_DELAY_SAMPLES / 2;
  localparam [COUNT_W-1:0] LANE_STEP = LANES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] OVERRUN_LIMIT = WINDOW_SAMPLES[COUNT_W-1:0] - LANE_STEP;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};
  localparam [MRM_LAG_W-1:0] LAG_SPAN = LAGS[MRM_LAG_W-1:0];
  localparam integer SPAN_SLOT_W = 4;

  input wire clk;
  input wire rst_n;

  // Job
  input wire [MRM_DESC_W-1:0] seq_desc;
  input wire seq_arm;
  input wire seq_end;

  // Filtered samples
  input wire mf_valid;
  input wire mf_sof;
  /* verilator lint_off UNUSEDSIGNAL */
  // The inline build rebuilds the index after the delay line
  input wire [MRM_IDX_W-1:0] mf_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MRM_MF_W-1:0] mf_i0;
  input wire [MRM_MF_W-1:0] mf_q0;
  input wire [MRM_MF_W-1:0] mf_i1;
  input wire [MRM_MF_W-1:0] mf_q1;

  // Pulse events
  input wire sch_k_valid;
  output wire sch_k_ready;
  input wire [MRM_EV_W-1:0] sch_k_event;

  // First path
  input wire fp_place_valid;
  input wire fp_place_found;
  input wire [MRM_LAG_W-1:0] fp_place_lag;
  input wire fp_done;
  input wire fp_no_path;
  input wire [MRM_LAG_W-1:0] fp_lag;

  // Residual sums and the first path's span stream, inline build only
  input wire sch_jit_valid;
  input wire [MRM_JIT_S1_W-1:0] sch_jit_s1;
  input wire [MRM_JIT_S2_W-1:0] sch_jit_s2;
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

  // Results
  output wire chk_done;
  output wire chk_overrun;
  output wire [MRM_CHK_REASON_W-1:0] chk_reason;
  output wire [MRM_LAG_W-1:0] chk_base;
  output wire [MRM_CHECKED_W-1:0] chk_n;
  output wire [MRM_ENERGY_W-1:0] chk_e_fp;
  output wire [MRM_ENERGY_W-1:0] chk_early;
  output wire [MRM_TALLY_W-1:0] chk_agree;
  output wire [MRM_TALLY_W-1:0] chk_disp;
  output wire [MRM_CHECKED_W-1:0] chk_cnt;
  output wire [MRM_CIR_W-1:0] chk_t_i;
  output wire [MRM_CIR_W-1:0] chk_t_q;
  output wire [MRM_SPAN_REASON_W-1:0] chk_span_reason;
  output wire [MRM_MET_SPAN_BEATS_W-1:0] chk_span_beats;

  // Metrics read port
  input wire dma_met_req;
  input wire [MRM_MET_IDX_W-1:0] dma_met_idx;
  output reg chk_met_valid;
  output reg [MRM_AXI_DATA_W-1:0] chk_met_data;

  // Register the descriptor at the input. The sequencer holds it from the
  // key request, at least one cycle before seq_arm rises, so the copy is
  // already the job's at the job start. The copy needs no reset, because it
  // loads in every cycle, in reset too. Only the fields below are used, and
  // synthesis keeps only their flops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MRM_DESC_W-1:0] desc_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    desc_q <= seq_desc;
  end

  // Slice descriptor fields
  wire                          place;
  wire [    MRM_D_WINDOW_W-1:0] window;
  wire [ MRM_D_PLACE_LAG_W-1:0] place_lag;
  wire [MRM_D_PRE_OFFSET_W-1:0] pre_offset;
  wire [MRM_D_EARLY_SPAN_W-1:0] early_span;
  wire [   MRM_D_OVR_THR_W-1:0] ovr_thr;
  wire [   MRM_D_OVR_MAX_W-1:0] ovr_max;
  wire [   MRM_D_COH_THR_W-1:0] coh_thr;
  wire [   MRM_D_PHA_TOL_W-1:0] pha_tol;
  wire [   MRM_D_PHA_MIN_W-1:0] pha_min;
  wire [   MRM_D_E_FLOOR_W-1:0] e_floor;
  wire [   MRM_D_E_NOISE_W-1:0] e_noise;
  wire [   MRM_D_DISP_HI_W-1:0] disp_hi;
  wire [   MRM_D_DISP_LO_W-1:0] disp_lo;
  wire [  MRM_D_DISP_MAX_W-1:0] disp_max;
  wire [ MRM_D_EARLY_THR_W-1:0] early_thr;

  assign place      = desc_q[MRM_D_PLACE_LSB];
  assign window     = desc_q[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  assign place_lag  = desc_q[MRM_D_PLACE_LAG_LSB+:MRM_D_PLACE_LAG_W];
  assign pre_offset = desc_q[MRM_D_PRE_OFFSET_LSB+:MRM_D_PRE_OFFSET_W];
  assign early_span = desc_q[MRM_D_EARLY_SPAN_LSB+:MRM_D_EARLY_SPAN_W];
  assign ovr_thr    = desc_q[MRM_D_OVR_THR_LSB+:MRM_D_OVR_THR_W];
  assign ovr_max    = desc_q[MRM_D_OVR_MAX_LSB+:MRM_D_OVR_MAX_W];
  assign coh_thr    = desc_q[MRM_D_COH_THR_LSB+:MRM_D_COH_THR_W];
  assign pha_tol    = desc_q[MRM_D_PHA_TOL_LSB+:MRM_D_PHA_TOL_W];
  assign pha_min    = desc_q[MRM_D_PHA_MIN_LSB+:MRM_D_PHA_MIN_W];
  assign e_floor    = desc_q[MRM_D_E_FLOOR_LSB+:MRM_D_E_FLOOR_W];
  assign e_noise    = desc_q[MRM_D_E_NOISE_LSB+:MRM_D_E_NOISE_W];
  assign disp_hi    = desc_q[MRM_D_DISP_HI_LSB+:MRM_D_DISP_HI_W];
  assign disp_lo    = desc_q[MRM_D_DISP_LO_LSB+:MRM_D_DISP_LO_W];
  assign disp_max   = desc_q[MRM_D_DISP_MAX_LSB+:MRM_D_DISP_MAX_W];
  assign early_thr  = desc_q[MRM_D_EARLY_THR_LSB+:MRM_D_EARLY_THR_W];

  // Track the job
  reg  running_q;
  wire job_start;
  wire live;

  assign job_start = !running_q && seq_arm && !seq_end;

  // Gate every start and result with live. running_q falls a cycle after
  // seq_end, and nothing of the ended job may start or leave in that cycle.
  assign live = running_q && !seq_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (seq_end) begin
      running_q <= 1'b0;
    end else if (job_start) begin
      running_q <= 1'b1;
    end
  end

  // Delay the sample stream
  wire                  stream_valid;
  wire                  stream_sof;
  wire [ MRM_IDX_W-1:0] stream_index;
  wire [2*SAMPLE_W-1:0] stream_data;

  generate
    if (DELAY_EN != 0) begin : g_delay
      wire                 delayed_valid;
      wire [ 2*SAMPLE_W:0] delayed_word;
      reg  [MRM_IDX_W-1:0] next_index_q;

      mrm_chk_delay #(
          .WIDTH (2 * SAMPLE_W + 1),
          .CYCLES(DELAY_CYCLES)
      ) delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (seq_end),
          .in_valid (mf_valid),
          .in_data  ({mf_sof, mf_q1, mf_i1, mf_q0, mf_i0}),
          .out_valid(delayed_valid),
          .out_data (delayed_word)
      );

      // Rebuild the sample index
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          next_index_q <= {MRM_IDX_W{1'b0}};
        end else if (delayed_valid) begin
          next_index_q <= stream_index + {{(MRM_IDX_W - 2) {1'b0}}, 2'd2};
        end
      end

      assign stream_valid = delayed_valid;
      assign stream_sof   = delayed_word[2*SAMPLE_W];
      assign stream_data  = delayed_word[2*SAMPLE_W-1:0];
      assign stream_index = stream_sof ? {MRM_IDX_W{1'b0}} : next_index_q;
    end else begin : g_direct
      assign stream_valid = mf_valid;
      assign stream_sof   = mf_sof;
      assign stream_data  = {mf_q1, mf_i1, mf_q0, mf_i0};
      assign stream_index = mf_idx;
    end
  endgenerate

  // Fill the sample window
  reg                halted_q;
  reg                got_sof_q;
  reg  [COUNT_W-1:0] written_q;
  wire               window_write;

  assign window_write = running_q && !halted_q && stream_valid && (stream_sof || got_sof_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_sof_q <= 1'b0;
      written_q <= {COUNT_W{1'b0}};
    end else if (job_start) begin
      got_sof_q <= 1'b0;
      written_q <= {COUNT_W{1'b0}};
    end else if (window_write) begin
      got_sof_q <= 1'b1;
      written_q <= {1'b0, stream_index} + {{(COUNT_W - 2) {1'b0}}, 2'd2};
    end
  end

  // Place the checked lags
  reg  [MRM_LAG_W-1:0] base_q;
  reg                  base_valid_q;
  reg                  base_ready_q;
  reg  [  COUNT_W-1:0] base_need_q;
  wire [MRM_LAG_W-1:0] place_source;
  wire [  MRM_LAG_W:0] place_diff;
  wire [MRM_LAG_W-1:0] base_limit;
  wire [MRM_LAG_W-1:0] placed_base;

  assign place_source = fp_place_found ? fp_place_lag : place_lag;
  assign place_diff = {1'b0, place_source} - {{(MRM_LAG_W + 1 - MRM_D_PRE_OFFSET_W) {1'b0}}, pre_offset};
  assign base_limit = window - LAG_SPAN;
  assign placed_base = place_diff[MRM_LAG_W] ? {MRM_LAG_W{1'b0}} :
      (place_diff[MRM_LAG_W-1:0] > base_limit) ? base_limit : place_diff[MRM_LAG_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q       <= {MRM_LAG_W{1'b0}};
      base_valid_q <= 1'b0;
      base_ready_q <= 1'b0;
      base_need_q  <= {COUNT_W{1'b0}};
    end else if (job_start) begin
      base_q <= place ? {MRM_LAG_W{1'b0}} : place_lag - {{(MRM_LAG_W - MRM_D_PRE_OFFSET_W) {1'b0}}, pre_offset};
      base_valid_q <= !place;
      base_ready_q <= 1'b0;
    end else begin
      if (running_q && !base_valid_q && fp_place_valid) begin
        base_q       <= placed_base;
        base_valid_q <= 1'b1;
      end
      base_ready_q <= base_valid_q;
      base_need_q  <= {{(COUNT_W - MRM_LAG_W) {1'b0}}, base_q} + LANE_STEP;
    end
  end

  // Take pulse events
  reg                      event_valid_q;
  reg  [     MRM_EV_W-1:0] event_q;
  wire                     event_checked;
  wire                     event_load;
  wire                     event_drop;
  wire                     event_take;
  wire [    MRM_IDX_W-1:0] event_position;

  reg                      task_valid_q;
  reg  [      GROUP_W-1:0] task_group_q;
  reg  [      COUNT_W-1:0] task_start_q;
  reg  [      COUNT_W-1:0] task_need_q;
  reg                      task_neg_q;
  reg                      task_first_q;
  reg                      task_block_start_q;
  reg                      task_block_last_q;
  reg  [   BLOCK_ID_W-1:0] task_block_id_q;
  reg                      task_last_q;
  reg                      previous_block_last_q;
  reg                      last_issued_q;
  reg  [MRM_CHECKED_W-1:0] checked_q;
  wire                     task_pending;
  wire                     task_issue;
  wire                     task_issue_last;
  wire                     task_overrun;
  wire [      COUNT_W-1:0] task_lead;

  assign event_checked = event_q[MRM_EV_CHECKED_LSB];
  assign event_position = event_q[MRM_EV_POS_LSB+:MRM_IDX_W];
  assign task_pending = running_q && !halted_q && task_valid_q;
  assign task_issue = task_pending && (written_q >= task_need_q);
  assign task_issue_last = task_issue && (task_group_q == LAST_GROUP);
  assign task_lead = written_q - task_need_q;
  assign task_overrun = task_issue && (task_lead > OVERRUN_LIMIT);
  assign event_load = event_valid_q && event_checked && base_ready_q && !last_issued_q &&
      (!task_valid_q || task_issue_last);
  assign event_drop = event_valid_q && !event_checked;
  assign event_take = event_load || event_drop;
  assign sch_k_ready = running_q && !halted_q && (!event_valid_q || event_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else if (job_start || seq_end) begin
      event_valid_q <= 1'b0;
    end else if (sch_k_ready) begin
      event_valid_q <= sch_k_valid;
    end
  end

  // Drop the polarity at a job end
  always @(posedge clk) begin
    if (job_start || seq_end) begin
      event_q[MRM_EV_NEG_LSB] <= 1'b0;
    end else if (sch_k_ready && sch_k_valid) begin
      event_q <= sch_k_event;
    end
  end

  // Issue lag-group tasks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_valid_q          <= 1'b0;
      task_group_q          <= {GROUP_W{1'b0}};
      task_start_q          <= {COUNT_W{1'b0}};
      task_need_q           <= {COUNT_W{1'b0}};
      task_neg_q            <= 1'b0;
      task_first_q          <= 1'b0;
      task_block_start_q    <= 1'b0;
      task_block_last_q     <= 1'b0;
      task_block_id_q       <= {BLOCK_ID_W{1'b0}};
      task_last_q           <= 1'b0;
      previous_block_last_q <= 1'b0;
      last_issued_q         <= 1'b0;
      checked_q             <= {MRM_CHECKED_W{1'b0}};
    end else if (job_start || seq_end) begin
      task_valid_q          <= 1'b0;
      task_neg_q            <= 1'b0;
      previous_block_last_q <= 1'b0;
      last_issued_q         <= 1'b0;
      if (job_start) begin
        checked_q <= {MRM_CHECKED_W{1'b0}};
      end
    end else begin
      if (event_load) begin
        task_valid_q          <= 1'b1;
        task_group_q          <= {GROUP_W{1'b0}};
        task_start_q          <= {1'b0, event_position} + {{(COUNT_W - MRM_LAG_W) {1'b0}}, base_q};
        task_need_q           <= {1'b0, event_position} + base_need_q;
        task_neg_q            <= event_q[MRM_EV_NEG_LSB];
        task_first_q          <= event_q[MRM_EV_CHK_FIRST_LSB];
        task_block_start_q    <= event_q[MRM_EV_CHK_FIRST_LSB] || previous_block_last_q;
        task_block_last_q     <= event_q[MRM_EV_BLOCK_LAST_LSB];
        task_block_id_q       <= event_q[MRM_EV_BLOCK_LSB+:BLOCK_ID_W];
        task_last_q           <= event_q[MRM_EV_LAST_LSB];
        previous_block_last_q <= event_q[MRM_EV_BLOCK_LAST_LSB];
        checked_q             <= checked_q + 1'b1;
      end else if (task_issue_last) begin
        task_valid_q <= 1'b0;
      end else if (task_issue) begin
        task_group_q <= task_group_q + 1'b1;
        task_start_q <= task_start_q + LANE_STEP;
        task_need_q  <= task_need_q + LANE_STEP;
      end
      if (task_issue_last && task_last_q) begin
        last_issued_q <= 1'b1;
      end
    end
  end

  // Halt on window overrun
  reg overrun_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q  <= 1'b0;
      overrun_q <= 1'b0;
    end else if (job_start) begin
      halted_q  <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= task_overrun && live;
      if (task_overrun) begin
        halted_q <= 1'b1;
      end
    end
  end

  assign chk_overrun = overrun_q && live;

  // Read the sample window
  wire                      lane_valid;
  wire [         TAG_W-1:0] lane_tag;
  wire [LANES*SAMPLE_W-1:0] lane_data;

  mrm_chk_window #(
      .LANES    (LANES),
      .ROWS     (WINDOW_ROWS),
      .SAMPLE_W (SAMPLE_W),
      .TAG_WIDTH(TAG_W)
  ) sample_window (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(window_write),
      .wr_index(stream_index[WINDOW_INDEX_W-1:1]),
      .wr_data(stream_data),
      .rd_en(task_pending),
      .rd_valid(task_issue && !task_overrun),
      .rd_start(task_start_q[WINDOW_INDEX_W-1:0]),
      .rd_tag({
        task_group_q,
        task_neg_q,
        task_first_q,
        task_block_start_q,
        task_block_last_q,
        task_block_id_q,
        task_last_q
      }),
      .out_valid(lane_valid),
      .out_tag(lane_tag),
      .out_data(lane_data)
  );

  // Accumulate lags in lanes
  wire                     blk_wr_en;
  wire [   BLK_ADDR_W-1:0] blk_wr_addr;
  wire [   BLK_WORD_W-1:0] blk_wr_data;
  wire                     last_done;
  wire [     OFFSET_W-1:0] met_lag;
  wire [    MRM_CIR_W-1:0] met_t_i;
  wire [    MRM_CIR_W-1:0] met_t_q;
  wire [ MRM_ENERGY_W-1:0] met_e;
  wire [MRM_CHECKED_W-1:0] met_cnt;
  wire [     OFFSET_W-1:0] eval_lag;
  wire [    MRM_CIR_W-1:0] read_t_i;
  wire [    MRM_CIR_W-1:0] read_t_q;
  wire [ MRM_ENERGY_W-1:0] read_e;
  wire [MRM_CHECKED_W-1:0] read_cnt;

  mrm_chk_lanes #(
      .LANES     (LANES),
      .GROUPS    (GROUPS),
      .SAMPLE_W  (MRM_MF_W),
      .SUM_W     (MRM_CIR_W),
      .BLOCK_W   (MRM_BLK_W),
      .PE_W      (MRM_PE_W),
      .ENERGY_W  (MRM_ENERGY_W),
      .COUNT_W   (MRM_CHECKED_W),
      .BLOCK_ID_W(BLOCK_ID_W)
  ) lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .ovr_thr       (ovr_thr),
      .in_valid      (lane_valid),
      .in_group      (lane_tag[TAG_W-1-:GROUP_W]),
      .in_neg        (lane_tag[BLOCK_ID_W+4]),
      .in_first      (lane_tag[BLOCK_ID_W+3]),
      .in_block_start(lane_tag[BLOCK_ID_W+2]),
      .in_block_last (lane_tag[BLOCK_ID_W+1]),
      .in_block_id   (lane_tag[1+:BLOCK_ID_W]),
      .in_last       (lane_tag[0]),
      .in_data       (lane_data),
      .blk_wr_en     (blk_wr_en),
      .blk_wr_addr   (blk_wr_addr),
      .blk_wr_data   (blk_wr_data),
      .last_done     (last_done),
      .met_lag       (met_lag),
      .met_t_i       (met_t_i),
      .met_t_q       (met_t_q),
      .met_e         (met_e),
      .met_cnt       (met_cnt),
      .eval_lag      (eval_lag),
      .eval_t_i      (read_t_i),
      .eval_t_q      (read_t_q),
      .eval_e        (read_e),
      .eval_cnt      (read_cnt)
  );

  // Block-sum RAM. Lanes write it only while tasks run and the evaluation
  // reads it only after the last task, so one port serves both.
  wire                  blk_rd_en;
  wire [BLK_ADDR_W-1:0] blk_rd_addr;
  wire [BLK_WORD_W-1:0] blk_rd_data;

  mrm_ram_sp #(
      .DEPTH(MRM_BLOCKS * GROUPS),
      .WIDTH(BLK_WORD_W)
  ) block_ram (
      .clk    (clk),
      .en     (blk_wr_en || blk_rd_en),
      .wr_en  (blk_wr_en),
      .addr   (blk_wr_en ? blk_wr_addr : blk_rd_addr),
      .wr_data(blk_wr_data),
      .rd_data(blk_rd_data)
  );

  // Wait for tasks and path
  reg                  tasks_done_q;
  reg                  fp_seen_q;
  reg                  fp_no_path_q;
  reg  [MRM_LAG_W-1:0] fp_lag_q;
  reg                  eval_started_q;
  wire                 eval_start;
  wire                 eval_done;
  wire                 path_known;

  assign path_known = (DELAY_EN == 0) || fp_seen_q;
  assign eval_start = live && !halted_q && !eval_started_q && tasks_done_q && path_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tasks_done_q   <= 1'b0;
      fp_seen_q      <= 1'b0;
      fp_no_path_q   <= 1'b0;
      fp_lag_q       <= {MRM_LAG_W{1'b0}};
      eval_started_q <= 1'b0;
    end else if (job_start) begin
      tasks_done_q   <= 1'b0;
      fp_seen_q      <= 1'b0;
      fp_no_path_q   <= 1'b0;
      eval_started_q <= 1'b0;
    end else begin
      if (last_done && last_issued_q) begin
        tasks_done_q <= 1'b1;
      end
      if (running_q && fp_done && !fp_seen_q) begin
        fp_seen_q    <= 1'b1;
        fp_no_path_q <= fp_no_path;
        fp_lag_q     <= fp_lag;
      end
      if (eval_start) begin
        eval_started_q <= 1'b1;
      end
    end
  end

  // Evaluate at the first path
  wire [MRM_CHK_REASON_W-1:0] eval_reason;
  wire [    MRM_ENERGY_W-1:0] eval_e_fp;
  wire [    MRM_ENERGY_W-1:0] eval_early;
  wire [     MRM_TALLY_W-1:0] eval_agree;
  wire [     MRM_TALLY_W-1:0] eval_disp;
  wire [   MRM_CHECKED_W-1:0] eval_cnt;
  wire [       MRM_CIR_W-1:0] eval_t_i;
  wire [       MRM_CIR_W-1:0] eval_t_q;
  wire [        OFFSET_W-1:0] eval_lag_rd;

  mrm_chk_eval #(
      .LANES   (LANES),
      .GROUPS  (GROUPS),
      .BLOCKS  (MRM_BLOCKS),
      .SUM_W   (MRM_CIR_W),
      .BLOCK_W (MRM_BLK_W),
      .ENERGY_W(MRM_ENERGY_W),
      .COUNT_W (MRM_CHECKED_W),
      .LAG_W   (MRM_LAG_W),
      .THR_W   (MRM_D_COH_THR_W),
      .TOL_W   (MRM_D_PHA_TOL_W),
      .REASON_W(MRM_CHK_REASON_W)
  ) eval (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (eval_start),
      .abort      (seq_end),
      .no_path    ((DELAY_EN != 0) && fp_no_path_q),
      .first_lag  ((DELAY_EN != 0) ? fp_lag_q : place_lag),
      .base       (base_q),
      .checked    (checked_q),
      .early_span (early_span),
      .coh_thr    (coh_thr),
      .e_floor    (e_floor),
      .e_noise    (e_noise),
      .pha_tol    (pha_tol),
      .pha_min    (pha_min),
      .disp_hi    (disp_hi),
      .disp_lo    (disp_lo),
      .disp_max   (disp_max),
      .early_thr  (early_thr),
      .ovr_max    (ovr_max),
      .lag_rd     (eval_lag_rd),
      .lag_t_i    (read_t_i),
      .lag_t_q    (read_t_q),
      .lag_e      (read_e),
      .lag_cnt    (read_cnt),
      .blk_rd_en  (blk_rd_en),
      .blk_rd_addr(blk_rd_addr),
      .blk_rd_data(blk_rd_data),
      .done       (eval_done),
      .reason     (eval_reason),
      .e_fp       (eval_e_fp),
      .early      (eval_early),
      .agree      (eval_agree),
      .disp       (eval_disp),
      .cnt        (eval_cnt),
      .t_i        (eval_t_i),
      .t_q        (eval_t_q)
  );

  // Decide whether the span check runs
  wire                      span_en;
  wire                      span_run;
  wire                      span_go;
  wire                      span_skip;
  wire                      span_busy;
  wire [      OFFSET_W-1:0] span_lag_rd;
  wire                      span_done;
  wire                      span_outside;
  wire [   SPAN_SLOT_W-1:0] span_beat_rd;
  wire [MRM_AXI_DATA_W-1:0] span_beat_data;
  wire [     MRM_LAG_W-1:0] span_first_lag;
  // F - B is below 64 once the evaluation has passed OUTSIDE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     MRM_LAG_W-1:0] span_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign span_en = desc_q[MRM_D_SPAN_EN_LSB];
  assign span_run = span_en && !((DELAY_EN != 0) && fp_no_path_q) && !eval_reason[MRM_RSN_OUTSIDE];
  assign span_go = running_q && eval_done && span_run;
  assign span_skip = running_q && eval_done && !span_run;
  assign span_first_lag = (DELAY_EN != 0) ? fp_lag_q : place_lag;
  assign span_offset = span_first_lag - base_q;

  mrm_chk_span_path #(
      .ALIAS_EN(DELAY_EN)
  ) span_path (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .abort         (seq_end),
      .desc          (desc_q),
      .prepare       (eval_start),
      .count         (checked_q),
      .ev_valid      (running_q && event_take),
      .ev_event      (event_q),
      .go            (span_go),
      .skip          (span_skip),
      .index         (span_offset[OFFSET_W-1:0]),
      .busy          (span_busy),
      .lag_rd        (span_lag_rd),
      .lag_e         (read_e),
      .lag_t_i       (read_t_i),
      .lag_t_q       (read_t_q),
      .sch_jit_valid (sch_jit_valid),
      .sch_jit_s1    (sch_jit_s1),
      .sch_jit_s2    (sch_jit_s2),
      .fp_thr_full   (fp_thr_full),
      .fp_span_valid (fp_span_valid),
      .fp_span_ready (fp_span_ready),
      .fp_span_first (fp_span_first),
      .fp_span_last  (fp_span_last),
      .fp_span_end   (fp_span_end),
      .fp_span_inside(fp_span_inside),
      .fp_span_x_i   (fp_span_x_i),
      .fp_span_x_q   (fp_span_x_q),
      .fp_span_tail  (fp_span_tail),
      .fp_span_slope (fp_span_slope),
      .done          (span_done),
      .outside       (span_outside),
      .reason        (chk_span_reason),
      .beats         (chk_span_beats),
      .beat_rd       (span_beat_rd),
      .beat_data     (span_beat_data)
  );

  assign eval_lag   = span_busy ? span_lag_rd : eval_lag_rd;

  // Report OUTSIDE alone when the span runs past the last lag
  assign chk_done   = live && ((eval_done && !span_run) || span_done);
  assign chk_reason = span_outside ? (1 << MRM_RSN_OUTSIDE) : eval_reason;
  assign chk_e_fp   = span_outside ? {MRM_ENERGY_W{1'b0}} : eval_e_fp;
  assign chk_early  = span_outside ? {MRM_ENERGY_W{1'b0}} : eval_early;
  assign chk_agree  = span_outside ? {MRM_TALLY_W{1'b0}} : eval_agree;
  assign chk_disp   = span_outside ? {MRM_TALLY_W{1'b0}} : eval_disp;
  assign chk_cnt    = span_outside ? {MRM_CHECKED_W{1'b0}} : eval_cnt;
  assign chk_t_i    = span_outside ? {MRM_CIR_W{1'b0}} : eval_t_i;
  assign chk_t_q    = span_outside ? {MRM_CIR_W{1'b0}} : eval_t_q;
  assign chk_base   = base_q;
  assign chk_n      = checked_q;

  // Answer metrics reads
  reg                   met_req_q;
  reg [   OFFSET_W-1:0] met_lag_q;
  reg                   met_odd_q;
  reg                   met_span_q;
  reg [SPAN_SLOT_W-1:0] met_slot_q;

  assign met_lag      = met_lag_q;
  assign span_beat_rd = met_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      met_req_q     <= 1'b0;
      chk_met_valid <= 1'b0;
    end else begin
      met_req_q     <= dma_met_req;
      chk_met_valid <= met_req_q;
    end
  end

  always @(posedge clk) begin
    met_lag_q  <= dma_met_idx[OFFSET_W:1];
    met_odd_q  <= dma_met_idx[0];
    met_span_q <= dma_met_idx[MRM_MET_IDX_W-1];
    met_slot_q <= dma_met_idx[SPAN_SLOT_W-1:0];
    if (met_span_q) begin
      chk_met_data <= span_beat_data;
    end else if (met_odd_q) begin
      chk_met_data <= {{(MRM_AXI_DATA_W - WORD_W - MRM_CHECKED_W) {1'b0}}, met_cnt, met_e};
    end else begin
      chk_met_data <= {
        {(WORD_W - MRM_CIR_W) {met_t_q[MRM_CIR_W-1]}},
        met_t_q,
        {(WORD_W - MRM_CIR_W) {met_t_i[MRM_CIR_W-1]}},
        met_t_i
      };
    end
  end

endmodule
