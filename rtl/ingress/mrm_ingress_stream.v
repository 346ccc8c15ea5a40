// AXI4-Stream front end

module mrm_ingress_stream (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    seq_desc,
    seq_arm,
    seq_end,
    sch_span_valid,
    sch_span_end,
    ing_bind,
    ing_frame_ts,
    ing_gap,
    ing_span_done,
    ing_sat_count,
    ing_sat_inc,
    pair_valid,
    pair_sof,
    pair_idx,
    pair_i0,
    pair_q0,
    pair_i1,
    pair_q1
);

  `include "mrm_defs.vh"

  localparam integer SAMPLE_W = 2 * MRM_ADC_W;
  localparam integer BEAT_SAMPLES = MRM_AXI_DATA_W / SAMPLE_W;
  localparam integer POS_W = 2;
  localparam integer PUSH_MAX = BEAT_SAMPLES + 1;
  localparam integer PUSH_W = 3;
  localparam integer BUF_DEPTH = 8;
  localparam integer BUF_COUNT_W = 4;
  localparam integer HALF_W = MRM_TS_W / 2;
  localparam integer SAMPLE_SHIFT_W = $clog2(SAMPLE_W);
  localparam integer SAT_W = 16;
  localparam integer SAT_INC_W = 2;
  localparam integer DONE_DELAY = 3;
  localparam [HALF_W-1:0] TS_STEP = BEAT_SAMPLES[HALF_W-1:0];
  localparam [MRM_IDX_W-1:0] IDX_STEP = BEAT_SAMPLES[MRM_IDX_W-1:0];
  localparam [MRM_IDX_W-1:0] PAIR_STEP = 2;
  localparam [PUSH_W-1:0] PUSH_FULL = BEAT_SAMPLES[PUSH_W-1:0];
  localparam [BUF_COUNT_W-1:0] POP_COUNT = 2;
  localparam [MRM_ADC_W-1:0] ADC_MIN = {1'b1, {(MRM_ADC_W - 1) {1'b0}}};
  localparam [MRM_ADC_W-1:0] ADC_MAX = {1'b0, {(MRM_ADC_W - 1) {1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [MRM_AXI_DATA_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire s_axis_tlast;
  // Only EARLIEST is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_DESC_W-1:0] seq_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_arm;
  input wire seq_end;
  input wire sch_span_valid;
  input wire [MRM_IDX_W-1:0] sch_span_end;
  output reg ing_bind;
  output reg [MRM_TS_W-1:0] ing_frame_ts;
  output reg ing_gap;
  output reg ing_span_done;
  output reg [SAT_W-1:0] ing_sat_count;
  output reg [SAT_INC_W-1:0] ing_sat_inc;
  output reg pair_valid;
  output reg pair_sof;
  output reg [MRM_IDX_W-1:0] pair_idx;
  output reg [MRM_ADC_W-1:0] pair_i0;
  output reg [MRM_ADC_W-1:0] pair_q0;
  output reg [MRM_ADC_W-1:0] pair_i1;
  output reg [MRM_ADC_W-1:0] pair_q1;

  wire [MRM_TS_W-1:0] earliest;

  // Accept stage
  reg tready_q;
  wire take;
  reg beat_valid_s1;
  reg beat_tag_s1;
  reg beat_last_s1;
  reg [MRM_AXI_DATA_W-1:0] beat_data_s1;

  // Capture and timestamp
  reg open_q;
  reg drain_q;
  reg [HALF_W-1:0] ts_low_q;
  reg [HALF_W-1:0] ts_high_q;
  reg ts_carry_q;
  reg [HALF_W-1:0] diff_low_q;
  reg [HALF_W-1:0] diff_high_q;
  reg diff_carry_q;
  reg diff_fix_q;
  wire [HALF_W:0] ts_low_next;
  wire [HALF_W:0] diff_low_next;
  wire [HALF_W:0] tag_low_diff;
  wire [HALF_W:0] ts_low_diff;
  wire [HALF_W-1:0] diff_high_a;
  wire [HALF_W-1:0] diff_high_b;
  wire diff_high_cin;

  // Job
  reg arm_prev_q;
  reg stop_q;
  reg bound_q;
  reg [MRM_IDX_W-1:0] beat_idx_q;
  reg [MRM_IDX_W-1:0] last_idx_q;
  wire arm_rise;
  wire job_live;
  wire tag_beat;
  wire data_beat;
  wire advance;
  wire tag_same;
  wire diff_zero;
  wire diff_ahead;
  wire covers;
  wire past;
  wire [POS_W-1:0] skip;
  wire reach;
  wire start_in_span;
  wire [POS_W-1:0] end_pos;
  wire pad;
  reg bind_d;
  reg gap_d;
  reg push_d;
  reg stop_d;
  reg drain_d;
  reg open_d;

  // Push stage
  reg push_s2;
  reg restart_s2;
  reg gap_s2;
  reg [PUSH_W-1:0] push_count_s2;
  reg [SAMPLE_W-1:0] push_vec_s2[0:PUSH_MAX-1];
  reg [PUSH_W-1:0] span_count_s2;
  wire [POS_W-1:0] beat_shift;
  wire [MRM_AXI_DATA_W-1:0] beat_aligned;
  reg sat_flag[0:BEAT_SAMPLES-1];
  reg [SAT_INC_W-1:0] sat_low;
  reg [SAT_INC_W-1:0] sat_high_s3;
  reg gap_s3;
  wire [SAT_W:0] sat_sum;
  wire [SAT_INC_W-1:0] sat_add;

  // Elastic buffer
  reg [SAMPLE_W-1:0] buf_q[0:BUF_DEPTH-1];
  reg [BUF_COUNT_W-1:0] buf_count_q;
  wire pop;
  wire [BUF_COUNT_W-1:0] buf_base;
  reg [BUF_COUNT_W-1:0] slot;
  reg [PUSH_W-1:0] push_slot;
  reg [SAMPLE_W-1:0] buf_next[0:BUF_DEPTH-1];

  // Pair output
  reg out_live_q;
  reg out_done_q;
  reg sof_pending_q;
  reg [MRM_IDX_W-1:0] out_idx_q;
  wire [MRM_IDX_W-1:0] out_idx_odd;
  wire send;
  wire send_last;
  reg last_sent_q;
  reg [DONE_DELAY-1:0] done_delay_q;

  integer lane;
  integer position;
  integer entry;
  integer word;

  assign earliest = seq_desc[MRM_D_EARLIEST_LSB+:MRM_TS_W];

  // Accept at most one beat every two cycles
  assign take = s_axis_tvalid && s_axis_tready;
  assign s_axis_tready = tready_q && (seq_arm || drain_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= !take && ((seq_arm && !stop_d) || drain_d);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      beat_tag_s1  <= s_axis_tuser;
      beat_last_s1 <= s_axis_tlast;
      beat_data_s1 <= s_axis_tdata;
    end
  end

  // Classify the beat
  assign arm_rise = seq_arm && !arm_prev_q;
  assign job_live = seq_arm && !stop_q;
  assign tag_beat = beat_valid_s1 && beat_tag_s1 && !drain_q;
  assign data_beat = beat_valid_s1 && !beat_tag_s1 && !drain_q && open_q;
  assign advance = data_beat;
  assign tag_same = (beat_data_s1[MRM_TS_W-1:0] == {ts_high_q, ts_low_q});

  // Place the beat against EARLIEST from the running difference
  assign diff_zero = (diff_high_q == {HALF_W{1'b0}}) && (diff_low_q == {HALF_W{1'b0}});
  assign diff_ahead = (diff_high_q == {HALF_W{1'b1}}) && (&diff_low_q[HALF_W-1:POS_W]);
  assign covers = diff_zero || (diff_ahead && (diff_low_q[POS_W-1:0] != {POS_W{1'b0}}));
  assign past = !diff_zero && !diff_high_q[HALF_W-1];
  assign skip = ~diff_low_q[POS_W-1:0] + 1'b1;

  // Check the span on bound beats
  assign reach = sch_span_valid && (last_idx_q >= sch_span_end);
  assign start_in_span = beat_idx_q <= sch_span_end;
  assign end_pos = sch_span_end[POS_W-1:0] - beat_idx_q[POS_W-1:0];
  assign pad = reach && start_in_span && (&end_pos) && !sch_span_end[0];

  always @(*) begin
    bind_d  = 1'b0;
    gap_d   = 1'b0;
    push_d  = 1'b0;
    stop_d  = stop_q;
    drain_d = drain_q;
    open_d  = open_q;

    if (arm_rise) begin
      stop_d = 1'b0;
    end

    if (beat_valid_s1) begin
      if (drain_q) begin
        if (!beat_tag_s1 && beat_last_s1) begin
          drain_d = 1'b0;
          open_d  = 1'b0;
        end
      end else if (beat_tag_s1) begin
        open_d = 1'b1;
        if (job_live && bound_q && !tag_same) begin
          gap_d   = 1'b1;
          stop_d  = 1'b1;
          drain_d = 1'b1;
        end
      end else if (open_q) begin
        if (beat_last_s1) begin
          open_d = 1'b0;
        end
        if (job_live && !bound_q) begin
          if (covers) begin
            bind_d = 1'b1;
            push_d = 1'b1;
            // The span is far longer than one beat
            if (beat_last_s1) begin
              gap_d  = 1'b1;
              stop_d = 1'b1;
            end
          end else if (past) begin
            gap_d   = 1'b1;
            stop_d  = 1'b1;
            drain_d = !beat_last_s1;
          end
        end else if (job_live) begin
          push_d = 1'b1;
          if (reach) begin
            stop_d  = 1'b1;
            drain_d = !beat_last_s1;
          end else if (beat_last_s1) begin
            gap_d  = 1'b1;
            stop_d = 1'b1;
          end
        end
      end
    end

    // Drop the rest of a capture that its job no longer takes
    if (seq_end && open_d) begin
      drain_d = 1'b1;
    end
  end

  // Step the capture state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_prev_q <= 1'b0;
      stop_q     <= 1'b0;
      drain_q    <= 1'b0;
      open_q     <= 1'b0;
      bound_q    <= 1'b0;
    end else begin
      arm_prev_q <= seq_arm;
      stop_q     <= stop_d;
      drain_q    <= drain_d;
      open_q     <= open_d;
      if (seq_end) begin
        bound_q <= 1'b0;
      end else if (bind_d) begin
        bound_q <= 1'b1;
      end
    end
  end

  // Advance the timestamp and its difference to EARLIEST in two slices
  assign ts_low_next   = {1'b0, ts_low_q} + {1'b0, TS_STEP};
  assign diff_low_next = {1'b0, diff_low_q} + {1'b0, TS_STEP};
  assign tag_low_diff  = {1'b0, beat_data_s1[HALF_W-1:0]} - {1'b0, earliest[HALF_W-1:0]};
  assign ts_low_diff   = {1'b0, ts_low_q} - {1'b0, earliest[HALF_W-1:0]};

  // The high slice either adds the carry or finishes a subtraction
  assign diff_high_a   = diff_fix_q ? ts_high_q : diff_high_q;
  assign diff_high_b   = diff_fix_q ? ~earliest[MRM_TS_W-1:HALF_W] : {HALF_W{1'b0}};
  assign diff_high_cin = diff_fix_q ? !diff_carry_q : diff_carry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_low_q     <= {HALF_W{1'b0}};
      ts_high_q    <= {HALF_W{1'b0}};
      ts_carry_q   <= 1'b0;
      diff_low_q   <= {HALF_W{1'b0}};
      diff_high_q  <= {HALF_W{1'b0}};
      diff_carry_q <= 1'b0;
      diff_fix_q   <= 1'b0;
    end else begin
      ts_carry_q  <= 1'b0;
      diff_fix_q  <= 1'b0;
      diff_high_q <= diff_high_a + diff_high_b + {{(HALF_W - 1) {1'b0}}, diff_high_cin};
      if (tag_beat) begin
        ts_low_q     <= beat_data_s1[HALF_W-1:0];
        ts_high_q    <= beat_data_s1[MRM_TS_W-1:HALF_W];
        diff_low_q   <= tag_low_diff[HALF_W-1:0];
        diff_carry_q <= tag_low_diff[HALF_W];
        diff_fix_q   <= 1'b1;
      end else begin
        ts_high_q <= ts_high_q + {{(HALF_W - 1) {1'b0}}, ts_carry_q};
        if (advance) begin
          ts_low_q     <= ts_low_next[HALF_W-1:0];
          ts_carry_q   <= ts_low_next[HALF_W];
          diff_low_q   <= diff_low_next[HALF_W-1:0];
          diff_carry_q <= diff_low_next[HALF_W];
        end else if (arm_rise) begin
          diff_low_q   <= ts_low_diff[HALF_W-1:0];
          diff_carry_q <= ts_low_diff[HALF_W];
          diff_fix_q   <= 1'b1;
        end else begin
          diff_carry_q <= 1'b0;
        end
      end
    end
  end

  // Count frame-relative indices of bound beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx_q <= {MRM_IDX_W{1'b0}};
      last_idx_q <= {MRM_IDX_W{1'b0}};
    end else if (bind_d) begin
      beat_idx_q <= IDX_STEP - {{(MRM_IDX_W - POS_W) {1'b0}}, skip};
      last_idx_q <= IDX_STEP + IDX_STEP - 1'b1 - {{(MRM_IDX_W - POS_W) {1'b0}}, skip};
    end else if (push_d) begin
      beat_idx_q <= beat_idx_q + IDX_STEP;
      last_idx_q <= last_idx_q + IDX_STEP;
    end
  end

  // Report the binding, FRAME_TS is EARLIEST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_bind     <= 1'b0;
      ing_frame_ts <= {MRM_TS_W{1'b0}};
    end else begin
      ing_bind <= bind_d && !seq_end;
      if (bind_d) begin
        ing_frame_ts <= earliest;
      end
    end
  end

  // Align the samples to push, skipping those before EARLIEST
  assign beat_shift   = bind_d ? skip : {POS_W{1'b0}};
  assign beat_aligned = beat_data_s1 >> {beat_shift, {SAMPLE_SHIFT_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s2       <= 1'b0;
      restart_s2    <= 1'b0;
      gap_s2        <= 1'b0;
      push_count_s2 <= {PUSH_W{1'b0}};
      span_count_s2 <= {PUSH_W{1'b0}};
    end else begin
      push_s2    <= push_d && !seq_end;
      restart_s2 <= bind_d && !seq_end;
      gap_s2     <= gap_d && !seq_end;
      if (bind_d) begin
        push_count_s2 <= PUSH_FULL - {1'b0, skip};
        span_count_s2 <= PUSH_FULL - {1'b0, skip};
      end else if (reach) begin
        push_count_s2 <= PUSH_FULL + {{(PUSH_W - 1) {1'b0}}, pad};
        span_count_s2 <= start_in_span ? {1'b0, end_pos} + 1'b1 : {PUSH_W{1'b0}};
      end else begin
        push_count_s2 <= PUSH_FULL;
        span_count_s2 <= PUSH_FULL;
      end
    end
  end

  always @(posedge clk) begin
    for (position = 0; position < BEAT_SAMPLES; position = position + 1) begin
      push_vec_s2[position] <= beat_aligned[position*SAMPLE_W+:SAMPLE_W];
    end
    push_vec_s2[BEAT_SAMPLES] <= {SAMPLE_W{1'b0}};
  end

  // Count saturated samples of the span, two per cycle
  always @(*) begin
    for (lane = 0; lane < BEAT_SAMPLES; lane = lane + 1) begin
      sat_flag[lane] = push_s2 && (lane < span_count_s2) &&
          (push_vec_s2[lane][MRM_ADC_W-1:0] == ADC_MIN ||
           push_vec_s2[lane][MRM_ADC_W-1:0] == ADC_MAX ||
           push_vec_s2[lane][SAMPLE_W-1:MRM_ADC_W] == ADC_MIN ||
           push_vec_s2[lane][SAMPLE_W-1:MRM_ADC_W] == ADC_MAX);
    end
    sat_low = {1'b0, sat_flag[0]} + {1'b0, sat_flag[1]};
  end

  // Add nothing from the seq_end cycle on, so the count that the sequencer
  // copies in that cycle holds every pair that ing_sat_inc carried
  assign sat_add = seq_end ? {SAT_INC_W{1'b0}} : (push_s2 ? sat_low : sat_high_s3);
  assign sat_sum = {1'b0, ing_sat_count} + {{(SAT_W - 1) {1'b0}}, sat_add};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_high_s3   <= {SAT_INC_W{1'b0}};
      gap_s3        <= 1'b0;
      ing_gap       <= 1'b0;
      ing_sat_inc   <= {SAT_INC_W{1'b0}};
      ing_sat_count <= {SAT_W{1'b0}};
    end else begin
      sat_high_s3 <= seq_end ? {SAT_INC_W{1'b0}} : {1'b0, sat_flag[2]} + {1'b0, sat_flag[3]};
      gap_s3      <= gap_s2 && !seq_end;
      ing_gap     <= gap_s3 && !seq_end;
      ing_sat_inc <= sat_add;
      if (bind_d) begin
        ing_sat_count <= {SAT_W{1'b0}};
      end else if (sat_sum[SAT_W]) begin
        ing_sat_count <= {SAT_W{1'b1}};
      end else begin
        ing_sat_count <= sat_sum[SAT_W-1:0];
      end
    end
  end

  // Pop a pair and append the pushed samples behind what is left
  assign pop = (buf_count_q >= POP_COUNT);
  assign buf_base = pop ? buf_count_q - POP_COUNT : buf_count_q;

  always @(*) begin
    for (entry = 0; entry < BUF_DEPTH; entry = entry + 1) begin
      if (entry + 2 < BUF_DEPTH) begin
        buf_next[entry] = pop ? buf_q[(entry+2)%BUF_DEPTH] : buf_q[entry];
      end else begin
        buf_next[entry] = buf_q[entry];
      end
      slot = entry[BUF_COUNT_W-1:0] - buf_base;
      push_slot = slot[PUSH_W-1:0];
      if (push_s2 && (entry >= buf_base) && (slot < {1'b0, push_count_s2})) begin
        buf_next[entry] = push_vec_s2[push_slot];
      end
    end
  end

  always @(posedge clk) begin
    for (word = 0; word < BUF_DEPTH; word = word + 1) begin
      buf_q[word] <= buf_next[word];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count_q <= {BUF_COUNT_W{1'b0}};
    end else if (seq_end) begin
      buf_count_q <= {BUF_COUNT_W{1'b0}};
    end else if (push_s2) begin
      buf_count_q <= buf_base + {1'b0, push_count_s2};
    end else begin
      buf_count_q <= buf_base;
    end
  end

  // Send pairs up to the one holding the span's last sample
  assign out_idx_odd = {out_idx_q[MRM_IDX_W-1:1], 1'b1};
  assign send = pop && out_live_q && !out_done_q && !seq_end &&
      (!sch_span_valid || (out_idx_q <= sch_span_end));
  assign send_last = send && sch_span_valid && (out_idx_odd >= sch_span_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live_q    <= 1'b0;
      out_done_q    <= 1'b0;
      sof_pending_q <= 1'b0;
      out_idx_q     <= {MRM_IDX_W{1'b0}};
    end else if (seq_end) begin
      out_live_q    <= 1'b0;
      out_done_q    <= 1'b0;
      sof_pending_q <= 1'b0;
    end else if (restart_s2) begin
      out_live_q    <= 1'b1;
      out_done_q    <= 1'b0;
      sof_pending_q <= 1'b1;
      out_idx_q     <= {MRM_IDX_W{1'b0}};
    end else if (send) begin
      sof_pending_q <= 1'b0;
      out_idx_q     <= out_idx_q + PAIR_STEP;
      if (send_last) begin
        out_done_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid  <= 1'b0;
      pair_sof    <= 1'b0;
      last_sent_q <= 1'b0;
    end else begin
      pair_valid  <= send;
      pair_sof    <= send && sof_pending_q;
      last_sent_q <= send_last;
    end
  end

  always @(posedge clk) begin
    pair_idx <= out_idx_q;
    pair_i0  <= buf_q[0][MRM_ADC_W-1:0];
    pair_q0  <= buf_q[0][SAMPLE_W-1:MRM_ADC_W];
    pair_i1  <= buf_q[1][MRM_ADC_W-1:0];
    pair_q1  <= buf_q[1][SAMPLE_W-1:MRM_ADC_W];
  end

  // Hold span done once the last pair leaves the DC stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_delay_q  <= {DONE_DELAY{1'b0}};
      ing_span_done <= 1'b0;
    end else if (seq_end || restart_s2) begin
      done_delay_q  <= {DONE_DELAY{1'b0}};
      ing_span_done <= 1'b0;
    end else begin
      done_delay_q  <= {done_delay_q[DONE_DELAY-2:0], last_sent_q};
      ing_span_done <= ing_span_done || done_delay_q[DONE_DELAY-1];
    end
  end

endmodule
