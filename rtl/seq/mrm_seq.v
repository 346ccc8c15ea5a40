// Job sequencer

module mrm_seq #(
    parameter VERIFY = 0
) (
    clk,
    rst_n,
    reg_desc,
    reg_push,
    reg_abort,
    seq_queue_count,
    seq_next_seq,
    seq_armed,
    seq_running,
    seq_slot_busy,
    seq_slot,
    seq_cnt_frames,
    seq_cnt_ignored,
    seq_cnt_in_job,
    seq_cnt_missed,
    seq_irq_verdict,
    seq_irq_missed,
    seq_desc,
    seq_arm,
    seq_bound,
    seq_end,
    seq_mf_gen,
    seq_fp_gen,
    mf_gen_committed,
    mf_building,
    fp_gen_committed,
    fp_building,
    mf_taps,
    seq_key_req,
    sts_key_ack,
    sts_key_ok,
    sts_zeroize_job,
    ing_edge,
    ing_bind,
    ing_frame_ts,
    ing_gap,
    ing_sat_count,
    cor_overrun,
    fp_done,
    fp_no_path,
    fp_q10,
    fp_peak_lag,
    fp_floor,
    fp_thr,
    fp_busy,
    chk_done,
    chk_overrun,
    chk_reason,
    chk_span_reason,
    chk_span_beats,
    chk_n,
    chk_e_fp,
    chk_early,
    chk_agree,
    chk_disp,
    chk_cnt,
    chk_t_i,
    chk_t_q,
    sch_resid_valid,
    sch_resid_q10,
    seq_rec_valid,
    dma_rec_ready,
    seq_rec_data,
    seq_rec_snap,
    seq_rec_met,
    seq_rec_met_beats,
    seq_rec_window,
    seq_rec_snap_addr,
    seq_rec_met_addr,
    dma_src_busy,
    dma_ring_free
);

  `include "mrm_defs.vh"

  input wire clk;
  input wire rst_n;

  // Register port
  input wire [MRM_DESC_W-1:0] reg_desc;
  input wire reg_push;
  input wire reg_abort;
  output wire [MRM_QUEUE_COUNT_W-1:0] seq_queue_count;
  output wire [MRM_SEQ_W-1:0] seq_next_seq;
  output wire seq_armed;
  output wire seq_running;
  output wire seq_slot_busy;
  output wire [MRM_D_SLOT_W-1:0] seq_slot;
  output wire seq_cnt_frames;
  output wire seq_cnt_ignored;
  output wire seq_cnt_in_job;
  output wire seq_cnt_missed;
  output wire seq_irq_verdict;
  output wire seq_irq_missed;

  // Job signals
  output wire [MRM_DESC_W-1:0] seq_desc;
  output wire seq_arm;
  output wire seq_bound;
  output wire seq_end;
  output wire [MRM_GEN_W-1:0] seq_mf_gen;
  output wire [MRM_GEN_W-1:0] seq_fp_gen;

  // Table generations
  input wire [MRM_GEN_W-1:0] mf_gen_committed;
  input wire mf_building;
  input wire [MRM_GEN_W-1:0] fp_gen_committed;
  input wire fp_building;

  // Committed MF taps. Taps 6 to 9 may be nonzero, so only the others are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_TAPS*MRM_TAP_W-1:0] mf_taps;
  /* verilator lint_on UNUSEDSIGNAL */

  // Key check
  output wire seq_key_req;
  input wire sts_key_ack;
  input wire sts_key_ok;
  input wire sts_zeroize_job;

  // Ingress
  input wire ing_edge;
  input wire ing_bind;
  input wire [MRM_TS_W-1:0] ing_frame_ts;
  input wire ing_gap;
  input wire [MRM_SAT_CNT_W-1:0] ing_sat_count;

  // Results
  input wire cor_overrun;
  input wire fp_done;
  input wire fp_no_path;
  input wire [MRM_Q10_W-1:0] fp_q10;
  input wire [MRM_LAG_W-1:0] fp_peak_lag;
  input wire [MRM_ENERGY_W-1:0] fp_floor;
  input wire [MRM_ENERGY_W-1:0] fp_thr;
  input wire fp_busy;
  input wire chk_done;
  input wire chk_overrun;
  input wire [MRM_CHK_REASON_W-1:0] chk_reason;
  input wire [MRM_SPAN_REASON_W-1:0] chk_span_reason;
  input wire [MRM_MET_SPAN_BEATS_W-1:0] chk_span_beats;
  input wire [MRM_CHECKED_W-1:0] chk_n;
  input wire [MRM_ENERGY_W-1:0] chk_e_fp;
  input wire [MRM_ENERGY_W-1:0] chk_early;
  input wire [MRM_TALLY_W-1:0] chk_agree;
  input wire [MRM_TALLY_W-1:0] chk_disp;
  input wire [MRM_CHECKED_W-1:0] chk_cnt;
  input wire [MRM_CIR_W-1:0] chk_t_i;
  input wire [MRM_CIR_W-1:0] chk_t_q;
  input wire sch_resid_valid;
  input wire [MRM_RESID_W-1:0] sch_resid_q10;

  // Record hand-off
  output wire seq_rec_valid;
  input wire dma_rec_ready;
  output wire [MRM_REC_W-1:0] seq_rec_data;
  output wire seq_rec_snap;
  output wire seq_rec_met;
  output wire [MRM_MET_SPAN_BEATS_W-1:0] seq_rec_met_beats;
  output wire [MRM_D_WINDOW_W-1:0] seq_rec_window;
  output wire [MRM_AXI_ADDR_W-1:0] seq_rec_snap_addr;
  output wire [MRM_AXI_ADDR_W-1:0] seq_rec_met_addr;
  input wire dma_src_busy;
  input wire dma_ring_free;

  localparam integer DEPTH = MRM_QUEUE_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = MRM_QUEUE_COUNT_W;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  // Taps that the span check allows to be nonzero
  localparam integer REACH_FIRST_TAP = 6;
  localparam integer REACH_LAST_TAP = 9;
  localparam integer EARLY_TAPS_W = REACH_FIRST_TAP * MRM_TAP_W;
  localparam integer LATE_TAPS_LSB = (REACH_LAST_TAP + 1) * MRM_TAP_W;
  localparam integer LATE_TAPS_W = MRM_TAPS * MRM_TAP_W - LATE_TAPS_LSB;

  // Head job states
  localparam integer STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 0;
  localparam [STATE_W-1:0] ST_CHECK = 1;
  localparam [STATE_W-1:0] ST_ADMIT = 2;
  localparam [STATE_W-1:0] ST_RESERVE = 3;
  localparam [STATE_W-1:0] ST_KEY = 4;
  localparam [STATE_W-1:0] ST_ARMED = 5;
  localparam [STATE_W-1:0] ST_RUN = 6;
  localparam [STATE_W-1:0] ST_RESULT = 7;
  localparam [STATE_W-1:0] ST_HANDOFF = 8;

  // Queue
  reg     [          MRM_DESC_W-1:0] queue_desc           [0:DEPTH-1];
  reg     [           MRM_SEQ_W-1:0] queue_seq            [0:DEPTH-1];
  reg     [           MRM_GEN_W-1:0] queue_mf_gen         [0:DEPTH-1];
  reg     [           MRM_GEN_W-1:0] queue_fp_gen         [0:DEPTH-1];
  reg                                queue_confined       [0:DEPTH-1];
  reg     [               PTR_W-1:0] head_q;
  reg     [               PTR_W-1:0] tail_q;
  reg     [             COUNT_W-1:0] count_q;
  reg     [           MRM_SEQ_W-1:0] next_seq_q;
  reg     [             COUNT_W-1:0] abort_left_q;

  // Head job
  reg     [             STATE_W-1:0] state_q;
  reg     [        MRM_STATUS_W-1:0] status_q;
  reg                                key_req_q;
  reg                                arm_q;
  reg                                bound_q;
  reg                                end_q;
  reg                                fp_seen_q;
  reg                                chk_seen_q;
  reg     [            MRM_TS_W-1:0] frame_ts_q;
  reg     [       MRM_STROBES_W-1:0] strobes_q;
  reg     [       MRM_SAT_CNT_W-1:0] sat_count_q;
  reg                                record_start_q;
  reg     [MRM_MET_SPAN_BEATS_W-1:0] span_beats_q;

  // Tap reach of the committed set
  reg                                committed_confined_q;
  wire                               taps_confined;
  wire                               committed_confined;

  // Counter and interrupt pulses
  reg                                cnt_frames_q;
  reg                                cnt_ignored_q;
  reg                                cnt_in_job_q;
  reg                                cnt_missed_q;
  reg                                irq_verdict_q;

  wire    [          MRM_DESC_W-1:0] head_desc;
  wire    [           MRM_SEQ_W-1:0] head_seq;
  wire    [           MRM_GEN_W-1:0] head_mf_gen;
  wire    [           MRM_GEN_W-1:0] head_fp_gen;
  wire                               head_confined;
  reg     [          MRM_DESC_W-1:0] job_desc_q;
  reg     [           MRM_SEQ_W-1:0] job_seq_q;
  reg     [           MRM_GEN_W-1:0] job_mf_gen_q;
  reg     [           MRM_GEN_W-1:0] job_fp_gen_q;
  wire                               push;
  wire                               pop;
  wire                               head_offered;
  wire                               marked;
  wire                               validate_start;
  wire                               validate_done;
  wire                               validate_invalid;
  wire                               tables_built;
  wire                               admit_go;
  wire                               bind_take;
  wire                               results_in;
  reg                                end_found;
  reg     [        MRM_STATUS_W-1:0] end_status;
  wire                               end_disarm;
  wire                               end_now;
  wire    [        MRM_STATUS_W-1:0] final_status;
  wire                               record_done;
  wire    [           MRM_REC_W-1:0] record;
  wire                               status_ok;
  wire                               status_no_path;
  wire                               blocks_follow;

  integer                            entry;

  assign push = reg_push && (count_q != FULL_COUNT);
  assign pop  = (state_q == ST_HANDOFF) && dma_rec_ready;

  // Store pushed jobs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        queue_desc[entry]   <= {MRM_DESC_W{1'b0}};
        queue_seq[entry]    <= {MRM_SEQ_W{1'b0}};
        queue_mf_gen[entry] <= {MRM_GEN_W{1'b0}};
        queue_fp_gen[entry] <= {MRM_GEN_W{1'b0}};
        queue_confined[entry] <= 1'b1;
      end
    end else if (push) begin
      queue_desc[tail_q]     <= reg_desc;
      queue_seq[tail_q]      <= next_seq_q;
      queue_mf_gen[tail_q]   <= mf_gen_committed;
      queue_fp_gen[tail_q]   <= fp_gen_committed;
      queue_confined[tail_q] <= committed_confined;
    end
  end

  // Track the reach of the last committed taps. The shadow taps hold still
  // from a commit until the swap, so they are sampled while the tables
  // build; later tap writes belong to the next generation.
  assign taps_confined = ~|{mf_taps[LATE_TAPS_LSB+:LATE_TAPS_W], mf_taps[EARLY_TAPS_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_confined_q <= 1'b1;
    end else if (mf_building) begin
      committed_confined_q <= taps_confined;
    end
  end

  assign committed_confined = mf_building ? taps_confined : committed_confined_q;

  // Step queue pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= {PTR_W{1'b0}};
      tail_q     <= {PTR_W{1'b0}};
      count_q    <= {COUNT_W{1'b0}};
      next_seq_q <= {MRM_SEQ_W{1'b0}};
    end else begin
      if (push) begin
        tail_q     <= tail_q + 1'b1;
        next_seq_q <= next_seq_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign head_desc = queue_desc[head_q];
  assign head_seq = queue_seq[head_q];
  assign head_mf_gen = queue_mf_gen[head_q];
  assign head_fp_gen = queue_fp_gen[head_q];
  assign head_confined = queue_confined[head_q];

  // Copy the head job when its check starts. The copy keeps the queue's read
  // select out of every unit that decodes the descriptor.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_desc_q   <= {MRM_DESC_W{1'b0}};
      job_seq_q    <= {MRM_SEQ_W{1'b0}};
      job_mf_gen_q <= {MRM_GEN_W{1'b0}};
      job_fp_gen_q <= {MRM_GEN_W{1'b0}};
    end else if (validate_start) begin
      job_desc_q   <= head_desc;
      job_seq_q    <= head_seq;
      job_mf_gen_q <= head_mf_gen;
      job_fp_gen_q <= head_fp_gen;
    end
  end

  // Mark an offered record
  assign head_offered = (state_q == ST_HANDOFF);

  // Count the jobs an abort still covers. A record packed in the abort cycle
  // is itself aborted, so it leaves that count at once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_left_q <= {COUNT_W{1'b0}};
    end else if (reg_abort) begin
      abort_left_q <= count_q - {{(COUNT_W - 1) {1'b0}}, head_offered || record_done};
    end else if (record_done && (abort_left_q != 0)) begin
      abort_left_q <= abort_left_q - 1'b1;
    end
  end

  assign marked = reg_abort || (abort_left_q != {COUNT_W{1'b0}});

  mrm_seq_validate #(
      .VERIFY(VERIFY)
  ) validate (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (validate_start),
      .desc         (head_desc),
      .taps_confined(head_confined),
      .done         (validate_done),
      .invalid      (validate_invalid)
  );

  assign validate_start = (state_q == ST_IDLE) && (count_q != 0);

  // Wait for sources and tables
  assign tables_built = !(mf_building && (job_mf_gen_q == mf_gen_committed)) &&
      !(fp_building && (job_fp_gen_q == fp_gen_committed));
  assign admit_go = !dma_src_busy && !fp_busy && dma_ring_free && tables_built;

  assign bind_take = (state_q == ST_ARMED) && ing_bind;

  // Detect a bound job's results
  assign results_in = (chk_seen_q || chk_done) && sch_resid_valid &&
      ((VERIFY != 0) || fp_seen_q || fp_done);

  // Pick the most severe end
  always @(*) begin
    end_found  = 1'b0;
    end_status = MRM_ST_OK;
    case (state_q)
      ST_CHECK: begin
        if (marked) begin
          end_found  = 1'b1;
          end_status = MRM_ST_ABORTED;
        end else if (validate_done && validate_invalid) begin
          end_found  = 1'b1;
          end_status = MRM_ST_INVALID;
        end
      end
      ST_ADMIT, ST_RESERVE: begin
        if (marked) begin
          end_found  = 1'b1;
          end_status = MRM_ST_ABORTED;
        end
      end
      ST_KEY: begin
        if (sts_key_ack) begin
          if (marked) begin
            end_found  = 1'b1;
            end_status = MRM_ST_ABORTED;
          end else if (!sts_key_ok) begin
            end_found  = 1'b1;
            end_status = MRM_ST_KEY;
          end
        end
      end
      ST_ARMED: begin
        if (!arm_q) begin
          // Disarmed in the cycle before, with the status already chosen
          end_found  = 1'b1;
          end_status = status_q;
        end else if (marked) begin
          end_found  = 1'b1;
          end_status = MRM_ST_ABORTED;
        end else if (sts_zeroize_job) begin
          end_found  = 1'b1;
          end_status = MRM_ST_ZEROIZED;
        end else if (cor_overrun || chk_overrun) begin
          end_found  = 1'b1;
          end_status = MRM_ST_OVERRUN;
        end else if ((VERIFY != 0) && ing_gap) begin
          // The stream ingress reports a capture that starts past EARLIEST before binding
          end_found  = 1'b1;
          end_status = MRM_ST_SAMPLE_GAP;
        end
      end
      ST_RUN: begin
        if (marked) begin
          end_found  = 1'b1;
          end_status = MRM_ST_ABORTED;
        end else if (sts_zeroize_job) begin
          end_found  = 1'b1;
          end_status = MRM_ST_ZEROIZED;
        end else if (cor_overrun || chk_overrun) begin
          end_found  = 1'b1;
          end_status = MRM_ST_OVERRUN;
        end else if (ing_gap) begin
          end_found  = 1'b1;
          end_status = MRM_ST_SAMPLE_GAP;
        end else if (results_in) begin
          // NO_PATH also waits for the checker, whose sums go to the metrics block
          end_found  = 1'b1;
          end_status = ((VERIFY == 0) && fp_no_path) ? MRM_ST_NO_PATH : MRM_ST_OK;
        end
      end
      default: ;
    endcase
  end

  // Drop seq_arm one cycle before ending an unbound job. The ingress binds
  // on seq_arm and reports ing_bind a cycle later, so a binding made in the
  // cycle of the end request still lands in ST_ARMED and the job ends bound.
  assign end_disarm = (state_q == ST_ARMED) && arm_q && end_found && !bind_take;
  assign end_now = end_found && !end_disarm;

  // Step the head job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      status_q       <= MRM_ST_OK;
      key_req_q      <= 1'b0;
      arm_q          <= 1'b0;
      bound_q        <= 1'b0;
      end_q          <= 1'b0;
      record_start_q <= 1'b0;
    end else begin
      key_req_q      <= 1'b0;
      end_q          <= 1'b0;
      record_start_q <= 1'b0;

      if (end_now) begin
        state_q        <= ST_RESULT;
        status_q       <= end_status;
        arm_q          <= 1'b0;
        end_q          <= 1'b1;
        record_start_q <= 1'b1;
        if (bind_take) begin
          bound_q <= 1'b1;
        end
      end else if (end_disarm) begin
        status_q <= end_status;
        arm_q    <= 1'b0;
      end else begin
        case (state_q)
          ST_IDLE: begin
            if (validate_start) begin
              state_q  <= ST_CHECK;
              status_q <= MRM_ST_OK;
              bound_q  <= 1'b0;
            end
          end
          ST_CHECK: begin
            if (validate_done) begin
              state_q <= ST_ADMIT;
            end
          end
          ST_ADMIT: begin
            if (admit_go) begin
              state_q <= ST_RESERVE;
            end
          end

          // Hold the slot for one cycle before the request, so a key
          // commit accepted just before cannot meet the check
          ST_RESERVE: begin
            state_q   <= ST_KEY;
            key_req_q <= 1'b1;
          end
          ST_KEY: begin
            if (sts_key_ack) begin
              state_q <= ST_ARMED;
              arm_q   <= 1'b1;
            end
          end
          ST_ARMED: begin
            if (bind_take) begin
              state_q <= ST_RUN;
              bound_q <= 1'b1;
            end
          end
          ST_RUN:  ;
          ST_RESULT: begin
            if (record_done) begin
              state_q <= ST_HANDOFF;
            end
          end
          ST_HANDOFF: begin
            if (dma_rec_ready) begin
              state_q <= ST_IDLE;
              bound_q <= 1'b0;
            end
          end
          default: state_q <= ST_IDLE;
        endcase
      end
    end
  end

  // Collect results and per-job counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_seen_q <= 1'b0;
      chk_seen_q <= 1'b0;
      frame_ts_q <= {MRM_TS_W{1'b0}};
      strobes_q <= {MRM_STROBES_W{1'b0}};
      sat_count_q <= {MRM_SAT_CNT_W{1'b0}};
      span_beats_q <= {MRM_MET_SPAN_BEATS_W{1'b0}};
    end else begin
      if (validate_start) begin
        fp_seen_q <= 1'b0;
        chk_seen_q <= 1'b0;
        span_beats_q <= {MRM_MET_SPAN_BEATS_W{1'b0}};
        frame_ts_q <= {MRM_TS_W{1'b0}};
        strobes_q <= {MRM_STROBES_W{1'b0}};
        sat_count_q <= {MRM_SAT_CNT_W{1'b0}};
      end else if (state_q == ST_RUN) begin
        if (fp_done) begin
          fp_seen_q <= 1'b1;
        end
        if (chk_done) begin
          chk_seen_q   <= 1'b1;
          span_beats_q <= chk_span_beats;
        end
        if (ing_edge && !end_now && (strobes_q != {MRM_STROBES_W{1'b1}})) begin
          strobes_q <= strobes_q + 1'b1;
        end
      end else if (bind_take) begin
        frame_ts_q <= ing_frame_ts;
      end

      // Copy the count in the seq_end cycle, when the ingress has stopped
      // adding to it and to ing_sat_inc
      if (end_q && bound_q) begin
        sat_count_q <= ing_sat_count;
      end
    end
  end

  // Override status on abort
  assign final_status = marked ? MRM_ST_ABORTED : status_q;

  mrm_seq_record #(
      .VERIFY(VERIFY)
  ) record_former (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (record_start_q),
      .done           (record_done),
      .record         (record),
      .job_seq        (job_seq_q),
      .job_tag        (job_desc_q[MRM_D_TAG_LSB+:MRM_D_TAG_W]),
      .job_sts_offset (job_desc_q[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W]),
      .job_status     (final_status),
      .job_bound      (bound_q),
      .job_frame_ts   (frame_ts_q),
      .job_strobes    (strobes_q),
      .job_sat_count  (sat_count_q),
      .fp_q10         (fp_q10),
      .fp_peak_lag    (fp_peak_lag),
      .fp_floor       (fp_floor),
      .fp_thr         (fp_thr),
      .sch_resid_q10  (sch_resid_q10),
      .chk_reason     (chk_reason),
      .chk_span_reason(chk_span_reason),
      .chk_n          (chk_n),
      .chk_e_fp       (chk_e_fp),
      .chk_early      (chk_early),
      .chk_agree      (chk_agree),
      .chk_disp       (chk_disp),
      .chk_cnt        (chk_cnt),
      .chk_t_i        (chk_t_i),
      .chk_t_q        (chk_t_q)
  );

  assign status_ok = (seq_rec_data[MRM_R_STATUS_LSB+:MRM_STATUS_W] == MRM_ST_OK);
  assign status_no_path = (seq_rec_data[MRM_R_STATUS_LSB+:MRM_STATUS_W] == MRM_ST_NO_PATH);

  // Classify frame-start edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_frames_q  <= 1'b0;
      cnt_ignored_q <= 1'b0;
      cnt_in_job_q  <= 1'b0;
      cnt_missed_q  <= 1'b0;
      irq_verdict_q <= 1'b0;
    end else begin
      cnt_frames_q <= bind_take;
      cnt_in_job_q <= ing_edge && !bind_take && (state_q == ST_RUN) && !end_now;
      cnt_missed_q <= ing_edge && !bind_take && (state_q == ST_ADMIT) && !dma_ring_free;
      cnt_ignored_q <= ing_edge && !bind_take && !((state_q == ST_RUN) && !end_now) &&
          !((state_q == ST_ADMIT) && !dma_ring_free);
      irq_verdict_q <= pop;
    end
  end

  // Drive outputs
  assign seq_queue_count = count_q;
  assign seq_next_seq = next_seq_q;
  assign seq_armed = arm_q && !bound_q;
  assign seq_running = arm_q && bound_q;
  assign seq_slot_busy = (state_q == ST_RESERVE) || (state_q == ST_KEY) || (state_q == ST_ARMED) ||
      arm_q;
  assign seq_slot = job_desc_q[MRM_D_SLOT_LSB+:MRM_D_SLOT_W];
  assign seq_cnt_frames = cnt_frames_q;
  assign seq_cnt_ignored = cnt_ignored_q;
  assign seq_cnt_in_job = cnt_in_job_q;
  assign seq_cnt_missed = cnt_missed_q;
  assign seq_irq_verdict = irq_verdict_q;
  assign seq_irq_missed = cnt_missed_q;

  assign seq_desc = job_desc_q;
  assign seq_arm = arm_q;
  assign seq_bound = arm_q && bound_q;
  assign seq_end = end_q;
  assign seq_mf_gen = job_mf_gen_q;
  assign seq_fp_gen = job_fp_gen_q;
  assign seq_key_req = key_req_q;

  assign seq_rec_valid = (state_q == ST_HANDOFF);
  assign seq_rec_data = record;
  assign blocks_follow = status_ok || status_no_path;
  assign seq_rec_snap = job_desc_q[MRM_D_SNAP_EN_LSB] && (VERIFY == 0) && blocks_follow;
  assign seq_rec_met = job_desc_q[MRM_D_MET_EN_LSB] && blocks_follow;
  assign seq_rec_met_beats = status_ok ? span_beats_q : {MRM_MET_SPAN_BEATS_W{1'b0}};
  assign seq_rec_window = job_desc_q[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  assign seq_rec_snap_addr = job_desc_q[MRM_D_SNAP_ADDR_LSB+:MRM_AXI_ADDR_W];
  assign seq_rec_met_addr = job_desc_q[MRM_D_MET_ADDR_LSB+:MRM_AXI_ADDR_W];

endmodule
