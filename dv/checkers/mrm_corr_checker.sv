// Correlator checker

module mrm_corr_checker #(
    parameter int LANES     = 128,
    parameter int WMAX      = 1024,
    parameter int ROWS      = WMAX / LANES,
    parameter int ROW_W     = $clog2(ROWS),
    parameter int IDX_W     = 20,
    parameter int KEY_W     = 9,
    parameter int OPEN      = 128,
    parameter int INFO_W    = 17,
    parameter int TRACK_LAG = LANES + LANES / 2 + 1,
    parameter int BANK_SIZE = (LANES < 16) ? LANES : 16,
    parameter int BANKS     = LANES / BANK_SIZE
) (
    clk,
    rst_n,
    seq_arm,
    seq_end,
    seq_desc,
    run,
    clear,
    pulse_info,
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
    cor_done,
    cor_overrun,
    cor_wb_valid,
    cor_rd_valid,
    cor_rd_tag,
    cor_rd_row,
    cor_lane_valid,
    cor_lane_i,
    cor_lane_q,
    fp_rd_req,
    fp_rd_row,
    dma_rd_req,
    dma_rd_lane,
    bank_req,
    wr_count,
    table_empty,
    issue,
    cand_ready,
    head_wb,
    wb_hold,
    low_first,
    head_key,
    issue_start,
    late,
    window_overrun,
    pipe_busy,
    task_valid_s3,
    ext_valid,
    task_valid_s4,
    task_row_s4,
    task_first_s3,
    task_pulse_s3,
    sum_s4
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  `include "mrm_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic seq_arm;
  input logic seq_end;
  input logic [MRM_DESC_W-1:0] seq_desc;
  input logic run;
  input logic clear;
  input logic [INFO_W-1:0] pulse_info[OPEN];
  input logic mf_valid;
  input logic mf_sof;
  input logic [MRM_IDX_W-1:0] mf_idx;
  input logic [MRM_MF_W-1:0] mf_i0;
  input logic [MRM_MF_W-1:0] mf_q0;
  input logic [MRM_MF_W-1:0] mf_i1;
  input logic [MRM_MF_W-1:0] mf_q1;
  input logic sch_c_valid;
  input logic sch_c_ready;
  input logic [MRM_EV_W-1:0] sch_c_event;
  input logic cor_done;
  input logic cor_overrun;
  input logic cor_wb_valid;
  input logic cor_rd_valid;
  input logic cor_rd_tag;
  input logic [ROW_W-1:0] cor_rd_row;
  input logic cor_lane_valid;
  input logic [MRM_CIR_W-1:0] cor_lane_i;
  input logic [MRM_CIR_W-1:0] cor_lane_q;
  input logic fp_rd_req;
  input logic [ROW_W-1:0] fp_rd_row;
  input logic dma_rd_req;
  input logic [$clog2(LANES)-1:0] dma_rd_lane;
  input logic [BANKS-1:0] bank_req;
  input logic [IDX_W-1:0] wr_count;
  input logic table_empty;
  input logic [ROWS-1:0] issue;
  input logic [ROWS-1:0] cand_ready;
  input logic [ROWS-1:0] head_wb;
  input logic wb_hold;
  input logic [ROWS*(ROWS-1)/2-1:0] low_first;
  input logic [ROWS*KEY_W-1:0] head_key;
  input logic [KEY_W-2:0] issue_start;
  input logic late;
  input logic window_overrun;
  input logic pipe_busy;
  input logic task_valid_s3;
  input logic ext_valid;
  input logic task_valid_s4;
  input logic [ROW_W-1:0] task_row_s4;
  input logic task_first_s3;
  input logic [MRM_EV_PULSE_W-1:0] task_pulse_s3;
  input logic [LANES*2*MRM_CIR_W-1:0] sum_s4;

  localparam int TRACK_ROW = (TRACK_LAG / LANES) % ROWS;
  localparam int TRACK_LANE = TRACK_LAG % LANES;
  localparam int TERMS = 256;
  localparam int POS_LSB = MRM_EV_POS_LSB;
  localparam int NEG_BIT = MRM_EV_NEG_LSB;

  // Handshakes and bus order
  a_reset_closed :
  assert property (@(posedge clk) reset_seen && !rst_n |->
      !sch_c_ready && !cor_rd_valid && !cor_lane_valid && !cor_wb_valid)
  else $error("mrm_corr %m: port open in reset");

  a_event_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      sch_c_valid && !sch_c_ready |=> sch_c_valid && $stable(
      sch_c_event
  ))
  else $error("mrm_corr %m: event dropped or changed while waiting");

  a_sample_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) run && mf_valid |->
      mf_idx[IDX_W-1:0] == wr_count)
  else $error("mrm_corr %m: sample pair %0d out of order", mf_idx);

  a_sof_at_zero :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) mf_valid && mf_sof |-> mf_idx == '0)
  else $error("mrm_corr %m: start of frame at a nonzero index");

  a_one_issue :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $onehot0(issue))
  else $error("mrm_corr %m: more than one task issued");

  // A row whose head is a write-back task sits out while the hold is on
  logic [ROWS-1:0] eligible;
  logic [ROWS-1:0] wb_held;

  assign wb_held  = cand_ready & head_wb & {ROWS{wb_hold}};
  assign eligible = cand_ready & ~wb_held;

  a_issue_when_ready :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) run && (|eligible) |-> (|issue))
  else $error("mrm_corr %m: no task issued while rows are ready");

  a_issue_eligible :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) (issue & ~eligible) == '0)
  else $error("mrm_corr %m: task issued from a row that is not ready or is held");

  // Every pair of ready rows is ordered by its head keys
  for (genvar low = 0; low < ROWS; low++) begin : g_age_low
    for (genvar high = low + 1; high < ROWS; high++) begin : g_age_high
      localparam int BIT = low * ROWS - low * (low + 1) / 2 + high - low - 1;
      logic [KEY_W-1:0] difference;

      assign difference = head_key[KEY_W*high+:KEY_W] - head_key[KEY_W*low+:KEY_W];

      a_age_order :
      assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
          cand_ready[low] && cand_ready[high] |-> low_first[BIT] == !difference[KEY_W-1])
      else $error("mrm_corr %m: age bit of rows %0d and %0d disagrees with their keys", low, high);
    end
  end

  a_read_not_busy :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ext_valid |-> !task_valid_s3)
  else $error("mrm_corr %m: CIR read requested while a task is in flight");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      (fp_rd_req || dma_rd_req) && !pipe_busy && table_empty |-> ##2 cor_rd_valid)
  else $error("mrm_corr %m: read not answered two cycles after its request");

  // An fp answer always follows its own request
  a_fp_answer_requested :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      cor_rd_valid && !cor_rd_tag |-> $past(
      fp_rd_req, 2
  ) && cor_rd_row == $past(
      fp_rd_row, 2
  ))
  else $error("mrm_corr %m: fp row answer without an fp request for that row two cycles before");

  a_read_exclusive :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(fp_rd_req && dma_rd_req))
  else $error("mrm_corr %m: fp and the DMA read the CIR in one cycle");

  // A DMA request reads only the bank that holds its lane
  a_lane_one_bank :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      dma_rd_req |-> bank_req == BANKS'(1) << (int'(dma_rd_lane) / BANK_SIZE))
  else $error("mrm_corr %m: DMA read of lane %0d requested banks %b", dma_rd_lane, bank_req);

  a_row_every_bank :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_rd_req |-> &bank_req)
  else $error("mrm_corr %m: fp read requested banks %b, not every bank", bank_req);

  a_bank_requested :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !fp_rd_req && !dma_rd_req |-> bank_req == '0)
  else $error("mrm_corr %m: bank read requested with no reader asking");

  a_lane_latency :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      dma_rd_req && !pipe_busy && table_empty |-> ##3 cor_lane_valid)
  else $error("mrm_corr %m: DMA lane not answered three cycles after its request");

  a_lane_requested :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cor_lane_valid |-> $past(
      dma_rd_req, 3
  ))
  else $error("mrm_corr %m: DMA lane answered with no request three cycles earlier");

  // The lane register loads only for a DMA answer, so fp row reads leave it alone
  a_lane_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !cor_lane_valid |-> $stable(
      {cor_lane_i, cor_lane_q}
  ))
  else $error("mrm_corr %m: DMA lane register changed with no DMA answer");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cor_done && run |-> table_empty && !pipe_busy)
  else $error("mrm_corr %m: done while tasks remain");

  a_done_low_at_arm :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $rose(seq_arm) |=> !cor_done)
  else $error("mrm_corr %m: done high after arm");

  // Load bound. A legal job gives W / LANES tasks per pulse and at least that
  // many cycles per pulse, apart from drift slips. The oldest-first choice
  // then keeps every task within a few rows' worth of cycles of its ready
  // time, far inside the sample window, so no legal job may overrun.
  localparam int WINDOW_SAMPLES = 1 << (KEY_W - 1);
  localparam int SHORTFALL_MAX = 24;
  localparam int BACKLOG_SLACK = 8;
  localparam int SPACING_W = MRM_D_SPACING_W;
  localparam int DRIFT_W = MRM_D_DRIFT_W;

  logic                             overrun_expected;
  logic        [MRM_D_WINDOW_W-1:0] window;
  logic        [     SPACING_W-1:0] desc_spacing;
  logic signed [       DRIFT_W-1:0] desc_drift;
  int                               active_rows;
  int                               spacing_chips;
  logic                             desc_legal;
  logic                             stream_legal;
  logic                             first_event_q;
  logic        [         IDX_W-1:0] previous_pos_q;
  logic                             crowded_q;
  logic                             late_seen_q;
  logic                             seg1_last_seen_q;
  logic                             seg1_last_again_q;
  int                               shortfall_q;
  int                               backlog_limit;
  int                               issue_age;
  int                               backlog_peak_q;

  // Set by a testbench around a job that feeds a late event on purpose
  initial overrun_expected = 1'b0;

  assign window = seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  assign desc_spacing = seq_desc[MRM_D_SPACING_LSB+:SPACING_W];
  assign desc_drift = seq_desc[MRM_D_DRIFT_LSB+:DRIFT_W];
  assign active_rows = int'(window) / LANES;
  assign spacing_chips = 4 << desc_spacing;

  // Check the descriptor against the specification's validation rules
  assign desc_legal = desc_spacing != 2'd3 && int'(window) % LANES == 0 &&
      int'(window) >= 2 * LANES && int'(window) <= WMAX && int'(window) <= LANES * spacing_chips &&
      desc_drift >= -MRM_DRIFT_MAX && desc_drift <= MRM_DRIFT_MAX;

  // Measure the load that the event stream really gives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_event_q     <= 1'b1;
      crowded_q         <= 1'b0;
      late_seen_q       <= 1'b0;
      shortfall_q       <= 0;
      seg1_last_seen_q  <= 1'b0;
      seg1_last_again_q <= 1'b0;
    end else if ($rose(seq_arm) || seq_end) begin
      first_event_q     <= 1'b1;
      crowded_q         <= 1'b0;
      late_seen_q       <= 1'b0;
      shortfall_q       <= 0;
      seg1_last_seen_q  <= 1'b0;
      seg1_last_again_q <= 1'b0;
    end else begin
      if (sch_c_valid && sch_c_ready) begin
        int interval;
        interval = int'(sch_c_event[POS_LSB+:IDX_W]) - int'(previous_pos_q);
        first_event_q <= 1'b0;

        // A legal job has one pulse with SEG1_LAST
        if (sch_c_event[MRM_EV_SEG1_LAST_LSB]) begin
          seg1_last_seen_q <= 1'b1;
          if (seg1_last_seen_q) seg1_last_again_q <= 1'b1;
        end
        if (!first_event_q && !sch_c_event[MRM_EV_SEG_FIRST_LSB]) begin
          if (interval < 2 * active_rows - 1) begin
            crowded_q <= 1'b1;
          end else if (interval < 2 * active_rows) begin
            shortfall_q <= shortfall_q + 2 * active_rows - interval;
          end
        end
      end
      if (late) begin
        late_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sch_c_valid && sch_c_ready) begin
      previous_pos_q <= sch_c_event[POS_LSB+:IDX_W];
    end
  end

  assign stream_legal = active_rows >= 1 && active_rows <= ROWS && int'(window) % LANES == 0 &&
      !crowded_q && shortfall_q <= SHORTFALL_MAX && !late_seen_q && !late && !seg1_last_again_q;

  // Age of the issued task in samples since its last sample arrived
  assign issue_age = int'((wr_count[KEY_W-2:0] - issue_start - (KEY_W - 1)'(LANES)) %
                          WINDOW_SAMPLES);
  assign backlog_limit = 2 * (active_rows + BACKLOG_SLACK) + shortfall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_peak_q <= 0;
    end else if ($rose(seq_arm)) begin
      backlog_peak_q <= 0;
    end else if (run && (|issue) && issue_age > backlog_peak_q) begin
      backlog_peak_q <= issue_age;
    end
  end

  // Report the peak backlog of each job
  always @(posedge clk) begin
    if (reset_seen && rst_n && run && $rose(cor_done) && stream_legal) begin
      $display("mrm_corr %m: backlog peak %0d samples, bound %0d, window %0d", backlog_peak_q,
               backlog_limit, WINDOW_SAMPLES - LANES - 4);
    end
  end

  a_backlog_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      run && stream_legal && (|issue) |-> issue_age <= backlog_limit)
  else
    $error(
        "mrm_corr %m: task issued %0d samples after it was ready, bound %0d",
        issue_age,
        backlog_limit
    );

  // Write-back spacing. The issue logic holds a write-back task until the
  // one before is WB_GAP cycles old, the time the fp reader takes per row,
  // so the spacing holds for every event stream. The gap is counted across
  // job ends too, as the fp proof assumes it.
  localparam int WB_GAP = (LANES > MRM_FP_PAR) ? LANES / MRM_FP_PAR : 1;

  int   wb_gap_q;
  int   wb_gap_min_q;
  int   wb_held_cycles_q;
  int   wb_passed_cycles_q;
  logic wb_passed;

  // Flag a younger row that issues past an older held row
  always_comb begin
    wb_passed = 1'b0;
    for (int low = 0; low < ROWS; low++) begin
      for (int high = low + 1; high < ROWS; high++) begin
        int pair;
        pair = low * ROWS - low * (low + 1) / 2 + high - low - 1;
        if (wb_held[low] && issue[high] && low_first[pair]) wb_passed = 1'b1;
        if (wb_held[high] && issue[low] && !low_first[pair]) wb_passed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_gap_q <= LANES;
    end else if (cor_wb_valid) begin
      wb_gap_q <= 1;
    end else if (wb_gap_q < LANES) begin
      wb_gap_q <= wb_gap_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_gap_min_q       <= LANES;
      wb_held_cycles_q   <= 0;
      wb_passed_cycles_q <= 0;
    end else if ($rose(seq_arm)) begin
      wb_gap_min_q       <= LANES;
      wb_held_cycles_q   <= 0;
      wb_passed_cycles_q <= 0;
    end else begin
      if (cor_wb_valid && wb_gap_q < wb_gap_min_q) wb_gap_min_q <= wb_gap_q;
      if (run && (|wb_held)) wb_held_cycles_q <= wb_held_cycles_q + 1;
      if (run && wb_passed) wb_passed_cycles_q <= wb_passed_cycles_q + 1;
    end
  end

  // Report the closest write-back rows of each job
  always @(posedge clk) begin
    if (reset_seen && rst_n && run && $rose(cor_done) && wb_gap_min_q < LANES) begin
      $display(
          "mrm_corr %m: write-back rows at least %0d cycles apart, held %0d cycles, passed %0d",
          wb_gap_min_q, wb_held_cycles_q, wb_passed_cycles_q);
    end
  end

  a_wb_spacing :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cor_wb_valid |-> wb_gap_q >= WB_GAP)
  else
    $error(
        "mrm_corr %m: write-back row %0d cycles after the one before, least %0d", wb_gap_q, WB_GAP
    );

  // Under a legal load row j + 1 of segment 1's last pulse is ready LANES
  // samples after row j, each issues within the backlog bound and the
  // writer adds at most two samples a cycle, so write-back rows lie at least
  // (LANES - bound) / 2 cycles apart. Where that is WB_GAP or more (LANES =
  // 128, bound at most 56 samples) the hold must never meet a ready
  // write-back task, so it costs no latency. At smaller LANES the bound is
  // too coarse to say so.
  a_wb_spacing_legal :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      run && stream_legal && cor_wb_valid |-> 2 * wb_gap_q >= LANES - backlog_limit)
  else
    $error(
        "mrm_corr %m: write-back row %0d cycles after the one before, bound %0d",
        wb_gap_q,
        (LANES - backlog_limit + 1) / 2
    );

  a_wb_hold_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      run && stream_legal && LANES - backlog_limit >= 2 * WB_GAP |-> wb_held == '0)
  else $error("mrm_corr %m: write-back hold met a ready task under a legal load");

  c_wb_hold :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) run && (|wb_held));

  c_wb_hold_passed :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) run && wb_passed);

  a_window_kept :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      run && stream_legal |-> !window_overrun)
  else $error("mrm_corr %m: sample window overrun under a legal load");

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || seq_end)
      run && desc_legal && !overrun_expected |-> !cor_overrun)
  else $error("mrm_corr %m: OVERRUN from a legal descriptor");

  // Terms of the tracked lag in pulse order. Every pair from the sample bus
  // that holds t_p + TRACK_LAG for an accepted pulse pushes that pulse's term
  // s_p * y[t_p + TRACK_LAG]. Tasks on one row land in pulse order, so each
  // landing on the lag's row pops one term and must write the previous sum of
  // the lag plus that term.
  logic signed [              25:0] term_i        [TERMS];
  logic signed [              25:0] term_q        [TERMS];
  logic        [              13:0] term_pulse    [TERMS];
  logic        [         IDX_W-1:0] pending_pos   [TERMS];
  logic        [              13:0] pending_pulse [TERMS];
  logic                             pending_neg   [TERMS];
  int                               pending_head;
  int                               pending_tail;
  int                               term_head;
  int                               term_tail;
  logic signed [              25:0] shadow_i;
  logic signed [              25:0] shadow_q;
  logic                             track_active;
  logic                             track_land;
  logic signed [              25:0] land_i;
  logic signed [              25:0] land_q;
  logic signed [              25:0] expect_i;
  logic signed [              25:0] expect_q;
  logic                             term_ready;
  logic                             task_first_s4;
  logic        [MRM_EV_PULSE_W-1:0] task_pulse_s4;
  logic                             overrun_seen;
  logic                             lag_off;

  assign track_active = TRACK_LAG < int'(window);
  assign track_land = task_valid_s4 && (int'(task_row_s4) == TRACK_ROW) && track_active;
  assign land_i = sum_s4[2*MRM_CIR_W*TRACK_LANE+:MRM_CIR_W];
  assign land_q = sum_s4[2*MRM_CIR_W*TRACK_LANE+MRM_CIR_W+:MRM_CIR_W];
  assign term_ready = term_head != term_tail;
  assign expect_i = (task_first_s4 ? '0 : shadow_i) + term_i[term_head%TERMS];
  assign expect_q = (task_first_s4 ? '0 : shadow_q) + term_q[term_head%TERMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_head <= 0;
      pending_tail <= 0;
      term_head    <= 0;
      term_tail    <= 0;
    end else if ($rose(seq_arm) || seq_end) begin
      pending_head <= 0;
      pending_tail <= 0;
      term_head    <= 0;
      term_tail    <= 0;
    end else begin
      int head;
      int tail;
      head = pending_head;
      tail = term_tail;

      // Capture accepted pulses
      if (sch_c_valid && sch_c_ready) begin
        pending_pos[pending_tail%TERMS]   <= sch_c_event[POS_LSB+:IDX_W];
        pending_pulse[pending_tail%TERMS] <= sch_c_event[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W];
        pending_neg[pending_tail%TERMS]   <= sch_c_event[NEG_BIT];
        pending_tail                      <= pending_tail + 1;
      end

      // Form the term when the tracked sample arrives
      if (run && mf_valid && track_active) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (head != pending_tail &&
              int'(pending_pos[head%TERMS]) + TRACK_LAG == int'(mf_idx[IDX_W-1:0]) + slot) begin
            logic signed [MRM_MF_W-1:0] value_i;
            logic signed [MRM_MF_W-1:0] value_q;
            value_i = (slot == 0) ? mf_i0 : mf_i1;
            value_q = (slot == 0) ? mf_q0 : mf_q1;
            term_i[tail%TERMS] <= pending_neg[head%TERMS] ? -MRM_CIR_W'(value_i) : MRM_CIR_W'(value_i);
            term_q[tail%TERMS] <= pending_neg[head%TERMS] ? -MRM_CIR_W'(value_q) : MRM_CIR_W'(value_q);
            term_pulse[tail%TERMS] <= pending_pulse[head%TERMS];
            head = head + 1;
            tail = tail + 1;
          end
        end
      end
      pending_head <= head;
      term_tail    <= tail;

      if (track_land && term_ready) begin
        term_head <= term_head + 1;
      end
    end
  end

  // Stop following the lag once the frame has overrun
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_seen <= 1'b0;
    end else if ($rose(seq_arm)) begin
      overrun_seen <= 1'b0;
    end else if (cor_overrun) begin
      overrun_seen <= 1'b1;
    end
  end

  assign lag_off = !reset_seen || !rst_n || seq_end || overrun_seen || cor_overrun;

  // Carry the task's flags to the landing
  always_ff @(posedge clk) begin
    task_first_s4 <= task_first_s3;
    task_pulse_s4 <= task_pulse_s3;
  end

  always_ff @(posedge clk) begin
    if (track_land) begin
      shadow_i <= land_i;
      shadow_q <= land_q;
    end
  end

  // Every sample updates exactly the right accumulators once
  a_lag_term_present :
  assert property (@(posedge clk) disable iff (lag_off) track_land |-> term_ready)
  else $error("mrm_corr %m: lag %0d updated with no term outstanding", TRACK_LAG);

  a_lag_term_pulse :
  assert property (@(posedge clk) disable iff (lag_off)
      track_land && term_ready |-> task_pulse_s4 == term_pulse[term_head%TERMS])
  else $error("mrm_corr %m: lag %0d updated by pulse %0d out of order", TRACK_LAG, task_pulse_s4);

  a_lag_sum :
  assert property (@(posedge clk) disable iff (lag_off)
      track_land && term_ready |-> land_i == expect_i && land_q == expect_q)
  else
    $error(
        "mrm_corr %m: lag %0d wrote (%0d,%0d), expected (%0d,%0d)",
        TRACK_LAG,
        land_i,
        land_q,
        expect_i,
        expect_q
    );

  a_lag_complete :
  assert property (@(posedge clk) disable iff (lag_off) $rose(
      cor_done
  ) && track_active |-> !term_ready && pending_head == pending_tail)
  else $error("mrm_corr %m: done with lag %0d terms outstanding", TRACK_LAG);

  // Gather the polarity of every open-pulse entry
  localparam int INFO_NEG = 0;

  logic [OPEN-1:0] table_neg;

  always_comb begin
    for (int entry = 0; entry < OPEN; entry++) table_neg[entry] = pulse_info[entry][INFO_NEG];
  end

  // A job end leaves no polarity in the open-pulse table
  a_table_neg_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) clear |=> table_neg == '0)
  else $error("mrm_corr %m: open-pulse table holds a polarity after a job end");

endmodule
