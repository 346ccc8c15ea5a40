// First-path span pass testbench

`timescale 1ns / 1ps

module mrm_fp_span_tb;

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam int Lanes = 128;
  localparam int Wmax = 1024;
  localparam int RowW = $clog2(Wmax / Lanes);
  localparam int RowBits = Lanes * MRM_CIR_W;
  localparam int JobTimeout = 20000;
  // The verdict must be final within 2,048 cycles of the last sample. The
  // checker's own span arithmetic takes about 350 cycles after the last
  // beat, which leaves this much to the span pass after fp_done.
  localparam int SpanBudget = 512;

  typedef struct {
    string name;
    int    window;
    int    spacing;
    int    fp_shift;
    int    nf_log2;
    int    thr_factor;
    int    sb_span;
    longint thr_min;
    int    pk_log2;
    bit    span_en;
    int    depth;
    int    pre_span;
    int    chk_span;
    int    rd_latency;
    int    ready_pct;
    int    abort_at;
    int    reset_at;
    bit    keep_done;
    bit    place;
  } job_t;

  typedef struct {
    bit first;
    bit last;
    bit end_beat;
    bit in_window;
    int x_i;
    int x_q;
    longint unsigned tail;
    longint unsigned slope;
  } beat_t;

  logic                            clk;
  logic                            rst_n;
  logic [          MRM_DESC_W-1:0] seq_desc;
  logic                            seq_arm;
  logic                            seq_end;
  logic [           MRM_GEN_W-1:0] seq_fp_gen;
  logic                            ing_bind;
  logic [                   127:0] fp_tpl;
  logic [           MRM_GEN_W-1:0] fp_gen_active;
  logic [           MRM_GEN_W-1:0] fp_gen_committed;
  logic                            fp_pending;
  logic                            fp_building;
  logic                            cor_done;
  logic                            cor_wb_valid;
  logic [                RowW-1:0] cor_wb_row;
  logic [             RowBits-1:0] cor_wb_i;
  logic [             RowBits-1:0] cor_wb_q;
  logic                            cor_rd_valid;
  logic                            cor_rd_tag;
  logic [                RowW-1:0] cor_rd_row;
  logic [             RowBits-1:0] cor_rd_i;
  logic [             RowBits-1:0] cor_rd_q;
  logic                            fp_rd_req;
  logic [                RowW-1:0] fp_rd_row;
  logic                            fp_place_valid;
  logic                            fp_place_found;
  logic [           MRM_LAG_W-1:0] fp_place_lag;
  logic                            fp_done;
  logic                            fp_no_path;
  logic [           MRM_LAG_W-1:0] fp_lag;
  logic [           MRM_Q10_W-1:0] fp_q10;
  logic [           MRM_LAG_W-1:0] fp_peak_lag;
  logic [        MRM_ENERGY_W-1:0] fp_floor;
  logic [        MRM_ENERGY_W-1:0] fp_thr;
  logic [     MRM_FP_ENERGY_W-1:0] fp_thr_full;
  logic                            fp_busy;
  logic                            fp_span_valid;
  logic                            fp_span_ready;
  logic                            fp_span_first;
  logic                            fp_span_last;
  logic                            fp_span_end;
  logic                            fp_span_inside;
  logic [      MRM_SPAN_AMP_W-1:0] fp_span_x_i;
  logic [      MRM_SPAN_AMP_W-1:0] fp_span_x_q;
  logic [     MRM_SPAN_TAIL_W-1:0] fp_span_tail;
  logic [MRM_SPAN_SLOPE_RAW_W-1:0] fp_span_slope;

  mrm_fp #(
      .WMAX (Wmax),
      .LANES(Lanes)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_desc        (seq_desc),
      .seq_arm         (seq_arm),
      .seq_end         (seq_end),
      .seq_fp_gen      (seq_fp_gen),
      .ing_bind        (ing_bind),
      .reg_fp_tpl_we   (1'b0),
      .reg_fp_tpl_idx  (4'd0),
      .reg_fp_tpl_wdata(8'd0),
      .reg_fp_commit   (1'b0),
      .fp_tpl          (fp_tpl),
      .fp_gen_active   (fp_gen_active),
      .fp_gen_committed(fp_gen_committed),
      .fp_pending      (fp_pending),
      .fp_building     (fp_building),
      .cor_wb_valid    (cor_wb_valid),
      .cor_wb_row      (cor_wb_row),
      .cor_wb_i        (cor_wb_i),
      .cor_wb_q        (cor_wb_q),
      .cor_done        (cor_done),
      .cor_rd_valid    (cor_rd_valid),
      .cor_rd_tag      (cor_rd_tag),
      .cor_rd_row      (cor_rd_row),
      .cor_rd_i        (cor_rd_i),
      .cor_rd_q        (cor_rd_q),
      .fp_rd_req       (fp_rd_req),
      .fp_rd_row       (fp_rd_row),
      .fp_place_valid  (fp_place_valid),
      .fp_place_found  (fp_place_found),
      .fp_place_lag    (fp_place_lag),
      .fp_done         (fp_done),
      .fp_no_path      (fp_no_path),
      .fp_lag          (fp_lag),
      .fp_q10          (fp_q10),
      .fp_peak_lag     (fp_peak_lag),
      .fp_floor        (fp_floor),
      .fp_thr          (fp_thr),
      .fp_thr_full     (fp_thr_full),
      .fp_busy         (fp_busy),
      .fp_span_valid   (fp_span_valid),
      .fp_span_ready   (fp_span_ready),
      .fp_span_first   (fp_span_first),
      .fp_span_last    (fp_span_last),
      .fp_span_end     (fp_span_end),
      .fp_span_inside  (fp_span_inside),
      .fp_span_x_i     (fp_span_x_i),
      .fp_span_x_q     (fp_span_x_q),
      .fp_span_tail    (fp_span_tail),
      .fp_span_slope   (fp_span_slope)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int    final_i                 [Wmax];
  int    final_q                 [Wmax];
  int    errors;
  int    cycle;
  int    jobs_file;
  int    rd_latency;
  int    ready_pct;
  bit    serving;
  bit    collecting;
  beat_t beats                   [   $];
  int    end_cycle;
  int    worst_after_done;
  int    worst_after_cor;
  int    worst_window;
  int    worst_window_after_done;
  job_t  cur;

  function automatic logic [MRM_DESC_W-1:0] make_desc(job_t j);
    logic [MRM_DESC_W-1:0] d;
    d = '0;
    d[MRM_D_SPACING_LSB+:MRM_D_SPACING_W] = j.spacing[1:0];
    d[MRM_D_PLACE_LSB] = j.place;
    d[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W] = j.window[MRM_D_WINDOW_W-1:0];
    d[MRM_D_FP_SHIFT_LSB+:MRM_D_FP_SHIFT_W] = j.fp_shift[3:0];
    d[MRM_D_NF_LOG2_LSB+:MRM_D_NF_LOG2_W] = j.nf_log2[3:0];
    d[MRM_D_THR_FACTOR_LSB+:MRM_D_THR_FACTOR_W] = j.thr_factor[7:0];
    d[MRM_D_SB_SPAN_LSB+:MRM_D_SB_SPAN_W] = j.sb_span[9:0];
    d[MRM_D_THR_MIN_LSB+:32] = j.thr_min[31:0];
    d[MRM_D_PK_LOG2_LSB+:MRM_D_PK_LOG2_W] = j.pk_log2[3:0];
    d[MRM_D_SPAN_EN_LSB] = j.span_en;
    d[MRM_D_ALIAS_DEPTH_LSB+:MRM_D_ALIAS_DEPTH_W] = j.depth[3:0];
    d[MRM_D_PRE_SPAN_LSB+:MRM_D_PRE_SPAN_W] = j.pre_span[3:0];
    d[MRM_D_CHK_SPAN_LSB+:MRM_D_CHK_SPAN_W] = j.chk_span[2:0];
    // Unused fields carry noise so that decoding mistakes show
    d[MRM_D_NSEG_LSB+:MRM_D_NSEG_W] = 2'($urandom);
    d[MRM_D_MF_SHIFT_LSB+:MRM_D_MF_SHIFT_W] = 4'($urandom);
    d[MRM_D_PRE_SCALE_LSB+:MRM_D_PRE_SCALE_W] = 4'($urandom);
    d[MRM_D_UEX_REL_LSB+:32] = $urandom;
    d[MRM_D_EXPL0_LSB+:32] = $urandom;
    d[MRM_D_NARROW_MIN_LSB+:16] = 16'($urandom);
    return d;
  endfunction

  function automatic logic [RowBits-1:0] pack_row(ref int values[Wmax], input int row);
    logic [RowBits-1:0] r;
    for (int k = 0; k < Lanes; k++) r[k*MRM_CIR_W+:MRM_CIR_W] = values[row*Lanes+k][MRM_CIR_W-1:0];
    return r;
  endfunction

  // Answer row reads in order after a fixed latency, with DMA answers between
  logic [RowW-1:0] pending_row[$];
  int              pending_due[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cor_rd_valid <= 1'b0;
    cor_rd_tag <= 1'b0;
    if (fp_rd_req) begin
      if (!serving) begin
        errors++;
        $display("  %s: read request outside the job", cur.name);
      end
      if (!fp_busy) begin
        errors++;
        $display("  %s: read request with fp_busy low", cur.name);
      end
      pending_row.push_back(fp_rd_row);
      pending_due.push_back(cycle + rd_latency);
    end
    if (pending_due.size() > 0 && pending_due[0] <= cycle + 1) begin
      cor_rd_valid <= 1'b1;
      cor_rd_tag   <= 1'b0;
      cor_rd_row   <= pending_row[0];
      cor_rd_i     <= pack_row(final_i, int'(pending_row[0]));
      cor_rd_q     <= pack_row(final_q, int'(pending_row[0]));
      void'(pending_row.pop_front());
      void'(pending_due.pop_front());
    end else if (serving && ($urandom % 8) == 0) begin
      cor_rd_valid <= 1'b1;
      cor_rd_tag   <= 1'b1;
      cor_rd_row   <= RowW'($urandom);
      cor_rd_i     <= {Lanes{26'h3ffffff}};
      cor_rd_q     <= {Lanes{26'h1555555}};
    end
  end

  // Drive ready at the job's rate and collect the beats
  logic stalled_q;
  logic [MRM_SPAN_AMP_W*2+MRM_SPAN_TAIL_W+MRM_SPAN_SLOPE_RAW_W+3:0] held_q;
  wire [MRM_SPAN_AMP_W*2+MRM_SPAN_TAIL_W+MRM_SPAN_SLOPE_RAW_W+3:0] beat_bits = {
    fp_span_first,
    fp_span_last,
    fp_span_end,
    fp_span_inside,
    fp_span_x_i,
    fp_span_x_q,
    fp_span_tail,
    fp_span_slope
  };

  always @(posedge clk) begin
    fp_span_ready <= ($urandom % 100) < ready_pct;
    if (rst_n && !seq_end && stalled_q && (!fp_span_valid || beat_bits != held_q)) begin
      errors++;
      $display("  %s: beat dropped or changed while stalled", cur.name);
    end
    stalled_q <= rst_n && !seq_end && fp_span_valid && !fp_span_ready;
    held_q <= beat_bits;
    if (rst_n && fp_span_valid && fp_span_ready) begin
      beat_t b;
      if (!collecting) begin
        errors++;
        $display("  %s: beat outside the span pass", cur.name);
      end
      b.first = fp_span_first;
      b.last = fp_span_last;
      b.end_beat = fp_span_end;
      b.in_window = fp_span_inside;
      b.x_i = int'($signed(fp_span_x_i));
      b.x_q = int'($signed(fp_span_x_q));
      b.tail = longint'(fp_span_tail);
      b.slope = longint'(fp_span_slope);
      beats.push_back(b);
      if (fp_span_end) end_cycle = cycle;
    end
  end

  // CIR generators
  task automatic fill_noise(input int amplitude);
    for (int l = 0; l < Wmax; l++) begin
      final_i[l] = (amplitude == 0) ? 0 : int'($urandom % (2 * amplitude + 1)) - amplitude;
      final_q[l] = (amplitude == 0) ? 0 : int'($urandom % (2 * amplitude + 1)) - amplitude;
    end
  endtask

  task automatic add_path(input int lag, input int amplitude);
    int shape[5] = '{1, 6, 16, 6, 1};
    for (int d = -2; d <= 2; d++) begin
      int l;
      l = lag + d;
      if (l >= 0 && l < Wmax) begin
        final_i[l] += amplitude * shape[d+2] / 16;
        final_q[l] -= amplitude * shape[d+2] / 32;
      end
    end
  endtask

  // Put copies of a path on its residue class, so that class lags near and
  // past the depth rise above THR
  task automatic add_class_copies(input int lag, input int period, input int window,
                                  input int amplitude, input int count);
    for (int n = 0; n < count; n++) begin
      int m;
      m = int'($urandom % (2 * (window / period) + 1)) - window / period;
      if (m != 0 && lag + m * period >= 0 && lag + m * period < window)
        add_path(lag + m * period, amplitude / (1 + $urandom % 4));
    end
  endtask

  task automatic dump_cir(string label, ref int values[Wmax], input int window);
    $fwrite(jobs_file, "%s", label);
    for (int l = 0; l < window; l++) $fwrite(jobs_file, " %0d", values[l]);
    $fwrite(jobs_file, "\n");
  endtask

  // A read or a beat may still pass in the cycle that seq_end is high
  task automatic end_job();
    seq_end <= 1'b1;
    @(posedge clk);
    seq_end <= 1'b0;
    seq_arm <= 1'b0;
    @(posedge clk);
    collecting = 1'b0;
  endtask

  // Run one job: the final pass after cor_done, then the span pass
  task automatic run_job(job_t j);
    int waited;
    int cor_cycle;
    int scan_cycle;
    int stream_cycle;
    int done_cycle;
    bit expect_beats;
    cur = j;
    rd_latency = j.rd_latency;
    ready_pct = j.ready_pct;
    beats = {};
    end_cycle = -1;
    seq_desc <= make_desc(j);
    @(posedge clk);
    seq_arm <= 1'b1;
    repeat (2) @(posedge clk);
    cor_done <= 1'b0;
    @(posedge clk);
    ing_bind <= 1'b1;
    @(posedge clk);
    ing_bind <= 1'b0;
    @(posedge clk);

    $fwrite(jobs_file, "job %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", j.name,
            j.window, j.spacing, j.fp_shift, j.nf_log2, j.thr_factor, j.sb_span, j.thr_min,
            j.pk_log2, j.span_en, j.depth, j.pre_span, j.chk_span);
    dump_cir("final_i", final_i, j.window);
    dump_cir("final_q", final_q, j.window);

    // Segment 1's rows for the placement pass, which must start no scan
    if (j.place) begin
      collecting = 1'b1;
      for (int r = 0; r < j.window / Lanes; r++) begin
        repeat (40 + $urandom % 30) @(posedge clk);
        cor_wb_valid <= 1'b1;
        cor_wb_row   <= RowW'(r);
        cor_wb_i     <= pack_row(final_i, r);
        cor_wb_q     <= pack_row(final_q, r);
        @(posedge clk);
        cor_wb_valid <= 1'b0;
      end
      waited = 0;
      while (!fp_place_valid && waited < JobTimeout) begin
        @(posedge clk);
        waited++;
        if (fp_busy || fp_rd_req) begin
          errors++;
          $display("  %s: span reads in the placement pass", j.name);
          break;
        end
      end
      if (!fp_place_valid) begin
        errors++;
        $display("  %s: no placement", j.name);
      end
      repeat (300) @(posedge clk);
    end

    cor_done <= 1'b1;
    serving = 1'b1;
    collecting = 1'b1;
    @(posedge clk);
    cor_cycle = cycle;
    done_cycle = -1;
    waited = 0;
    expect_beats = 1'b0;
    scan_cycle = -1;
    stream_cycle = -1;
    while (waited < JobTimeout) begin
      @(posedge clk);
      waited++;
      // Note when the scan starts and the first slot reads
      if (dut.span_start && scan_cycle < 0) scan_cycle = cycle;
      if (dut.span_rd_req && stream_cycle < 0) stream_cycle = cycle;
      if (fp_done) begin
        done_cycle   = cycle;
        expect_beats = j.span_en && !fp_no_path;
        $fwrite(jobs_file, "result %0d %0d %0d\n", fp_no_path, fp_lag, fp_thr_full);
      end
      if (done_cycle < 0 && beats.size() > 0) begin
        errors++;
        $display("  %s: beat before fp_done", j.name);
      end
      if (j.abort_at >= 0 && waited == j.abort_at) begin
        // End the job in mid-pass, then expect silence
        end_job();
        cor_done <= 1'b0;
        serving = 1'b0;
        repeat (100) begin
          @(posedge clk);
          if (fp_span_valid || fp_busy || fp_rd_req || fp_done) begin
            errors++;
            $display("  %s: activity after the job end", j.name);
          end
        end
        pending_row = {};
        pending_due = {};
        foreach (beats[n])
        $fwrite(
            jobs_file,
            "beat %0d %0d %0d %0d %0d %0d %0d %0d\n",
            beats[n].first,
            beats[n].last,
            beats[n].end_beat,
            beats[n].in_window,
            beats[n].x_i,
            beats[n].x_q,
            beats[n].tail,
            beats[n].slope
        );
        $fwrite(jobs_file, "abort %0d\n", waited);
        $display("job %s: ended %0d cycles after cor_done with %0d beats taken", j.name, waited,
                 beats.size());
        return;
      end
      if (j.reset_at >= 0 && waited == j.reset_at) begin
        // Reset in mid-pass, then expect every output quiet
        rst_n <= 1'b0;
        seq_arm <= 1'b0;
        cor_done <= 1'b0;
        serving = 1'b0;
        collecting = 1'b0;
        @(posedge clk);
        pending_row = {};
        pending_due = {};
        @(posedge clk);
        if (fp_span_valid || fp_busy || fp_rd_req || fp_done || fp_thr_full != 0) begin
          errors++;
          $display("  %s: outputs not cleared in reset", j.name);
        end
        rst_n <= 1'b1;
        $fwrite(jobs_file, "abort %0d\n", waited);
        $display("job %s: reset %0d cycles after cor_done", j.name, waited);
        return;
      end
      if (done_cycle >= 0 && !expect_beats && cycle - done_cycle > 700) break;
      if (end_cycle >= 0) break;
    end
    if (waited >= JobTimeout) begin
      errors++;
      $display("  %s: timed out with %0d beats", j.name, beats.size());
    end

    // The CIR is released with the last beat's read
    if (end_cycle >= 0) begin
      int after_done;
      int after_cor;
      @(posedge clk);
      if (fp_busy) begin
        errors++;
        $display("  %s: fp_busy after the last beat", j.name);
      end
      after_done = end_cycle - done_cycle;
      after_cor  = end_cycle - cor_cycle;
      if (j.ready_pct == 100 && after_done > worst_after_done) begin
        worst_after_done = after_done;
        worst_window_after_done = j.window;
      end
      if (j.ready_pct == 100 && after_cor > worst_after_cor) begin
        worst_after_cor = after_cor;
        worst_window = j.window;
      end
      $display(
          "job %s: W %0d P %0d D %0d, %0d beats, last beat %0d cycles after fp_done, %0d after cor_done",
          j.name, j.window, 8 << j.spacing, j.depth, beats.size(), after_done, after_cor);
      $display("job %s: scan from %0d to %0d, fp_done at %0d cycles after cor_done", j.name,
               scan_cycle - cor_cycle, stream_cycle - cor_cycle, done_cycle - cor_cycle);
    end else begin
      $display("job %s: W %0d, %s, %0d beats", j.name, j.window, fp_no_path ? "no path" : "path",
               beats.size());
    end
    foreach (beats[n])
      $fwrite(
          jobs_file,
          "beat %0d %0d %0d %0d %0d %0d %0d %0d\n",
          beats[n].first,
          beats[n].last,
          beats[n].end_beat,
          beats[n].in_window,
          beats[n].x_i,
          beats[n].x_q,
          beats[n].tail,
          beats[n].slope
      );
    end_job();
    if (!j.keep_done) cor_done <= 1'b0;
    serving = 1'b0;
    if (!j.keep_done) repeat (2) @(posedge clk);
  endtask

  function automatic job_t default_job(string name);
    job_t j;
    j.name = name;
    j.window = 1024;
    j.spacing = 1;
    j.fp_shift = 2;
    j.nf_log2 = 6;
    j.thr_factor = 64;
    j.sb_span = 100;
    j.thr_min = 5000;
    j.pk_log2 = 0;
    j.span_en = 1;
    j.depth = 2;
    j.pre_span = 10;
    j.chk_span = 4;
    j.rd_latency = 2;
    j.ready_pct = 100;
    j.abort_at = -1;
    j.reset_at = -1;
    j.keep_done = 0;
    j.place = 0;
    return j;
  endfunction

  // A path at lag with class copies, under a noise floor
  task automatic make_cir(input int lag, input int window, input int spacing, input int noise,
                          input int amplitude);
    fill_noise(noise);
    add_path(lag, amplitude);
    add_class_copies(lag, 8 << spacing, window, amplitude, 6);
    add_class_copies(lag + 1, 8 << spacing, window, amplitude / 2, 3);
  endtask

  initial begin
    job_t j;
    string jobs_path;
    int check_status;
    errors = 0;
    cycle = 0;
    worst_after_done = 0;
    worst_after_cor = 0;
    worst_window = 0;
    worst_window_after_done = 0;
    serving = 1'b0;
    collecting = 1'b0;
    ready_pct = 100;
    stalled_q = 1'b0;
    if (!$value$plusargs("jobs=%s", jobs_path)) jobs_path = "build/sim/fp_span/jobs.txt";
    jobs_file = $fopen(jobs_path, "w");
    if (jobs_file == 0) begin
      $display("TEST FAILED: cannot open %s", jobs_path);
      $finish;
    end
    // Drive a falling edge so that the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    seq_arm = 1'b0;
    seq_end = 1'b0;
    seq_desc = '0;
    seq_fp_gen = '0;
    ing_bind = 1'b0;
    cor_done = 1'b0;
    cor_wb_valid = 1'b0;
    cor_wb_row = '0;
    rd_latency = 2;
    void'($urandom(32'd23));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Full window at the largest depth and span, checker always ready
    for (int s = 1; s <= 2; s++) begin
      make_cir(500, 1024, s, 300, 60000);
      j = default_job($sformatf("full_p%0d_d8", 8 << s));
      j.spacing = s;
      j.depth = 8;
      run_job(j);
    end
    make_cir(300, 512, 0, 300, 60000);
    j = default_job("full_p8_d8");
    j.window = 512;
    j.spacing = 0;
    j.depth = 8;
    run_job(j);

    // Smallest window, no span either side
    make_cir(100, 256, 0, 200, 50000);
    j = default_job("small_no_span");
    j.window = 256;
    j.spacing = 0;
    j.depth = 0;
    j.pre_span = 0;
    j.chk_span = 0;
    run_job(j);

    // First path at the window's ends, so tested and class lags fall outside
    make_cir(2, 256, 1, 100, 50000);
    j = default_job("edge_at_start");
    j.window = 256;
    j.nf_log2 = 3;
    j.thr_min = 1000000;
    j.depth = 4;
    run_job(j);
    fill_noise(100);
    add_path(1021, 60000);
    add_class_copies(1021, 16, 1024, 60000, 8);
    j = default_job("edge_at_end");
    j.sb_span = 0;
    j.depth = 3;
    run_job(j);
    fill_noise(100);
    final_i[0] = 80000;
    final_q[0] = -30000;
    final_i[16] = 40000;
    j = default_job("edge_at_lag_zero");
    j.window = 256;
    j.sb_span = 0;
    j.depth = 1;
    j.pre_span = 3;
    run_job(j);
    fill_noise(100);
    final_i[511] = 80000;
    final_q[511] = 60000;
    j = default_job("edge_at_last_lag");
    j.window = 512;
    j.sb_span = 0;
    j.depth = 5;
    j.pre_span = 0;
    j.chk_span = 4;
    run_job(j);

    // Class lags at exactly W and at -1, where the CIR beyond the window
    // holds noise that must not be read
    fill_noise(200);
    add_path(496, 70000);
    j = default_job("class_lag_at_window");
    j.window = 512;
    j.sb_span = 0;
    j.depth = 2;
    j.pre_span = 0;
    j.chk_span = 0;
    run_job(j);
    fill_noise(200);
    add_path(15, 70000);
    j = default_job("class_lag_below_zero");
    j.window = 256;
    j.nf_log2 = 3;
    j.thr_min = 2000000;
    j.sb_span = 0;
    j.depth = 1;
    j.pre_span = 0;
    j.chk_span = 0;
    run_job(j);

    // Stalled streams, briefly and for long stretches
    make_cir(640, 1024, 1, 300, 70000);
    j = default_job("stall_half");
    j.depth = 6;
    j.ready_pct = 50;
    run_job(j);
    j = default_job("stall_long");
    j.depth = 3;
    j.ready_pct = 3;
    j.rd_latency = 4;
    run_job(j);

    // No beats when SPAN_EN is clear or there is no path
    j = default_job("span_off");
    j.span_en = 0;
    run_job(j);
    fill_noise(0);
    j = default_job("no_path");
    run_job(j);

    // Job ends in the scan, in the stream and in a stalled stream, then a clean job
    make_cir(400, 1024, 2, 300, 70000);
    j = default_job("end_in_scan");
    j.spacing = 2;
    j.depth = 8;
    j.abort_at = 320;
    run_job(j);
    j = default_job("end_in_stream");
    j.spacing = 2;
    j.depth = 8;
    j.abort_at = 620;
    run_job(j);
    j = default_job("end_while_stalled");
    j.spacing = 2;
    j.depth = 8;
    j.ready_pct = 5;
    j.abort_at = 900;
    run_job(j);
    j = default_job("after_end");
    j.spacing = 2;
    j.depth = 8;
    run_job(j);

    // Reset in mid-stream, then a job armed in the first cycle after it
    j = default_job("reset_in_stream");
    j.reset_at = 560;
    run_job(j);
    j = default_job("after_reset");
    run_job(j);

    // Back-to-back jobs with cor_done kept into the next arm
    for (int n = 0; n < 3; n++) begin
      make_cir(200 + 150 * n, 1024, 1, 300, 60000);
      j = default_job($sformatf("back_to_back_%0d", n));
      j.depth = n * 3;
      j.keep_done = (n < 2);
      run_job(j);
    end

    // Previous-segment placement first: only the final pass starts a scan
    make_cir(500, 1024, 1, 300, 60000);
    j = default_job("placement");
    j.place = 1;
    j.depth = 4;
    run_job(j);

    // THR below FLOOR, so some class terms and tails are negative
    make_cir(300, 512, 0, 3000, 60000);
    j = default_job("thr_below_floor");
    j.window = 512;
    j.spacing = 0;
    j.thr_factor = 4;
    j.thr_min = 0;
    j.depth = 1;
    run_job(j);

    // Clamped amplitudes and the largest energies
    fill_noise(60000);
    add_path(600, 30000000);
    add_class_copies(600, 32, 1024, 30000000, 8);
    j = default_job("clamp");
    j.fp_shift = 0;
    j.thr_factor = 17;
    j.depth = 8;
    j.spacing = 2;
    run_job(j);

    // Random CIRs and fields on fixed seeds
    for (int n = 0; n < 24; n++) begin
      j = default_job($sformatf("random_%0d", n));
      j.spacing = $urandom % 3;
      j.window = 256 + 128 * ($urandom % 7);
      if (j.window > 128 * (4 << j.spacing)) j.window = 128 * (4 << j.spacing);
      j.fp_shift = $urandom % 11;
      j.nf_log2 = 3 + $urandom % 6;
      j.thr_factor = 16 + $urandom % 240;
      j.sb_span = $urandom % 200;
      j.thr_min = longint'({32'd0, $urandom % 100000});
      j.pk_log2 = ($urandom % 2 == 1) ? 0 : 2 + $urandom % 8;
      j.depth = $urandom % 9;
      j.pre_span = $urandom % 11;
      j.chk_span = $urandom % 5;
      j.rd_latency = 1 + $urandom % 4;
      j.ready_pct = ($urandom % 2 == 1) ? 100 : 10 + $urandom % 90;
      make_cir($urandom % j.window, j.window, j.spacing, 20 + $urandom % 3000,
               20000 << ($urandom % 6));
      run_job(j);
    end

    $display("fp span: worst %0d cycles from fp_done to the last beat (W = %0d, target %0d)",
             worst_after_done, worst_window_after_done, SpanBudget);
    $display("fp span: worst %0d cycles from cor_done to the last beat (W = %0d)", worst_after_cor,
             worst_window);
    if (worst_after_done > SpanBudget) begin
      errors++;
      $display("  span budget missed");
    end
    $fwrite(jobs_file, "end %0d\n", errors);
    $fclose(jobs_file);
    $display("fp span: %0d testbench errors, comparing %s with the model", errors, jobs_path);
    $fflush();
    check_status = $system($sformatf("python3 dv/units/fp/check_span.py %s", jobs_path));
    if (check_status != 0) $display("TEST FAILED: model check exit status %0d", check_status);
    $finish;
  end

endmodule
