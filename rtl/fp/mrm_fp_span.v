// First-path span pass

module mrm_fp_span (
    clk,
    rst_n,
    abort,
    spacing,
    window,
    alias_depth,
    pre_span,
    chk_span,
    fp_shift,
    thr,
    floor_value,
    scan_start,
    scanning,
    in_valid,
    in_word,
    in_last,
    in_energy,
    lag_valid,
    lag,
    rd_req,
    rd_row,
    cor_rd_valid,
    cor_rd_tag,
    cor_rd_i,
    cor_rd_q,
    busy,
    span_valid,
    span_ready,
    span_first,
    span_last,
    span_end,
    span_inside,
    span_x_i,
    span_x_q,
    span_tail,
    span_slope
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WMAX = 1024;
  parameter integer LANES = 128;

  localparam integer PAR = MRM_FP_PAR;
  localparam integer ROWS = WMAX / LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer WORD_W = $clog2(WMAX / PAR);
  localparam integer ROW_BITS = LANES * MRM_CIR_W;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer HALF_W = MRM_FP_HALF_W;
  localparam integer AMP_W = MRM_SPAN_AMP_W;
  localparam integer PART_W = AMP_W / 2;
  localparam integer DIFF_W = AMP_W + 1;
  localparam integer SQUARE_W = 2 * AMP_W;
  localparam integer JOIN_W = SQUARE_W - PART_W - 1;
  localparam integer SLOPE_W = MRM_SPAN_SLOPE_RAW_W;
  localparam integer TAIL_W = MRM_SPAN_TAIL_W;
  localparam integer CLASS_W = MRM_FP_CLASS_W;
  localparam integer LO_W = MRM_FP_CLASS_LO_W;
  localparam integer HI_W = CLASS_W - LO_W;
  localparam integer TERM_W = MRM_FP_TERM_W;
  localparam integer TERM_HI_W = TERM_W - LO_W;
  localparam integer CLASSES = MRM_FP_CLASSES;
  localparam integer CLASS_IDX_W = $clog2(CLASSES);
  localparam integer ENTRIES = CLASSES / PAR;
  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer LAG_S_W = MRM_LAG_W + 1;
  localparam integer COUNT_W = MRM_SPAN_K_W;
  localparam integer READS = MRM_FP_SPAN_READS;
  localparam integer READ_COUNT_W = $clog2(READS + 1);
  localparam integer BEATS = MRM_FP_SPAN_BEATS;
  localparam integer BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam integer LAGS = MRM_FP_SPAN_LAGS;
  localparam integer LAG_COUNT_W = $clog2(LAGS + 1);

  localparam [2:0] SP_IDLE = 3'd0;
  localparam [2:0] SP_SCAN = 3'd1;
  localparam [2:0] SP_SUM = 3'd2;
  localparam [2:0] SP_WAIT = 3'd3;
  localparam [2:0] SP_STREAM = 3'd4;

  localparam [1:0] KIND_PREV = 2'd0;
  localparam [1:0] KIND_NEXT = 2'd1;
  localparam [1:0] KIND_BEAT = 2'd2;

  // Slot tag fields
  localparam integer TAG_CLASS = 0;
  localparam integer TAG_KIND = TAG_CLASS + CLASS_IDX_W;
  localparam integer TAG_INSIDE = TAG_KIND + 2;
  localparam integer TAG_FIRST = TAG_INSIDE + 1;
  localparam integer TAG_LAST = TAG_FIRST + 1;
  localparam integer TAG_END = TAG_LAST + 1;
  localparam integer TAG_LAG_IN = TAG_END + 1;
  localparam integer TAG_FLAT = TAG_LAG_IN + 1;
  localparam integer TAG_CENTRE = TAG_FLAT + 1;
  localparam integer TAG_W = TAG_CENTRE + 1;
  localparam integer SIDE_W = TAG_W + LANE_W;

  // Beat word fields
  localparam integer BEAT_X_Q = 0;
  localparam integer BEAT_X_I = BEAT_X_Q + AMP_W;
  localparam integer BEAT_INSIDE = BEAT_X_I + AMP_W;
  localparam integer BEAT_END = BEAT_INSIDE + 1;
  localparam integer BEAT_LAST = BEAT_END + 1;
  localparam integer BEAT_FIRST = BEAT_LAST + 1;
  localparam integer BEAT_W = BEAT_FIRST + 1;

  // Lag word fields, one word per last beat
  localparam integer LAG_SLOPE = 0;
  localparam integer LAG_TAIL = LAG_SLOPE + SLOPE_W;
  localparam integer LAG_WORD_W = LAG_TAIL + TAIL_W;

  localparam [READ_COUNT_W-1:0] READS_FULL = READS[READ_COUNT_W-1:0];
  localparam [BEAT_COUNT_W-1:0] BEATS_FULL = BEATS[BEAT_COUNT_W-1:0];
  localparam [LAG_COUNT_W-1:0] LAGS_FULL = LAGS[LAG_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire abort;
  input wire [MRM_D_SPACING_W-1:0] spacing;
  input wire [MRM_D_WINDOW_W-1:0] window;
  input wire [MRM_D_ALIAS_DEPTH_W-1:0] alias_depth;
  input wire [MRM_D_PRE_SPAN_W-1:0] pre_span;
  input wire [MRM_D_CHK_SPAN_W-1:0] chk_span;
  input wire [MRM_D_FP_SHIFT_W-1:0] fp_shift;
  input wire [ENERGY_W-1:0] thr;
  input wire [ENERGY_W-1:0] floor_value;
  input wire scan_start;
  output wire scanning;
  input wire in_valid;
  input wire [WORD_W-1:0] in_word;
  input wire in_last;
  input wire [PAR*ENERGY_W-1:0] in_energy;
  input wire lag_valid;
  input wire [MRM_LAG_W-1:0] lag;
  output wire rd_req;
  output wire [ROW_W-1:0] rd_row;
  input wire cor_rd_valid;
  input wire cor_rd_tag;
  input wire [ROW_BITS-1:0] cor_rd_i;
  input wire [ROW_BITS-1:0] cor_rd_q;
  output wire busy;
  output wire span_valid;
  input wire span_ready;
  output wire span_first;
  output wire span_last;
  output wire span_end;
  output wire span_inside;
  output wire [AMP_W-1:0] span_x_i;
  output wire [AMP_W-1:0] span_x_q;
  output wire [TAIL_W-1:0] span_tail;
  output wire [SLOPE_W-1:0] span_slope;

  // Job fields
  wire [1:0] spacing_used;
  wire [2:0] period_log2;
  wire [LAG_S_W-1:0] period;
  wire [CLASS_IDX_W-1:0] class_mask;
  wire [WORD_W-1:0] entry_mask;
  wire [LAG_S_W-1:0] depth_offset;
  wire [COUNT_W-1:0] beats_last;
  wire [COUNT_W-1:0] lags_last;
  wire signed [LAG_S_W-1:0] window_end;

  // Control
  reg [2:0] state_q;
  reg lag_seen_q;

  // Class sums
  reg valid_c1;
  reg last_c1;
  reg [WORD_W-1:0] word_c1;
  reg valid_c2;
  reg last_c2;
  reg [WORD_W-1:0] word_c2;
  reg valid_c3;
  reg last_c3;
  reg first_c3;
  reg [ENTRY_W-1:0] entry_c3;
  reg last_c4;
  wire first_c2;
  wire [ENTRY_W-1:0] entry_c2;
  wire [CLASSES*LO_W-1:0] class_low;
  wire [CLASSES*HI_W-1:0] class_high;

  // Slots
  reg [1:0] kind_q;
  reg [COUNT_W-1:0] lag_count_q;
  reg [COUNT_W-1:0] beat_count_q;
  reg signed [LAG_S_W-1:0] lag_q;
  reg signed [LAG_S_W-1:0] target_q;
  reg [BEAT_COUNT_W-1:0] reserved_q;
  reg [LAG_COUNT_W-1:0] lags_reserved_q;
  reg rd_req_q;
  reg [ROW_W-1:0] rd_row_q;
  wire slot_beat;
  wire slot_last;
  wire slot_end;
  wire lag_inside;
  wire target_inside;
  wire slot_inside;
  wire slot_flat;
  wire [ROW_W-1:0] slot_row;
  wire [TAG_W-1:0] slot_tag;
  wire room;
  wire issue;
  wire [READ_COUNT_W-1:0] reads_out;
  wire side_ready;
  wire side_valid;
  wire [SIDE_W-1:0] side_data;
  wire take;

  // Beat pipeline
  reg valid_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [MRM_CIR_W-1:0] cir_i_s1;
  reg [MRM_CIR_W-1:0] cir_q_s1;
  wire valid_s7;
  wire [TAG_W-1:0] tag_s7;
  wire [ENERGY_W-1:0] energy_s7;
  wire [AMP_W-1:0] amp_i_s7;
  wire [AMP_W-1:0] amp_q_s7;
  reg [AMP_W-1:0] held_i_q;
  reg [AMP_W-1:0] held_q_q;
  reg valid_s8;
  reg [TAG_W-1:0] tag_s8;
  reg [AMP_W-1:0] amp_i_s8;
  reg [AMP_W-1:0] amp_q_s8;
  reg [2:0] flags_s8;
  reg [HALF_W:0] low_s8;
  reg [HALF_W-1:0] high_s8;
  reg signed [DIFF_W-1:0] diff_i_s8;
  reg signed [DIFF_W-1:0] diff_q_s8;
  reg valid_s9;
  reg [TAG_W-1:0] tag_s9;
  reg [AMP_W-1:0] amp_i_s9;
  reg [AMP_W-1:0] amp_q_s9;
  reg [TERM_W-1:0] term_s9;
  reg [AMP_W-1:0] magnitude_i_s9;
  reg [AMP_W-1:0] magnitude_q_s9;
  reg [CLASS_W-1:0] class_s9;
  reg valid_s10;
  reg [TAG_W-1:0] tag_s10;
  reg [AMP_W-1:0] amp_i_s10;
  reg [AMP_W-1:0] amp_q_s10;
  reg carry_s10;
  reg [TERM_HI_W-1:0] term_high_s10;
  reg [CLASS_W-1:0] class_s10;
  reg [2*PART_W-1:0] high_square_i_s10;
  reg [2*PART_W-1:0] high_square_q_s10;
  reg [2*PART_W-1:0] cross_i_s10;
  reg [2*PART_W-1:0] cross_q_s10;
  reg [2*PART_W-1:0] low_square_i_s10;
  reg [2*PART_W-1:0] low_square_q_s10;
  reg [LO_W-1:0] within_low_q;
  reg valid_s11;
  reg [TAG_W-1:0] tag_s11;
  reg [AMP_W-1:0] amp_i_s11;
  reg [AMP_W-1:0] amp_q_s11;
  reg [LO_W-1:0] tail_low_s11;
  reg borrow_s11;
  reg [HI_W-1:0] class_high_s11;
  reg [SQUARE_W-1:0] square_i_s11;
  reg [SQUARE_W-1:0] square_q_s11;
  reg [HI_W-1:0] within_high_q;
  reg valid_s12;
  reg [TAG_W-1:0] tag_s12;
  reg [AMP_W-1:0] amp_i_s12;
  reg [AMP_W-1:0] amp_q_s12;
  reg [CLASS_W-1:0] tail_s12;
  reg [HALF_W-1:0] slope_low_s12;
  reg slope_carry_s12;
  reg [SQUARE_W-HALF_W-1:0] slope_high_i_s12;
  reg [SQUARE_W-HALF_W-1:0] slope_high_q_s12;
  reg [SLOPE_W-1:0] slope_q;
  wire [HALF_W:0] high_diff;
  wire [LO_W:0] within_low_sum;
  wire [HI_W-1:0] within_high_sum;
  wire [LO_W:0] tail_low;
  wire [HI_W-1:0] tail_high;
  wire [JOIN_W-1:0] join_i;
  wire [JOIN_W-1:0] join_q;
  wire [HALF_W:0] slope_low;
  wire [SQUARE_W-HALF_W:0] slope_high;
  wire push;
  wire [BEAT_W-1:0] beat_word;
  wire beat_ready;
  wire [BEAT_W-1:0] out_word;
  wire [BEAT_COUNT_W-1:0] beats_held;
  wire [LAG_WORD_W-1:0] lag_word;
  wire lag_ready;
  wire lag_valid_out;
  wire [LAG_WORD_W-1:0] lag_out;
  wire [LAG_COUNT_W-1:0] lags_held;
  wire pop_last;
  wire pop;

  // Derive the period and the class reach. A spacing code past 16 chips is
  // refused by validation and is taken as 16 here, so the class index stays
  // inside the 32 sums.
  assign spacing_used = (spacing > MRM_FP_SPACING_MAX[1:0]) ? MRM_FP_SPACING_MAX[1:0] : spacing;
  assign period_log2 = MRM_FP_PERIOD_LOG2[2:0] + {1'b0, spacing_used};
  assign period = {{(LAG_S_W - 1) {1'b0}}, 1'b1} << period_log2;
  assign class_mask = period[CLASS_IDX_W-1:0] - 1'b1;
  assign entry_mask = {{(WORD_W - ENTRY_W) {1'b0}}, class_mask[CLASS_IDX_W-1:MRM_FP_PAR_LOG2]};
  assign depth_offset = {{(LAG_S_W - MRM_D_ALIAS_DEPTH_W) {1'b0}}, alias_depth} << period_log2;
  assign beats_last = {{(COUNT_W - MRM_D_ALIAS_DEPTH_W) {1'b0}}, alias_depth} << 1;
  assign lags_last = {{(COUNT_W - MRM_D_PRE_SPAN_W) {1'b0}}, pre_span} +
      {{(COUNT_W - MRM_D_CHK_SPAN_W) {1'b0}}, chk_span};
  assign window_end = {{(LAG_S_W - MRM_D_WINDOW_W) {1'b0}}, window};

  // Sequence the scan and the stream
  assign scanning = (state_q == SP_SCAN);
  assign busy = (state_q != SP_IDLE) || (reads_out != {READ_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SP_IDLE;
    end else if (abort) begin
      state_q <= SP_IDLE;
    end else begin
      case (state_q)
        SP_IDLE: begin
          if (scan_start) begin
            state_q <= SP_SCAN;
          end
        end
        SP_SCAN: begin
          if (in_valid && in_last) begin
            state_q <= SP_SUM;
          end
        end
        SP_SUM: begin
          if (last_c4) begin
            state_q <= SP_WAIT;
          end
        end
        SP_WAIT: begin
          if (lag_seen_q) begin
            state_q <= SP_STREAM;
          end
        end
        SP_STREAM: begin
          if (issue && slot_end) begin
            state_q <= SP_IDLE;
          end
        end
        default: begin
          state_q <= SP_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_seen_q <= 1'b0;
    end else if (abort || scan_start) begin
      lag_seen_q <= 1'b0;
    end else if (lag_valid && state_q != SP_IDLE) begin
      lag_seen_q <= 1'b1;
    end
  end

  // Compare with THR and take off FLOOR, per lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
      last_c1  <= 1'b0;
      valid_c2 <= 1'b0;
      last_c2  <= 1'b0;
      valid_c3 <= 1'b0;
      last_c3  <= 1'b0;
      last_c4  <= 1'b0;
    end else if (abort) begin
      valid_c1 <= 1'b0;
      last_c1  <= 1'b0;
      valid_c2 <= 1'b0;
      last_c2  <= 1'b0;
      valid_c3 <= 1'b0;
      last_c3  <= 1'b0;
      last_c4  <= 1'b0;
    end else begin
      valid_c1 <= in_valid && scanning;
      last_c1  <= in_valid && scanning && in_last;
      valid_c2 <= valid_c1;
      last_c2  <= last_c1;
      valid_c3 <= valid_c2;
      last_c3  <= last_c2;
      last_c4  <= last_c3;
    end
  end

  always @(posedge clk) begin
    word_c1  <= in_word;
    word_c2  <= word_c1;
    first_c3 <= first_c2;
    entry_c3 <= entry_c2;
  end

  // A class's first word starts its sum, so the sums need no clear
  assign first_c2 = (word_c2 & ~entry_mask) == {WORD_W{1'b0}};
  assign entry_c2 = word_c2[ENTRY_W-1:0] & entry_mask[ENTRY_W-1:0];

  genvar lane;
  genvar entry;
  generate
    for (lane = 0; lane < PAR; lane = lane + 1) begin : g_lane
      wire [ENERGY_W-1:0] energy;
      wire [HALF_W:0] high_diff_c2;
      wire [LO_W:0] low_sum_c3;
      wire [HI_W-1:0] high_sum_c4;
      reg [2:0] flags_c1;
      reg [HALF_W:0] low_c1;
      reg [HALF_W-1:0] high_c1;
      reg [TERM_W-1:0] term_c2;
      reg carry_c3;
      reg [TERM_HI_W-1:0] term_high_c3;
      reg [LO_W-1:0] sum_low_q[0:ENTRIES-1];
      reg [HI_W-1:0] sum_high_q[0:ENTRIES-1];

      assign energy = in_energy[lane*ENERGY_W+:ENERGY_W];

      always @(posedge clk) begin
        flags_c1 <= split_flags(energy, thr);
        low_c1   <= {1'b0, energy[HALF_W-1:0]} - {1'b0, floor_value[HALF_W-1:0]};
        high_c1  <= energy[ENERGY_W-1:HALF_W];
      end

      // Keep lags above THR
      assign high_diff_c2 = {1'b0, high_c1} - {1'b0, floor_value[ENERGY_W-1:HALF_W]} -
          {{HALF_W{1'b0}}, low_c1[HALF_W]};

      always @(posedge clk) begin
        term_c2 <= above(flags_c1) ? {high_diff_c2, low_c1[HALF_W-1:0]} : {TERM_W{1'b0}};
      end

      // Add the low slice, then the high slice with its carry
      assign low_sum_c3 = {1'b0, first_c2 ? {LO_W{1'b0}} : sum_low_q[entry_c2]} +
          {1'b0, term_c2[LO_W-1:0]};

      always @(posedge clk) begin
        carry_c3     <= low_sum_c3[LO_W];
        term_high_c3 <= term_c2[TERM_W-1:LO_W];
        if (valid_c2) begin
          sum_low_q[entry_c2] <= low_sum_c3[LO_W-1:0];
        end
      end

      assign high_sum_c4 = (first_c3 ? {HI_W{1'b0}} : sum_high_q[entry_c3]) +
          {{(HI_W - TERM_HI_W) {term_high_c3[TERM_HI_W-1]}}, term_high_c3} +
          {{(HI_W - 1) {1'b0}}, carry_c3};

      always @(posedge clk) begin
        if (valid_c3) begin
          sum_high_q[entry_c3] <= high_sum_c4;
        end
      end

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        assign class_low[(entry*PAR+lane)*LO_W+:LO_W]  = sum_low_q[entry];
        assign class_high[(entry*PAR+lane)*HI_W+:HI_W] = sum_high_q[entry];
      end
    end
  endgenerate

  // Walk the slots: one PREV slot for the lag before the first, then per
  // tested lag a NEXT slot for the slope and its class beats
  assign slot_beat = (kind_q == KIND_BEAT);
  assign slot_last = slot_beat && (beat_count_q == beats_last);
  assign slot_end = slot_last && (lag_count_q == lags_last);
  assign lag_inside = !lag_q[LAG_S_W-1] && (lag_q < window_end);
  assign target_inside = !target_q[LAG_S_W-1] && (target_q < window_end);
  assign slot_inside = target_inside && (lag_inside || !slot_beat);
  assign slot_flat = lag_q[LAG_S_W-1] || (lag_q == {LAG_S_W{1'b0}}) || (lag_q >= window_end - 1'b1);
  assign slot_row = slot_inside ? target_q[LANE_W+:ROW_W] : {ROW_W{1'b0}};

  assign slot_tag[TAG_CLASS+:CLASS_IDX_W] = lag_q[CLASS_IDX_W-1:0] & class_mask;
  assign slot_tag[TAG_KIND+:2] = kind_q;
  assign slot_tag[TAG_INSIDE] = slot_inside;
  assign slot_tag[TAG_FIRST] = slot_beat && (beat_count_q == {COUNT_W{1'b0}});
  assign slot_tag[TAG_LAST] = slot_last;
  assign slot_tag[TAG_END] = slot_end;
  assign slot_tag[TAG_LAG_IN] = lag_inside;
  assign slot_tag[TAG_FLAT] = slot_flat;
  assign slot_tag[TAG_CENTRE] = slot_beat &&
      (beat_count_q == {{(COUNT_W - MRM_D_ALIAS_DEPTH_W) {1'b0}}, alias_depth});

  // Issue while reads and beats have room. Both counts are registers, so
  // the read request has no path from span_ready.
  assign room = (reads_out != READS_FULL) && (reserved_q != BEATS_FULL) &&
      (lags_reserved_q != LAGS_FULL);
  assign issue = (state_q == SP_STREAM) && room && !abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q       <= KIND_PREV;
      lag_count_q  <= {COUNT_W{1'b0}};
      beat_count_q <= {COUNT_W{1'b0}};
      lag_q        <= {LAG_S_W{1'b0}};
      target_q     <= {LAG_S_W{1'b0}};
    end else if (lag_valid) begin
      kind_q       <= KIND_PREV;
      lag_count_q  <= {COUNT_W{1'b0}};
      beat_count_q <= {COUNT_W{1'b0}};
      lag_q        <= {1'b0, lag} - {{(LAG_S_W - MRM_D_PRE_SPAN_W) {1'b0}}, pre_span};
      target_q     <= {1'b0, lag} - {{(LAG_S_W - MRM_D_PRE_SPAN_W) {1'b0}}, pre_span} - 1'b1;
    end else if (issue) begin
      case (kind_q)
        KIND_PREV: begin
          kind_q   <= KIND_NEXT;
          target_q <= lag_q + 1'b1;
        end
        KIND_NEXT: begin
          kind_q       <= KIND_BEAT;
          beat_count_q <= {COUNT_W{1'b0}};
          target_q     <= lag_q - depth_offset;
        end
        default: begin
          if (!slot_last) begin
            beat_count_q <= beat_count_q + 1'b1;
            target_q     <= target_q + period;
          end else begin
            kind_q      <= KIND_NEXT;
            lag_count_q <= lag_count_q + 1'b1;
            lag_q       <= lag_q + 1'b1;
            target_q    <= lag_q + {{(LAG_S_W - 2) {1'b0}}, 2'd2};
          end
        end
      endcase
    end
  end

  // Request the slot's row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q <= 1'b0;
    end else begin
      rd_req_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      rd_row_q <= slot_row;
    end
  end

  assign rd_req = rd_req_q;
  assign rd_row = rd_row_q;

  // Count beats issued and not yet taken by the checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= {BEAT_COUNT_W{1'b0}};
    end else if (abort) begin
      reserved_q <= {BEAT_COUNT_W{1'b0}};
    end else if ((issue && slot_beat) && !pop) begin
      reserved_q <= reserved_q + 1'b1;
    end else if (!(issue && slot_beat) && pop) begin
      reserved_q <= reserved_q - 1'b1;
    end
  end

  // Count lags issued whose last beat is not yet taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lags_reserved_q <= {LAG_COUNT_W{1'b0}};
    end else if (abort) begin
      lags_reserved_q <= {LAG_COUNT_W{1'b0}};
    end else if ((issue && slot_last) && !pop_last) begin
      lags_reserved_q <= lags_reserved_q + 1'b1;
    end else if (!(issue && slot_last) && pop_last) begin
      lags_reserved_q <= lags_reserved_q - 1'b1;
    end
  end

  // Hold each slot's tag until its row returns
  mrm_fifo #(
      .DEPTH(READS),
      .WIDTH(SIDE_W)
  ) side_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (issue),
      .in_ready (side_ready),
      .in_data  ({slot_tag, target_q[LANE_W-1:0]}),
      .out_valid(side_valid),
      .out_ready(take),
      .out_data (side_data),
      .count    (reads_out)
  );

  assign take = cor_rd_valid && !cor_rd_tag && side_valid;

  // Select the slot's lane, zero outside the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= take && !abort;
    end
  end

  always @(posedge clk) begin
    tag_s1 <= side_data[LANE_W+:TAG_W];
    if (side_data[LANE_W+TAG_INSIDE]) begin
      cir_i_s1 <= cor_rd_i[side_data[LANE_W-1:0]*MRM_CIR_W+:MRM_CIR_W];
      cir_q_s1 <= cor_rd_q[side_data[LANE_W-1:0]*MRM_CIR_W+:MRM_CIR_W];
    end else begin
      cir_i_s1 <= {MRM_CIR_W{1'b0}};
      cir_q_s1 <= {MRM_CIR_W{1'b0}};
    end
  end

  mrm_fp_energy #(
      .WORD_W(TAG_W),
      .PAR   (1)
  ) beat_energy (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (abort),
      .fp_shift  (fp_shift),
      .in_valid  (valid_s1),
      .in_word   (tag_s1),
      .in_i      (cir_i_s1),
      .in_q      (cir_q_s1),
      .out_valid (valid_s7),
      .out_word  (tag_s7),
      .out_energy(energy_s7),
      .out_amp_i (amp_i_s7),
      .out_amp_q (amp_q_s7)
  );

  // Advance the valid tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
    end else if (abort) begin
      valid_s8  <= 1'b0;
      valid_s9  <= 1'b0;
      valid_s10 <= 1'b0;
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
    end else begin
      valid_s8  <= valid_s7;
      valid_s9  <= valid_s8;
      valid_s10 <= valid_s9;
      valid_s11 <= valid_s10;
      valid_s12 <= valid_s11;
    end
  end

  always @(posedge clk) begin
    tag_s8    <= tag_s7;
    tag_s9    <= tag_s8;
    tag_s10   <= tag_s9;
    tag_s11   <= tag_s10;
    tag_s12   <= tag_s11;
    amp_i_s8  <= amp_i_s7;
    amp_q_s8  <= amp_q_s7;
    amp_i_s9  <= amp_i_s8;
    amp_q_s9  <= amp_q_s8;
    amp_i_s10 <= amp_i_s9;
    amp_q_s10 <= amp_q_s9;
    amp_i_s11 <= amp_i_s10;
    amp_q_s11 <= amp_q_s10;
    amp_i_s12 <= amp_i_s11;
    amp_q_s12 <= amp_q_s11;
  end

  // Keep the amplitude of the lag before the next tested lag. It comes from
  // the PREV slot first and then from each lag's centre beat, which always
  // passes before the next lag's NEXT slot.
  always @(posedge clk) begin
    if (valid_s7 && (tag_s7[TAG_KIND+:2] == KIND_PREV ||
        (tag_s7[TAG_KIND+:2] == KIND_BEAT && tag_s7[TAG_CENTRE]))) begin
      held_i_q <= amp_i_s7;
      held_q_q <= amp_q_s7;
    end
  end

  // Compare with THR, start e - FLOOR and the slope differences
  always @(posedge clk) begin
    flags_s8  <= split_flags(energy_s7, thr);
    low_s8    <= {1'b0, energy_s7[HALF_W-1:0]} - {1'b0, floor_value[HALF_W-1:0]};
    high_s8   <= energy_s7[ENERGY_W-1:HALF_W];
    diff_i_s8 <= {amp_i_s7[AMP_W-1], amp_i_s7} - {held_i_q[AMP_W-1], held_i_q};
    diff_q_s8 <= {amp_q_s7[AMP_W-1], amp_q_s7} - {held_q_q[AMP_W-1], held_q_q};
  end

  // Finish the term of an inside beat above THR, take the magnitudes and
  // pick the lag's class sum
  assign high_diff = {1'b0, high_s8} - {1'b0, floor_value[ENERGY_W-1:HALF_W]} -
      {{HALF_W{1'b0}}, low_s8[HALF_W]};

  always @(posedge clk) begin
    if (above(flags_s8) && tag_s8[TAG_INSIDE] && tag_s8[TAG_KIND+:2] == KIND_BEAT) begin
      term_s9 <= {high_diff, low_s8[HALF_W-1:0]};
    end else begin
      term_s9 <= {TERM_W{1'b0}};
    end
    magnitude_i_s9 <= diff_i_s8[DIFF_W-1] ? -diff_i_s8[AMP_W-1:0] : diff_i_s8[AMP_W-1:0];
    magnitude_q_s9 <= diff_q_s8[DIFF_W-1] ? -diff_q_s8[AMP_W-1:0] : diff_q_s8[AMP_W-1:0];
    class_s9 <= {
      class_high[tag_s8[TAG_CLASS+:CLASS_IDX_W]*HI_W+:HI_W],
      class_low[tag_s8[TAG_CLASS+:CLASS_IDX_W]*LO_W+:LO_W]
    };
  end

  // Sum the lag's own terms, low slice first
  assign within_low_sum = {1'b0, tag_s9[TAG_FIRST] ? {LO_W{1'b0}} : within_low_q} +
      {1'b0, term_s9[LO_W-1:0]};

  always @(posedge clk) begin
    if (valid_s9 && tag_s9[TAG_KIND+:2] == KIND_BEAT) begin
      within_low_q <= within_low_sum[LO_W-1:0];
    end
    carry_s10         <= within_low_sum[LO_W];
    term_high_s10     <= term_s9[TERM_W-1:LO_W];
    class_s10         <= class_s9;
    high_square_i_s10 <= magnitude_i_s9[AMP_W-1:PART_W] * magnitude_i_s9[AMP_W-1:PART_W];
    high_square_q_s10 <= magnitude_q_s9[AMP_W-1:PART_W] * magnitude_q_s9[AMP_W-1:PART_W];
    cross_i_s10       <= magnitude_i_s9[AMP_W-1:PART_W] * magnitude_i_s9[PART_W-1:0];
    cross_q_s10       <= magnitude_q_s9[AMP_W-1:PART_W] * magnitude_q_s9[PART_W-1:0];
    low_square_i_s10  <= magnitude_i_s9[PART_W-1:0] * magnitude_i_s9[PART_W-1:0];
    low_square_q_s10  <= magnitude_q_s9[PART_W-1:0] * magnitude_q_s9[PART_W-1:0];
  end

  // Finish the lag's sum and start TAIL with the low slices
  assign within_high_sum = (tag_s10[TAG_FIRST] ? {HI_W{1'b0}} : within_high_q) +
      {{(HI_W - TERM_HI_W) {term_high_s10[TERM_HI_W-1]}}, term_high_s10} +
      {{(HI_W - 1) {1'b0}}, carry_s10};
  assign tail_low = {1'b0, class_s10[LO_W-1:0]} - {1'b0, within_low_q};

  // Join each square's products with one 26-bit add
  assign join_i = {high_square_i_s10, low_square_i_s10[2*PART_W-1:PART_W+1]} +
      {{(JOIN_W - 2 * PART_W) {1'b0}}, cross_i_s10};
  assign join_q = {high_square_q_s10, low_square_q_s10[2*PART_W-1:PART_W+1]} +
      {{(JOIN_W - 2 * PART_W) {1'b0}}, cross_q_s10};

  always @(posedge clk) begin
    if (valid_s10 && tag_s10[TAG_KIND+:2] == KIND_BEAT) begin
      within_high_q <= within_high_sum;
    end
    tail_low_s11   <= tail_low[LO_W-1:0];
    borrow_s11     <= tail_low[LO_W];
    class_high_s11 <= class_s10[CLASS_W-1:LO_W];
    square_i_s11   <= {join_i, low_square_i_s10[PART_W:0]};
    square_q_s11   <= {join_q, low_square_q_s10[PART_W:0]};
  end

  // Finish TAIL and add the squares' low halves
  assign tail_high = class_high_s11 - within_high_q - {{(HI_W - 1) {1'b0}}, borrow_s11};
  assign slope_low = {1'b0, square_i_s11[HALF_W-1:0]} + {1'b0, square_q_s11[HALF_W-1:0]};

  always @(posedge clk) begin
    tail_s12         <= {tail_high, tail_low_s11};
    slope_low_s12    <= slope_low[HALF_W-1:0];
    slope_carry_s12  <= slope_low[HALF_W];
    slope_high_i_s12 <= square_i_s11[SQUARE_W-1:HALF_W];
    slope_high_q_s12 <= square_q_s11[SQUARE_W-1:HALF_W];
  end

  // Keep the slope of the lag from its NEXT slot
  assign slope_high = {1'b0, slope_high_i_s12} + {1'b0, slope_high_q_s12} +
      {{(SQUARE_W - HALF_W) {1'b0}}, slope_carry_s12};

  always @(posedge clk) begin
    if (valid_s12 && tag_s12[TAG_KIND+:2] == KIND_NEXT) begin
      if (tag_s12[TAG_FLAT]) begin
        slope_q <= {SLOPE_W{1'b0}};
      end else begin
        slope_q <= {{(SLOPE_W - SQUARE_W - 1) {1'b0}}, slope_high, slope_low_s12};
      end
    end
  end

  // Queue the beat for the checker
  assign push = valid_s12 && (tag_s12[TAG_KIND+:2] == KIND_BEAT) && !abort;

  assign beat_word[BEAT_FIRST] = tag_s12[TAG_FIRST];
  assign beat_word[BEAT_LAST] = tag_s12[TAG_LAST];
  assign beat_word[BEAT_END] = tag_s12[TAG_END];
  assign beat_word[BEAT_INSIDE] = tag_s12[TAG_INSIDE];
  assign beat_word[BEAT_X_I+:AMP_W] = amp_i_s12;
  assign beat_word[BEAT_X_Q+:AMP_W] = amp_q_s12;
  assign lag_word[LAG_TAIL+:TAIL_W] = tag_s12[TAG_LAG_IN] ? tail_s12[TAIL_W-1:0] : {TAIL_W{1'b0}};
  assign lag_word[LAG_SLOPE+:SLOPE_W] = slope_q;

  mrm_fifo #(
      .DEPTH(BEATS),
      .WIDTH(BEAT_W)
  ) beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (push),
      .in_ready (beat_ready),
      .in_data  (beat_word),
      .out_valid(span_valid),
      .out_ready(span_ready),
      .out_data (out_word),
      .count    (beats_held)
  );

  // Keep TAIL and the slope apart, since only last beats carry them
  mrm_fifo #(
      .DEPTH(LAGS),
      .WIDTH(LAG_WORD_W)
  ) lag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (push && tag_s12[TAG_LAST]),
      .in_ready (lag_ready),
      .in_data  (lag_word),
      .out_valid(lag_valid_out),
      .out_ready(pop_last),
      .out_data (lag_out),
      .count    (lags_held)
  );

  assign pop = span_valid && span_ready;
  assign pop_last = pop && span_last;

  assign span_first = out_word[BEAT_FIRST];
  assign span_last = out_word[BEAT_LAST];
  assign span_end = out_word[BEAT_END];
  assign span_inside = out_word[BEAT_INSIDE];
  assign span_x_i = out_word[BEAT_X_I+:AMP_W];
  assign span_x_q = out_word[BEAT_X_Q+:AMP_W];
  assign span_tail = span_last ? lag_out[LAG_TAIL+:TAIL_W] : {TAIL_W{1'b0}};
  assign span_slope = span_last ? lag_out[LAG_SLOPE+:SLOPE_W] : {SLOPE_W{1'b0}};

endmodule
