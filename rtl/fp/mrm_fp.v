// First-path finder

module mrm_fp (
    clk,
    rst_n,
    seq_desc,
    seq_arm,
    seq_end,
    seq_fp_gen,
    ing_bind,
    reg_fp_tpl_we,
    reg_fp_tpl_idx,
    reg_fp_tpl_wdata,
    reg_fp_commit,
    fp_tpl,
    fp_gen_active,
    fp_gen_committed,
    fp_pending,
    fp_building,
    cor_wb_valid,
    cor_wb_row,
    cor_wb_i,
    cor_wb_q,
    cor_done,
    cor_rd_valid,
    cor_rd_tag,
    cor_rd_row,
    cor_rd_i,
    cor_rd_q,
    fp_rd_req,
    fp_rd_row,
    fp_place_valid,
    fp_place_found,
    fp_place_lag,
    fp_done,
    fp_no_path,
    fp_lag,
    fp_q10,
    fp_peak_lag,
    fp_floor,
    fp_thr,
    fp_thr_full,
    fp_busy,
    fp_span_valid,
    fp_span_ready,
    fp_span_first,
    fp_span_last,
    fp_span_end,
    fp_span_inside,
    fp_span_x_i,
    fp_span_x_q,
    fp_span_tail,
    fp_span_slope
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
  localparam integer WORDS = WMAX / PAR;
  localparam integer WORD_W = $clog2(WORDS);
  localparam integer LAG_W = WORD_W + MRM_FP_PAR_LOG2;
  localparam integer ROW_BITS = LANES * MRM_CIR_W;
  localparam integer GROUP_BITS = PAR * MRM_CIR_W;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer ENERGY_BITS = PAR * ENERGY_W;
  localparam integer TPL_W = MRM_FP_TPL_W;
  localparam integer TPL_IDX_W = $clog2(2 * MRM_FIT_TAPS);
  localparam integer TPL_BITS = 2 * MRM_FIT_TAPS * TPL_W;
  localparam integer LOOKUP_ADDR_W = MRM_FP_TABLE_ADDR_W;
  localparam integer LOOKUP_W = MRM_FP_TABLE_W;
  localparam integer POST_STEPS = 5;
  localparam integer BLOCKS = WORDS / MRM_FP_BLOCK_WORDS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_PASS = 3'd2;
  localparam [2:0] ST_THR = 3'd3;
  localparam [2:0] ST_EDGE = 3'd4;
  localparam [2:0] ST_FIT = 3'd5;
  localparam [2:0] ST_HOLD = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire [MRM_DESC_W-1:0] seq_desc;
  input wire seq_arm;
  input wire seq_end;
  input wire [MRM_GEN_W-1:0] seq_fp_gen;
  input wire ing_bind;
  input wire reg_fp_tpl_we;
  input wire [TPL_IDX_W-1:0] reg_fp_tpl_idx;
  input wire [TPL_W-1:0] reg_fp_tpl_wdata;
  input wire reg_fp_commit;
  output wire [TPL_BITS-1:0] fp_tpl;
  output wire [MRM_GEN_W-1:0] fp_gen_active;
  output wire [MRM_GEN_W-1:0] fp_gen_committed;
  output wire fp_pending;
  output wire fp_building;
  input wire cor_wb_valid;
  input wire [ROW_W-1:0] cor_wb_row;
  input wire [ROW_BITS-1:0] cor_wb_i;
  input wire [ROW_BITS-1:0] cor_wb_q;
  input wire cor_done;
  input wire cor_rd_valid;
  input wire cor_rd_tag;
  input wire [ROW_W-1:0] cor_rd_row;
  input wire [ROW_BITS-1:0] cor_rd_i;
  input wire [ROW_BITS-1:0] cor_rd_q;
  output wire fp_rd_req;
  output wire [ROW_W-1:0] fp_rd_row;
  output wire fp_place_valid;
  output wire fp_place_found;
  output wire [MRM_LAG_W-1:0] fp_place_lag;
  output wire fp_done;
  output wire fp_no_path;
  output wire [MRM_LAG_W-1:0] fp_lag;
  output wire [MRM_Q10_W-1:0] fp_q10;
  output wire [MRM_LAG_W-1:0] fp_peak_lag;
  output wire [MRM_ENERGY_W-1:0] fp_floor;
  output wire [MRM_ENERGY_W-1:0] fp_thr;
  output wire [ENERGY_W-1:0] fp_thr_full;
  output wire fp_busy;
  output wire fp_span_valid;
  input wire fp_span_ready;
  output wire fp_span_first;
  output wire fp_span_last;
  output wire fp_span_end;
  output wire fp_span_inside;
  output wire [MRM_SPAN_AMP_W-1:0] fp_span_x_i;
  output wire [MRM_SPAN_AMP_W-1:0] fp_span_x_q;
  output wire [MRM_SPAN_TAIL_W-1:0] fp_span_tail;
  output wire [MRM_SPAN_SLOPE_RAW_W-1:0] fp_span_slope;

  // Descriptor fields
  wire desc_place;
  wire [MRM_D_WINDOW_W-1:2] desc_window;
  wire [MRM_D_WINDOW_W-1:0] desc_window_full;
  wire [MRM_D_FP_SHIFT_W-1:0] desc_fp_shift;
  wire [MRM_D_NF_LOG2_W-1:0] desc_nf_log2;
  wire [MRM_D_THR_FACTOR_W-1:0] desc_thr_factor;
  wire [MRM_D_SB_SPAN_W-1:0] desc_sb_span;
  wire [MRM_D_PK_LOG2_W-1:0] desc_pk_log2;
  wire [MRM_ENERGY_W-1:0] desc_thr_min;
  wire desc_span_en;
  wire [MRM_D_SPACING_W-1:0] desc_spacing;
  wire [MRM_D_ALIAS_DEPTH_W-1:0] desc_alias_depth;
  wire [MRM_D_PRE_SPAN_W-1:0] desc_pre_span;
  wire [MRM_D_CHK_SPAN_W-1:0] desc_chk_span;
  wire [WORD_W:0] window_words;
  wire [WORD_W-1:0] last_word;
  wire [ROW_W:0] window_rows;
  reg [ROW_W:0] window_rows_q;

  // Control
  reg [2:0] state_q;
  reg started_q;
  reg final_q;
  reg [POST_STEPS-1:0] post_q;
  reg cor_idle_seen_q;
  wire cor_done_new;
  wire start;
  wire pass_clear;
  wire pass_complete;

  // Rows
  wire row_valid;
  wire [WORD_W-1:0] row_word;
  wire [GROUP_BITS-1:0] row_i;
  wire [GROUP_BITS-1:0] row_q;

  // Energies
  wire energy_valid;
  wire [WORD_W-1:0] energy_word;
  wire [ENERGY_BITS-1:0] energy;
  wire lane_valid;

  // Span pass
  wire span_start;
  wire span_scanning;
  wire span_busy;
  wire span_rd_req;
  wire [ROW_W-1:0] span_rd_row;
  wire reader_rd_req;
  wire [ROW_W-1:0] reader_rd_row;
  wire reader_busy;

  // Threshold, peak and bitmap
  wire [ENERGY_W-1:0] floor_value;
  wire [ENERGY_W-1:0] thr_floor;
  wire thr_valid;
  wire peak_valid;
  wire [LAG_W-1:0] peak_lag;
  wire [ENERGY_W-1:0] peak_energy;
  reg [ENERGY_W-1:0] thr_peak_q;
  reg [2:0] thr_flags_q;
  reg [ENERGY_W-1:0] thr_q;
  reg [2:0] path_flags_q;
  reg [LAG_W-1:0] low_lag_q;
  wire path_none;
  wire placement_none;
  wire result_none;
  wire [BLOCKS*ENERGY_W-1:0] block_max;
  wire [LAG_W:0] low_diff;
  wire [ENERGY_BITS-1:0] ram_rd_data;
  wire ram_rd_en;
  wire [WORD_W-1:0] ram_rd_addr;

  // Templates in use
  reg pending_seen_q;
  reg [MRM_FIT_TAPS-1:0] tap_used_q;
  wire [MRM_FIT_TAPS-1:0] shadow_used;

  // Edge and fit
  reg edge_start_q;
  wire edge_done;
  wire edge_found;
  wire [LAG_W-1:0] edge_lag;
  wire [LAG_W-1:0] anchor_lag;
  wire edge_rd_en;
  wire [WORD_W-1:0] edge_rd_addr;
  reg fit_start_q;
  wire fit_done;
  wire [MRM_Q10_W-1:0] fit_q10;
  wire fit_rd_en;
  wire [WORD_W-1:0] fit_rd_addr;
  wire lookup_en;
  wire [LOOKUP_ADDR_W-1:0] lookup_addr;
  wire [LOOKUP_W-1:0] lookup_num;
  wire [LOOKUP_W-1:0] lookup_den;
  wire [LOOKUP_W-1:0] q0_num;
  wire [LOOKUP_W-1:0] q0_den;

  // Results
  reg place_valid_q;
  reg place_found_q;
  reg [MRM_LAG_W-1:0] place_lag_q;
  reg done_q;
  reg result_no_path_q;
  reg [MRM_LAG_W-1:0] result_lag_q;
  reg [MRM_Q10_W-1:0] result_q10_q;
  reg [MRM_LAG_W-1:0] result_peak_q;
  reg [MRM_ENERGY_W-1:0] result_floor_q;
  reg [MRM_ENERGY_W-1:0] result_thr_q;
  reg [ENERGY_W-1:0] result_thr_full_q;

  assign desc_place = seq_desc[MRM_D_PLACE_LSB];
  assign desc_window = seq_desc[MRM_D_WINDOW_LSB+2+:MRM_D_WINDOW_W-2];
  assign desc_fp_shift = seq_desc[MRM_D_FP_SHIFT_LSB+:MRM_D_FP_SHIFT_W];
  assign desc_nf_log2 = seq_desc[MRM_D_NF_LOG2_LSB+:MRM_D_NF_LOG2_W];
  assign desc_thr_factor = seq_desc[MRM_D_THR_FACTOR_LSB+:MRM_D_THR_FACTOR_W];
  assign desc_sb_span = seq_desc[MRM_D_SB_SPAN_LSB+:MRM_D_SB_SPAN_W];
  assign desc_pk_log2 = seq_desc[MRM_D_PK_LOG2_LSB+:MRM_D_PK_LOG2_W];
  assign desc_thr_min = seq_desc[MRM_D_THR_MIN_LSB+:MRM_ENERGY_W];
  assign desc_span_en = seq_desc[MRM_D_SPAN_EN_LSB];
  assign desc_spacing = seq_desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W];
  assign desc_alias_depth = seq_desc[MRM_D_ALIAS_DEPTH_LSB+:MRM_D_ALIAS_DEPTH_W];
  assign desc_pre_span = seq_desc[MRM_D_PRE_SPAN_LSB+:MRM_D_PRE_SPAN_W];
  assign desc_chk_span = seq_desc[MRM_D_CHK_SPAN_LSB+:MRM_D_CHK_SPAN_W];
  assign desc_window_full = seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  assign window_words = desc_window[MRM_D_WINDOW_W-1:2];
  assign last_word = window_words[WORD_W-1:0] - 1'b1;
  assign window_rows = desc_window[LANE_W+:ROW_W+1];

  // Saturate to the record field
  function automatic [MRM_ENERGY_W-1:0] saturate;
    input [ENERGY_W-1:0] value;
    begin
      saturate = (|value[ENERGY_W-1:MRM_ENERGY_W]) ? {MRM_ENERGY_W{1'b1}} : value[MRM_ENERGY_W-1:0];
    end
  endfunction

  // Start once per arm
  assign start = seq_arm && !started_q && !seq_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (!seq_arm) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b1;
    end
  end

  // Hold the row count for the reader
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rows_q <= {(ROW_W + 1) {1'b0}};
    end else if (start) begin
      window_rows_q <= window_rows;
    end
  end

  // Take cor_done once seen low, because a level left from the previous
  // job would start a pass on a stale CIR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_idle_seen_q <= 1'b0;
    end else if (start) begin
      cor_idle_seen_q <= 1'b0;
    end else if (!cor_done) begin
      cor_idle_seen_q <= 1'b1;
    end
  end

  assign cor_done_new = cor_done && cor_idle_seen_q;

  // Sequence the passes
  assign pass_clear = start || (state_q == ST_WAIT && final_q && cor_done_new);
  assign pass_complete = peak_valid && thr_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      final_q      <= 1'b0;
      post_q       <= {POST_STEPS{1'b0}};
      edge_start_q <= 1'b0;
      fit_start_q  <= 1'b0;
    end else begin
      edge_start_q <= 1'b0;
      fit_start_q  <= 1'b0;
      post_q       <= {post_q[POST_STEPS-2:0], 1'b0};
      if (seq_end) begin
        state_q <= ST_IDLE;
        post_q  <= {POST_STEPS{1'b0}};
      end else if (start) begin
        state_q <= desc_place ? ST_PASS : ST_WAIT;
        final_q <= !desc_place;
      end else begin
        case (state_q)
          ST_WAIT: begin
            if (cor_done_new) begin
              state_q <= ST_PASS;
            end
          end
          ST_PASS: begin
            if (pass_complete) begin
              post_q  <= {{(POST_STEPS - 1) {1'b0}}, 1'b1};
              state_q <= ST_THR;
            end
          end
          ST_THR: begin
            if (post_q[POST_STEPS-1]) begin
              if (above(path_flags_q)) begin
                edge_start_q <= 1'b1;
                state_q <= ST_EDGE;
              end else if (!final_q) begin
                final_q <= 1'b1;
                state_q <= ST_WAIT;
              end else begin
                state_q <= ST_HOLD;
              end
            end
          end
          ST_EDGE: begin
            if (edge_done) begin
              if (!final_q) begin
                final_q <= 1'b1;
                state_q <= ST_WAIT;
              end else begin
                fit_start_q <= 1'b1;
                state_q <= ST_FIT;
              end
            end
          end
          ST_FIT: begin
            if (fit_done) begin
              state_q <= ST_HOLD;
            end
          end
          ST_IDLE, ST_HOLD: begin
            state_q <= state_q;
          end
          default: begin
            state_q <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // Form THR and compare the peak
  always @(posedge clk) begin
    if (post_q[0]) begin
      thr_peak_q <= (desc_pk_log2 == {MRM_D_PK_LOG2_W{1'b0}}) ? {ENERGY_W{1'b0}} :
          peak_energy >> desc_pk_log2;
    end
    if (post_q[1]) begin
      thr_flags_q <= split_flags(thr_peak_q, thr_floor);
    end
    if (post_q[2]) begin
      thr_q <= above(thr_flags_q) ? thr_peak_q : thr_floor;
      low_lag_q <= low_diff[LAG_W] ? {LAG_W{1'b0}} : low_diff[LAG_W-1:0];
    end
    if (post_q[3]) begin
      path_flags_q <= split_flags(peak_energy, thr_q);
    end
  end

  assign low_diff = {1'b0, peak_lag} - {{(LAG_W + 1 - MRM_D_SB_SPAN_W) {1'b0}}, desc_sb_span};

  mrm_fp_reader #(
      .WMAX (WMAX),
      .LANES(LANES)
  ) reader (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (pass_clear || seq_end || span_start),
      .pass        (state_q == ST_PASS || span_scanning),
      .final_pass  (final_q),
      .window_rows (window_rows_q),
      .cor_wb_valid(cor_wb_valid),
      .cor_wb_row  (cor_wb_row),
      .cor_wb_i    (cor_wb_i),
      .cor_wb_q    (cor_wb_q),
      .cor_rd_valid(cor_rd_valid),
      .cor_rd_tag  (cor_rd_tag),
      .cor_rd_row  (cor_rd_row),
      .cor_rd_i    (cor_rd_i),
      .cor_rd_q    (cor_rd_q),
      .rd_req      (reader_rd_req),
      .rd_row      (reader_rd_row),
      .busy        (reader_busy),
      .out_valid   (row_valid),
      .out_word    (row_word),
      .out_i       (row_i),
      .out_q       (row_q)
  );

  mrm_fp_energy #(
      .WORD_W(WORD_W)
  ) energy_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (pass_clear || seq_end),
      .fp_shift  (desc_fp_shift),
      .in_valid  (row_valid && !pass_clear && !seq_end),
      .in_word   (row_word),
      .in_i      (row_i),
      .in_q      (row_q),
      .out_valid (energy_valid),
      .out_word  (energy_word),
      .out_energy(energy),
      .out_amp_i (),
      .out_amp_q ()
  );

  // Keep the span scan's words away from the first-path stages
  assign lane_valid = energy_valid && !span_scanning;

  mrm_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(ENERGY_BITS)
  ) energy_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (lane_valid),
      .wr_addr(energy_word),
      .wr_data(energy),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .forward()
  );

  mrm_fp_floor #(
      .WORD_W(WORD_W)
  ) floor_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (pass_clear),
      .nf_log2    (desc_nf_log2),
      .thr_factor (desc_thr_factor),
      .thr_min    (desc_thr_min),
      .in_valid   (lane_valid),
      .in_word    (energy_word),
      .in_energy  (energy),
      .floor_value(floor_value),
      .thr        (thr_floor),
      .thr_valid  (thr_valid)
  );

  mrm_fp_peak #(
      .WORD_W(WORD_W),
      .BLOCKS(BLOCKS)
  ) peak_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (pass_clear),
      .in_valid   (lane_valid),
      .in_last    (energy_word == last_word),
      .in_word    (energy_word),
      .in_energy  (energy),
      .peak_valid (peak_valid),
      .peak_lag   (peak_lag),
      .peak_energy(peak_energy),
      .block_max  (block_max)
  );

  mrm_fp_edge #(
      .WMAX  (WMAX),
      .WORD_W(WORD_W)
  ) edge_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (pass_clear || seq_end),
      .in_valid  (lane_valid),
      .in_last   (energy_word == last_word),
      .in_word   (energy_word),
      .in_energy (energy),
      .start     (edge_start_q),
      .anchor_en (final_q),
      .thr       (thr_q),
      .low_lag   (low_lag_q),
      .peak_lag  (peak_lag),
      .block_max (block_max),
      .rd_en     (edge_rd_en),
      .rd_addr   (edge_rd_addr),
      .rd_data   (ram_rd_data),
      .done      (edge_done),
      .found     (edge_found),
      .lead_lag  (edge_lag),
      .anchor_lag(anchor_lag)
  );

  assign ram_rd_en = edge_rd_en || fit_rd_en;
  assign ram_rd_addr = edge_rd_en ? edge_rd_addr : fit_rd_addr;

  // Start the span scan as soon as the final pass has a path. It reads the
  // CIR again while the edge search and the fit use the energy RAM.
  assign span_start = (state_q == ST_THR) && post_q[POST_STEPS-1] && above(
      path_flags_q
  ) && final_q && desc_span_en && !seq_end;

  mrm_fp_span #(
      .WMAX (WMAX),
      .LANES(LANES)
  ) span (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (seq_end || start),
      .spacing     (desc_spacing),
      .window      (desc_window_full),
      .alias_depth (desc_alias_depth),
      .pre_span    (desc_pre_span),
      .chk_span    (desc_chk_span),
      .fp_shift    (desc_fp_shift),
      .thr         (thr_q),
      .floor_value (floor_value),
      .scan_start  (span_start),
      .scanning    (span_scanning),
      .in_valid    (energy_valid),
      .in_word     (energy_word),
      .in_last     (energy_word == last_word),
      .in_energy   (energy),
      .lag_valid   (done_q && !result_no_path_q),
      .lag         (result_lag_q),
      .rd_req      (span_rd_req),
      .rd_row      (span_rd_row),
      .cor_rd_valid(cor_rd_valid),
      .cor_rd_tag  (cor_rd_tag),
      .cor_rd_i    (cor_rd_i),
      .cor_rd_q    (cor_rd_q),
      .busy        (span_busy),
      .span_valid  (fp_span_valid),
      .span_ready  (fp_span_ready),
      .span_first  (fp_span_first),
      .span_last   (fp_span_last),
      .span_end    (fp_span_end),
      .span_inside (fp_span_inside),
      .span_x_i    (fp_span_x_i),
      .span_x_q    (fp_span_x_q),
      .span_tail   (fp_span_tail),
      .span_slope  (fp_span_slope)
  );

  // Share the read port. The scan has taken its last row before the first
  // span slot issues, so the two never ask together.
  assign fp_rd_req = reader_rd_req || span_rd_req;
  assign fp_rd_row = span_rd_req ? span_rd_row : reader_rd_row;
  assign fp_busy   = reader_busy || span_busy;

  // Track the used taps. The shadow set can change at the earliest one cycle
  // after PENDING falls, so in that cycle it still holds the swapped-in set.
  genvar tap;
  generate
    for (tap = 0; tap < MRM_FIT_TAPS; tap = tap + 1) begin : g_used
      assign shadow_used[tap] = (fp_tpl[tap*TPL_W+:TPL_W] != {TPL_W{1'b0}}) ||
          (fp_tpl[(MRM_FIT_TAPS+tap)*TPL_W+:TPL_W] != {TPL_W{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_seen_q <= 1'b0;
      tap_used_q     <= {MRM_FIT_TAPS{1'b0}};
    end else begin
      pending_seen_q <= fp_pending;
      if (pending_seen_q && !fp_pending) begin
        tap_used_q <= shadow_used;
      end
    end
  end

  mrm_fp_tpl templates (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_fp_gen      (seq_fp_gen),
      .ing_bind        (ing_bind),
      .reg_fp_tpl_we   (reg_fp_tpl_we),
      .reg_fp_tpl_idx  (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata(reg_fp_tpl_wdata),
      .reg_fp_commit   (reg_fp_commit),
      .fp_tpl          (fp_tpl),
      .fp_gen_active   (fp_gen_active),
      .fp_gen_committed(fp_gen_committed),
      .fp_pending      (fp_pending),
      .fp_building     (fp_building),
      .lookup_en       (lookup_en),
      .lookup_addr     (lookup_addr),
      .lookup_num      (lookup_num),
      .lookup_den      (lookup_den),
      .q0_num          (q0_num),
      .q0_den          (q0_den)
  );

  mrm_fp_fit #(
      .WORD_W(WORD_W)
  ) fit (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (seq_end),
      .start       (fit_start_q),
      .anchor_lag  (anchor_lag),
      .window_words(window_words),
      .thr         (thr_q),
      .tap_used    (tap_used_q),
      .rd_en       (fit_rd_en),
      .rd_addr     (fit_rd_addr),
      .rd_data     (ram_rd_data),
      .lookup_en   (lookup_en),
      .lookup_addr (lookup_addr),
      .lookup_num  (lookup_num),
      .lookup_den  (lookup_den),
      .q0_num      (q0_num),
      .q0_den      (q0_den),
      .done        (fit_done),
      .q10         (fit_q10)
  );

  // Publish the results
  assign path_none = (state_q == ST_THR) && post_q[POST_STEPS-1] && !above(path_flags_q);
  assign placement_none = path_none && !final_q;
  assign result_none = path_none && final_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q     <= 1'b0;
      place_found_q     <= 1'b0;
      place_lag_q       <= {MRM_LAG_W{1'b0}};
      done_q            <= 1'b0;
      result_no_path_q  <= 1'b0;
      result_lag_q      <= {MRM_LAG_W{1'b0}};
      result_q10_q      <= {MRM_Q10_W{1'b0}};
      result_peak_q     <= {MRM_LAG_W{1'b0}};
      result_floor_q    <= {MRM_ENERGY_W{1'b0}};
      result_thr_q      <= {MRM_ENERGY_W{1'b0}};
      result_thr_full_q <= {ENERGY_W{1'b0}};
    end else begin
      place_valid_q <= 1'b0;
      done_q        <= 1'b0;
      if (start) begin
        place_found_q     <= 1'b0;
        place_lag_q       <= {MRM_LAG_W{1'b0}};
        result_no_path_q  <= 1'b0;
        result_lag_q      <= {MRM_LAG_W{1'b0}};
        result_q10_q      <= {MRM_Q10_W{1'b0}};
        result_peak_q     <= {MRM_LAG_W{1'b0}};
        result_floor_q    <= {MRM_ENERGY_W{1'b0}};
        result_thr_q      <= {MRM_ENERGY_W{1'b0}};
        result_thr_full_q <= {ENERGY_W{1'b0}};
      end else if (!final_q && !seq_end && (placement_none || (state_q == ST_EDGE && edge_done))) begin
        place_valid_q <= 1'b1;
        place_found_q <= !placement_none && edge_found;
        place_lag_q   <= placement_none ? {MRM_LAG_W{1'b0}} :
            {{(MRM_LAG_W - LAG_W) {1'b0}}, edge_lag};
      end else if (final_q && !seq_end && (result_none || (state_q == ST_FIT && fit_done))) begin
        done_q <= 1'b1;
        result_no_path_q <= result_none;
        result_lag_q <= result_none ? {MRM_LAG_W{1'b0}} : {{(MRM_LAG_W - LAG_W) {1'b0}}, edge_lag};
        result_q10_q <= result_none ? {MRM_Q10_W{1'b0}} : fit_q10;
        result_peak_q <= {{(MRM_LAG_W - LAG_W) {1'b0}}, peak_lag};
        result_floor_q <= saturate(floor_value);
        result_thr_q <= saturate(thr_q);
        result_thr_full_q <= thr_q;
      end
    end
  end

  assign fp_place_valid = place_valid_q;
  assign fp_place_found = place_found_q;
  assign fp_place_lag   = place_lag_q;
  assign fp_done        = done_q;
  assign fp_no_path     = result_no_path_q;
  assign fp_lag         = result_lag_q;
  assign fp_q10         = result_q10_q;
  assign fp_peak_lag    = result_peak_q;
  assign fp_floor       = result_floor_q;
  assign fp_thr         = result_thr_q;
  assign fp_thr_full    = result_thr_full_q;

endmodule
