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
    fp_q6,
    fp_peak_lag,
    fp_floor,
    fp_thr,
    fp_busy
);

  `include "mrm_defs.vh"

  parameter integer WMAX = 1024;
  parameter integer LANES = 128;

  localparam integer PAR = 4;
  localparam integer ROWS = WMAX / LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer GROUPS = LANES / PAR;
  localparam integer GROUP_W = $clog2(GROUPS);
  localparam integer WORDS = WMAX / PAR;
  localparam integer WORD_W = $clog2(WORDS);
  localparam integer LAG_W = WORD_W + 2;
  localparam integer ROW_BITS = LANES * MRM_CIR_W;
  localparam integer GROUP_BITS = PAR * MRM_CIR_W;
  localparam integer ENERGY_BITS = PAR * MRM_ENERGY_W;
  localparam integer TPL_W = 8;
  localparam integer TPL_IDX_W = $clog2(2 * MRM_FIT_TAPS);
  localparam integer TPL_BITS = 2 * MRM_FIT_TAPS * TPL_W;
  localparam integer LOOKUP_ADDR_W = 7;
  localparam integer LOOKUP_W = 12;
  localparam integer HALF_W = MRM_ENERGY_W / 2;
  localparam integer SETTLE = 4;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_PASS = 3'd2;
  localparam [2:0] ST_EVAL = 3'd3;
  localparam [2:0] ST_SEARCH = 3'd4;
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
  output wire [MRM_Q6_W-1:0] fp_q6;
  output wire [MRM_LAG_W-1:0] fp_peak_lag;
  output wire [MRM_ENERGY_W-1:0] fp_floor;
  output wire [MRM_ENERGY_W-1:0] fp_thr;
  output wire fp_busy;

  // Descriptor fields
  wire desc_place;
  wire [MRM_D_WINDOW_W-1:2] desc_window;
  wire [MRM_D_FP_SHIFT_W-1:0] desc_fp_shift;
  wire [MRM_D_NF_LOG2_W-1:0] desc_nf_log2;
  wire [MRM_D_THR_FACTOR_W-1:0] desc_thr_factor;
  wire [MRM_D_SB_SPAN_W-1:0] desc_sb_span;
  wire [MRM_ENERGY_W-1:0] desc_thr_min;
  wire [WORD_W:0] window_words;
  wire [ROW_W:0] window_rows;

  // Control
  reg [2:0] state_q;
  reg started_q;
  reg final_q;
  reg [SETTLE-1:0] settle_q;
  reg cor_idle_seen_q;
  wire cor_done_new;
  wire start;
  wire pass_clear;
  wire pass_complete;

  // Row buffer and reads
  reg row_busy_q;
  reg [ROW_W-1:0] row_q;
  reg [GROUP_W-1:0] group_q;
  reg [ROW_BITS-1:0] row_i_q;
  reg [ROW_BITS-1:0] row_q_q;
  reg [ROW_W:0] next_row_q;
  reg outstanding_q;
  reg [ROW_W:0] rows_in_q;
  wire wb_take;
  wire rd_take;
  wire row_load;
  wire [ROW_W-1:0] load_row;
  wire [ROW_BITS-1:0] load_i;
  wire [ROW_BITS-1:0] load_q;
  wire request;

  // Energies
  wire energy_valid;
  wire [WORD_W-1:0] energy_word;
  wire [ENERGY_BITS-1:0] energy;
  reg [WORD_W:0] words_done_q;

  // Threshold, peak and bitmap
  wire [MRM_ENERGY_W-1:0] floor_value;
  wire [MRM_ENERGY_W-1:0] thr;
  wire thr_valid;
  wire [LAG_W-1:0] peak_lag;
  wire [MRM_ENERGY_W-1:0] peak_energy;
  reg thr_seen_q;
  reg [WORD_W:0] live_from_q;
  reg [WORD_W:0] catch_addr_q;
  reg catch_valid_s1;
  reg [WORD_W-1:0] catch_word_s1;
  reg [WMAX-1:0] bitmap_q;
  wire catch_read;
  wire catch_done;
  wire [PAR-1:0] live_bits;
  wire [PAR-1:0] catch_bits;
  wire [ENERGY_BITS-1:0] ram_rd_data;
  wire ram_rd_en;
  wire [WORD_W-1:0] ram_rd_addr;

  // Search and fit
  reg search_start_q;
  reg no_path_q;
  wire search_done;
  wire search_found;
  wire [LAG_W-1:0] search_lag;
  reg fit_start_q;
  wire fit_done;
  wire [MRM_Q6_W-1:0] fit_q6;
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
  reg [MRM_Q6_W-1:0] result_q6_q;
  reg [MRM_LAG_W-1:0] result_peak_q;
  reg [MRM_ENERGY_W-1:0] result_floor_q;
  reg [MRM_ENERGY_W-1:0] result_thr_q;

  assign desc_place = seq_desc[MRM_D_PLACE_LSB];
  assign desc_window = seq_desc[MRM_D_WINDOW_LSB+2+:MRM_D_WINDOW_W-2];
  assign desc_fp_shift = seq_desc[MRM_D_FP_SHIFT_LSB+:MRM_D_FP_SHIFT_W];
  assign desc_nf_log2 = seq_desc[MRM_D_NF_LOG2_LSB+:MRM_D_NF_LOG2_W];
  assign desc_thr_factor = seq_desc[MRM_D_THR_FACTOR_LSB+:MRM_D_THR_FACTOR_W];
  assign desc_sb_span = seq_desc[MRM_D_SB_SPAN_LSB+:MRM_D_SB_SPAN_W];
  assign desc_thr_min = seq_desc[MRM_D_THR_MIN_LSB+:MRM_ENERGY_W];
  assign window_words = desc_window[MRM_D_WINDOW_W-1:2];
  assign window_rows = desc_window[MRM_D_WINDOW_W-1:7];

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

  // Take cor_done only after it was seen low in this job, so a level left
  // over from the previous job never starts a pass on a stale CIR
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

  // Sequence the placement pass, the final pass, the search and the fit
  assign pass_clear = start || (state_q == ST_WAIT && final_q && cor_done_new);
  assign pass_complete = (words_done_q == window_words) && thr_valid && thr_seen_q &&
      catch_done && settle_q[SETTLE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      final_q        <= 1'b0;
      search_start_q <= 1'b0;
      fit_start_q    <= 1'b0;
      no_path_q      <= 1'b0;
    end else begin
      search_start_q <= 1'b0;
      fit_start_q    <= 1'b0;
      if (seq_end) begin
        state_q <= ST_IDLE;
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
              state_q <= ST_EVAL;
            end
          end
          ST_EVAL: begin
            no_path_q <= !((peak_energy[MRM_ENERGY_W-1:HALF_W] > thr[MRM_ENERGY_W-1:HALF_W]) ||
                (peak_energy[MRM_ENERGY_W-1:HALF_W] == thr[MRM_ENERGY_W-1:HALF_W] &&
                 peak_energy[HALF_W-1:0] > thr[HALF_W-1:0]));
            search_start_q <= 1'b1;
            state_q <= ST_SEARCH;
          end
          ST_SEARCH: begin
            if (search_done) begin
              if (!final_q) begin
                final_q <= 1'b1;
                state_q <= ST_WAIT;
              end else if (no_path_q) begin
                state_q <= ST_HOLD;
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
          default: begin
            state_q <= state_q;
          end
        endcase
      end
    end
  end

  // Take rows from the write-back stream or from the read port. A row is
  // shifted out four lags a cycle, so the next read is requested only as the
  // last group of the current row leaves the buffer.
  assign wb_take = cor_wb_valid && (state_q == ST_PASS) && !final_q;
  assign rd_take = cor_rd_valid && !cor_rd_tag && (state_q == ST_PASS) && final_q;
  assign row_load = wb_take || rd_take;
  assign load_row = wb_take ? cor_wb_row : cor_rd_row;
  assign load_i = wb_take ? cor_wb_i : cor_rd_i;
  assign load_q = wb_take ? cor_wb_q : cor_rd_q;

  assign request = (state_q == ST_PASS) && final_q && (next_row_q != window_rows) &&
      !outstanding_q && (!row_busy_q || group_q == LAST_GROUP) && !row_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q    <= {(ROW_W + 1) {1'b0}};
      outstanding_q <= 1'b0;
      rows_in_q     <= {(ROW_W + 1) {1'b0}};
    end else if (pass_clear || seq_end) begin
      next_row_q    <= {(ROW_W + 1) {1'b0}};
      outstanding_q <= 1'b0;
      rows_in_q     <= {(ROW_W + 1) {1'b0}};
    end else begin
      if (request) begin
        next_row_q    <= next_row_q + 1'b1;
        outstanding_q <= 1'b1;
      end else if (rd_take) begin
        outstanding_q <= 1'b0;
      end
      if (row_load) begin
        rows_in_q <= rows_in_q + 1'b1;
      end
    end
  end

  // Shift four lags a cycle out of the row buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_busy_q <= 1'b0;
      group_q    <= {GROUP_W{1'b0}};
      row_q      <= {ROW_W{1'b0}};
    end else if (pass_clear || seq_end) begin
      row_busy_q <= 1'b0;
      group_q    <= {GROUP_W{1'b0}};
    end else if (row_load) begin
      row_busy_q <= 1'b1;
      group_q    <= {GROUP_W{1'b0}};
      row_q      <= load_row;
    end else if (row_busy_q) begin
      group_q <= group_q + 1'b1;
      if (group_q == LAST_GROUP) begin
        row_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (row_load) begin
      row_i_q <= load_i;
      row_q_q <= load_q;
    end else if (row_busy_q) begin
      row_i_q <= {{GROUP_BITS{1'b0}}, row_i_q[ROW_BITS-1:GROUP_BITS]};
      row_q_q <= {{GROUP_BITS{1'b0}}, row_q_q[ROW_BITS-1:GROUP_BITS]};
    end
  end

  mrm_fp_energy #(
      .PAR   (PAR),
      .WORD_W(WORD_W)
  ) energy_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .fp_shift  (desc_fp_shift),
      .in_valid  (row_busy_q && !pass_clear && !seq_end),
      .in_word   ({row_q, group_q}),
      .in_i      (row_i_q[GROUP_BITS-1:0]),
      .in_q      (row_q_q[GROUP_BITS-1:0]),
      .out_valid (energy_valid),
      .out_word  (energy_word),
      .out_energy(energy)
  );

  // Count digested words and let the peak pipeline settle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_done_q <= {(WORD_W + 1) {1'b0}};
      settle_q     <= {SETTLE{1'b0}};
    end else if (pass_clear) begin
      words_done_q <= {(WORD_W + 1) {1'b0}};
      settle_q     <= {SETTLE{1'b0}};
    end else begin
      if (energy_valid) begin
        words_done_q <= words_done_q + 1'b1;
      end
      settle_q <= {settle_q[SETTLE-2:0], (words_done_q == window_words) && !energy_valid};
    end
  end

  mrm_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(ENERGY_BITS)
  ) energy_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (energy_valid),
      .wr_addr(energy_word),
      .wr_data(energy),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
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
      .in_valid   (energy_valid),
      .in_word    (energy_word),
      .in_energy  (energy),
      .floor_value(floor_value),
      .thr        (thr),
      .thr_valid  (thr_valid)
  );

  mrm_fp_peak #(
      .WORD_W(WORD_W)
  ) peak_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (pass_clear),
      .in_valid   (energy_valid),
      .in_word    (energy_word),
      .in_energy  (energy),
      .peak_lag   (peak_lag),
      .peak_energy(peak_energy)
  );

  // Compare energies with the threshold, split into 16-bit halves
  function automatic above;
    input [MRM_ENERGY_W-1:0] value;
    input [MRM_ENERGY_W-1:0] limit;
    begin
      above = (value[MRM_ENERGY_W-1:HALF_W] > limit[MRM_ENERGY_W-1:HALF_W]) ||
          (value[MRM_ENERGY_W-1:HALF_W] == limit[MRM_ENERGY_W-1:HALF_W] &&
           value[HALF_W-1:0] > limit[HALF_W-1:0]);
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < PAR; lane = lane + 1) begin : g_compare
      assign live_bits[lane]  = above(energy[lane*MRM_ENERGY_W+:MRM_ENERGY_W], thr);
      assign catch_bits[lane] = above(ram_rd_data[lane*MRM_ENERGY_W+:MRM_ENERGY_W], thr);
    end
  endgenerate

  // Note where live compares began, then catch up on the earlier words. The
  // threshold is known only after the noise-floor region, so the words that
  // went by before it are compared again from the energy RAM while the rest
  // of the pass streams in.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_seen_q     <= 1'b0;
      live_from_q    <= {(WORD_W + 1) {1'b0}};
      catch_addr_q   <= {(WORD_W + 1) {1'b0}};
      catch_valid_s1 <= 1'b0;
      catch_word_s1  <= {WORD_W{1'b0}};
    end else if (pass_clear) begin
      thr_seen_q     <= 1'b0;
      live_from_q    <= {(WORD_W + 1) {1'b0}};
      catch_addr_q   <= {(WORD_W + 1) {1'b0}};
      catch_valid_s1 <= 1'b0;
    end else begin
      if (thr_valid && !thr_seen_q) begin
        thr_seen_q  <= 1'b1;
        live_from_q <= words_done_q;
      end
      catch_valid_s1 <= catch_read;
      catch_word_s1  <= catch_addr_q[WORD_W-1:0];
      if (catch_read) begin
        catch_addr_q <= catch_addr_q + 1'b1;
      end
    end
  end

  assign catch_read  = thr_seen_q && (catch_addr_q != live_from_q) && (state_q == ST_PASS);
  assign catch_done  = thr_seen_q && (catch_addr_q == live_from_q) && !catch_valid_s1;

  assign ram_rd_en   = catch_read || fit_rd_en;
  assign ram_rd_addr = catch_read ? catch_addr_q[WORD_W-1:0] : fit_rd_addr;

  // Bitmap of lags above the threshold
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_bitmap
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bitmap_q[word*PAR+:PAR] <= {PAR{1'b0}};
        end else if (pass_clear) begin
          bitmap_q[word*PAR+:PAR] <= {PAR{1'b0}};
        end else if (energy_valid && thr_valid && energy_word == word) begin
          bitmap_q[word*PAR+:PAR] <= live_bits;
        end else if (catch_valid_s1 && catch_word_s1 == word) begin
          bitmap_q[word*PAR+:PAR] <= catch_bits;
        end
      end
    end
  endgenerate

  mrm_fp_search #(
      .WMAX  (WMAX),
      .LAG_W (LAG_W),
      .SPAN_W(MRM_D_SB_SPAN_W)
  ) search (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (search_start_q),
      .bitmap  (bitmap_q),
      .peak_lag(peak_lag),
      .span    (desc_sb_span),
      .done    (search_done),
      .found   (search_found),
      .lag     (search_lag)
  );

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
      .start       (fit_start_q),
      .lead_lag    (search_lag),
      .window_words(window_words),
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
      .q6          (fit_q6)
  );

  // Publish the placement and the final result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q    <= 1'b0;
      place_found_q    <= 1'b0;
      place_lag_q      <= {MRM_LAG_W{1'b0}};
      done_q           <= 1'b0;
      result_no_path_q <= 1'b0;
      result_lag_q     <= {MRM_LAG_W{1'b0}};
      result_q6_q      <= {MRM_Q6_W{1'b0}};
      result_peak_q    <= {MRM_LAG_W{1'b0}};
      result_floor_q   <= {MRM_ENERGY_W{1'b0}};
      result_thr_q     <= {MRM_ENERGY_W{1'b0}};
    end else begin
      place_valid_q <= 1'b0;
      done_q        <= 1'b0;
      if (start) begin
        place_found_q    <= 1'b0;
        place_lag_q      <= {MRM_LAG_W{1'b0}};
        result_no_path_q <= 1'b0;
        result_lag_q     <= {MRM_LAG_W{1'b0}};
        result_q6_q      <= {MRM_Q6_W{1'b0}};
        result_peak_q    <= {MRM_LAG_W{1'b0}};
        result_floor_q   <= {MRM_ENERGY_W{1'b0}};
        result_thr_q     <= {MRM_ENERGY_W{1'b0}};
      end else if (state_q == ST_SEARCH && search_done && !final_q && !seq_end) begin
        place_valid_q <= 1'b1;
        place_found_q <= !no_path_q && search_found;
        place_lag_q   <= no_path_q ? {MRM_LAG_W{1'b0}} : {{(MRM_LAG_W - LAG_W) {1'b0}}, search_lag};
      end else if (!seq_end && ((state_q == ST_SEARCH && search_done && final_q && no_path_q) ||
                                (state_q == ST_FIT && fit_done))) begin
        done_q <= 1'b1;
        result_no_path_q <= no_path_q;
        result_lag_q <= no_path_q ? {MRM_LAG_W{1'b0}} : {{(MRM_LAG_W - LAG_W) {1'b0}}, search_lag};
        result_q6_q <= no_path_q ? {MRM_Q6_W{1'b0}} : fit_q6;
        result_peak_q <= {{(MRM_LAG_W - LAG_W) {1'b0}}, peak_lag};
        result_floor_q <= floor_value;
        result_thr_q <= thr;
      end
    end
  end

  assign fp_rd_req      = request;
  assign fp_rd_row      = next_row_q[ROW_W-1:0];
  assign fp_busy        = (state_q == ST_PASS) && final_q && (rows_in_q != window_rows);
  assign fp_place_valid = place_valid_q;
  assign fp_place_found = place_found_q;
  assign fp_place_lag   = place_lag_q;
  assign fp_done        = done_q;
  assign fp_no_path     = result_no_path_q;
  assign fp_lag         = result_lag_q;
  assign fp_q6          = result_q6_q;
  assign fp_peak_lag    = result_peak_q;
  assign fp_floor       = result_floor_q;
  assign fp_thr         = result_thr_q;

endmodule
