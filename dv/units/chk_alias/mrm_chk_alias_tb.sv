// Alias engine testbench

`timescale 1ns / 1ps

module mrm_chk_alias_tb;

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam int Lags = MRM_CLASS_LAGS;
  localparam int LagsMax = 64;
  localparam int CycleLimit = 4_000_000;
  // Every lag of a job reaches the output within this many cycles of the
  // job's last beat, at any depth
  localparam int DrainLimit = 2000;
  // Cycles from the last beat of a stream at one beat a cycle to the last
  // result, for 15 lags at D = 8
  localparam int TailBudget = 350;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  start;
  logic                                  abort;
  logic [         MRM_ALIAS_DEPTH_W-1:0] alias_depth;
  logic [             MRM_CHECKED_W-1:0] count;
  logic [               MRM_RECIP_W-1:0] recip;
  logic [           MRM_COUNT_LEN_W-1:0] count_len;
  logic [                           3:0] fp_shift;
  logic [MRM_CORR_SUMS*MRM_POLSUM_W-1:0] corr_sums;
  logic [MRM_PAIR_SUMS*MRM_POLSUM_W-1:0] pair_sums;
  logic                                  in_valid;
  logic                                  in_ready;
  logic                                  in_first;
  logic                                  in_last;
  logic                                  in_end;
  logic                                  in_inside;
  logic [            MRM_SPAN_AMP_W-1:0] in_x_i;
  logic [            MRM_SPAN_AMP_W-1:0] in_x_q;
  logic [           MRM_SPAN_TAIL_W-1:0] in_tail;
  logic [      MRM_SPAN_SLOPE_RAW_W-1:0] in_slope;
  logic                                  out_valid;
  logic                                  out_last;
  logic [          MRM_SPAN_ALIAS_W-1:0] out_alias;
  logic [          MRM_SPAN_SLOPE_W-1:0] out_slope;
  logic [         MRM_SPAN_CENTRE_W-1:0] out_centre;
  logic                                  out_wide;

  mrm_chk_alias dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .abort      (abort),
      .alias_depth(alias_depth),
      .count      (count),
      .recip      (recip),
      .count_len  (count_len),
      .fp_shift   (fp_shift),
      .corr_sums  (corr_sums),
      .pair_sums  (pair_sums),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_first   (in_first),
      .in_last    (in_last),
      .in_end     (in_end),
      .in_inside  (in_inside),
      .in_x_i     (in_x_i),
      .in_x_q     (in_x_q),
      .in_tail    (in_tail),
      .in_slope   (in_slope),
      .out_valid  (out_valid),
      .out_last   (out_last),
      .out_alias  (out_alias),
      .out_slope  (out_slope),
      .out_centre (out_centre),
      .out_wide   (out_wide)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    logic [MRM_SPAN_ALIAS_W-1:0]  alias_value;
    logic [MRM_SPAN_SLOPE_W-1:0]  slope;
    logic [MRM_SPAN_CENTRE_W-1:0] centre;
    logic                         wide;
    logic                         last;
  } result_t;

  // Job read from the vector file
  int depth;
  int job_count;
  int job_recip;
  int job_length;
  int job_shift;
  int lag_count;
  int stall_pct;
  int abort_beat;
  int reset_beat;
  int gap;
  int measure;
  logic [MRM_SPAN_TAIL_W-1:0] lag_tail[LagsMax];
  logic [MRM_SPAN_SLOPE_RAW_W-1:0] lag_slope[LagsMax];
  logic lag_end[LagsMax];
  logic beat_inside[LagsMax][Lags];
  logic [MRM_SPAN_AMP_W-1:0] beat_x_i[LagsMax][Lags];
  logic [MRM_SPAN_AMP_W-1:0] beat_x_q[LagsMax][Lags];
  result_t expected[LagsMax];

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int jobs_run = 0;
  int lags_checked = 0;
  int wide_checked = 0;
  int results_seen = 0;
  bit expect_none = 1'b0;
  int last_beat_cycle;
  int first_beat_cycle;
  int last_result_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("ERROR: cycle limit of %0d reached", CycleLimit);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // Compare every result with the model's, in stream order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expect_none) begin
        check(1'b0, "result after an abort or reset");
      end else if (results_seen >= lag_count) begin
        check(1'b0, $sformatf("job %0d: more results than its %0d lags", jobs_run, lag_count));
      end else begin
        result_t want;
        want = expected[results_seen];
        check(
            out_alias == want.alias_value && out_wide == want.wide && out_last == want.last
                && (out_slope == want.slope || want.wide) && (out_centre == want.centre
                || want.wide),
            $sformatf(
            "job %0d lag %0d (D %0d, N %0d): alias %h slope %h centre %h wide %0d last %0d, expected %h %h %h %0d %0d",
            jobs_run,
            results_seen,
            depth,
            job_count,
            out_alias,
            out_slope,
            out_centre,
            out_wide,
            out_last,
            want.alias_value,
            want.slope,
            want.centre,
            want.wide,
            want.last
            ));
        lags_checked++;
        if (want.wide) wide_checked++;
        results_seen++;
        last_result_cycle = cycle;
      end
    end
  end

  // Read one job from the vector file
  function automatic bit read_job(int file);
    string tag;
    logic [127:0] value;
    logic [127:0] slope_value;
    logic [127:0] centre_value;
    int flag;
    int beat_in;
    logic [127:0] x_i;
    logic [127:0] x_q;
    if ($fscanf(file, " %s", tag) != 1) return 0;
    if (tag != "J") $fatal(1, "vector file: expected J, read %s", tag);
    void'($fscanf(
        file,
        " %d %d %d %d %d %d %d %d %d %d %d",
        depth,
        job_count,
        job_recip,
        job_length,
        job_shift,
        lag_count,
        stall_pct,
        abort_beat,
        reset_beat,
        gap,
        measure
    ));
    void'($fscanf(file, " %s", tag));
    for (int e = 0; e < MRM_CORR_SUMS; e++) begin
      void'($fscanf(file, " %h", value));
      corr_sums[e*MRM_POLSUM_W+:MRM_POLSUM_W] = value[MRM_POLSUM_W-1:0];
    end
    void'($fscanf(file, " %s", tag));
    for (int e = 0; e < MRM_PAIR_SUMS; e++) begin
      void'($fscanf(file, " %h", value));
      pair_sums[e*MRM_POLSUM_W+:MRM_POLSUM_W] = value[MRM_POLSUM_W-1:0];
    end
    for (int l = 0; l < lag_count; l++) begin
      void'($fscanf(file, " %s %h %h %d", tag, value, slope_value, flag));
      lag_tail[l]  = value[MRM_SPAN_TAIL_W-1:0];
      lag_slope[l] = slope_value[MRM_SPAN_SLOPE_RAW_W-1:0];
      lag_end[l]   = flag[0];
      for (int b = 0; b < 2 * depth + 1; b++) begin
        void'($fscanf(file, " %s %d %h %h", tag, beat_in, x_i, x_q));
        beat_inside[l][b] = beat_in[0];
        beat_x_i[l][b] = x_i[MRM_SPAN_AMP_W-1:0];
        beat_x_q[l][b] = x_q[MRM_SPAN_AMP_W-1:0];
      end
      void'($fscanf(file, " %s %h %h %h %d", tag, value, slope_value, centre_value, flag));
      if (tag != "E") $fatal(1, "vector file: expected E, read %s", tag);
      expected[l].alias_value = value[MRM_SPAN_ALIAS_W-1:0];
      expected[l].slope = slope_value[MRM_SPAN_SLOPE_W-1:0];
      expected[l].centre = centre_value[MRM_SPAN_CENTRE_W-1:0];
      expected[l].wide = flag[0];
      expected[l].last = lag_end[l];
    end
    return 1;
  endfunction

  task automatic idle_stream();
    in_valid  = 1'b0;
    in_first  = 1'b0;
    in_last   = 1'b0;
    in_end    = 1'b0;
    in_inside = 1'b0;
    in_x_i    = MRM_SPAN_AMP_W'($urandom);
    in_x_q    = MRM_SPAN_AMP_W'($urandom);
    in_tail   = MRM_SPAN_TAIL_W'({$urandom, $urandom});
    in_slope  = MRM_SPAN_SLOPE_RAW_W'({$urandom, $urandom});
  endtask

  // Wait until every result of the job is out, or fail on the bound
  task automatic drain(input int wanted);
    int waited = 0;
    while (results_seen < wanted && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    check(results_seen == wanted, $sformatf(
          "job %0d: %0d of %0d results within %0d cycles of the last beat",
          jobs_run,
          results_seen,
          wanted,
          DrainLimit
          ));
  endtask

  // Run one job: start, the stream with its stalls, then its results
  task automatic run_job();
    int beats = 0;
    int total = lag_count * (2 * depth + 1);
    bit stopped = 1'b0;
    repeat (gap) @(negedge clk);
    alias_depth = depth[MRM_ALIAS_DEPTH_W-1:0];
    count = job_count[MRM_CHECKED_W-1:0];
    recip = job_recip[MRM_RECIP_W-1:0];
    count_len = job_length[MRM_COUNT_LEN_W-1:0];
    fp_shift = job_shift[3:0];
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    results_seen = 0;
    expect_none = 1'b0;
    first_beat_cycle = -1;
    for (int l = 0; l < lag_count && !stopped; l++) begin
      for (int b = 0; b < 2 * depth + 1 && !stopped; b++) begin
        if (beats == abort_beat) begin
          abort = 1'b1;
          @(negedge clk);
          abort = 1'b0;
          expect_none = 1'b1;
          stopped = 1'b1;
          break;
        end
        if (beats == reset_beat) begin
          rst_n = 1'b0;
          expect_none = 1'b1;
          repeat (2) @(negedge clk);
          rst_n   = 1'b1;
          stopped = 1'b1;
          break;
        end
        while (stall_pct != 0 && $urandom_range(
            0, 99
        ) < stall_pct) begin
          idle_stream();
          @(negedge clk);
        end
        in_valid  = 1'b1;
        in_first  = (b == 0);
        in_last   = (b == 2 * depth);
        in_end    = (b == 2 * depth) && lag_end[l];
        in_inside = beat_inside[l][b];
        in_x_i    = beat_x_i[l][b];
        in_x_q    = beat_x_q[l][b];
        in_tail   = (b == 2 * depth) ? lag_tail[l] : MRM_SPAN_TAIL_W'({$urandom, $urandom});
        in_slope  = (b == 2 * depth) ? lag_slope[l] : MRM_SPAN_SLOPE_RAW_W'({$urandom, $urandom});
        while (!in_ready) @(negedge clk);
        @(posedge clk);
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        @(negedge clk);
        idle_stream();
        beats++;
      end
    end
    if (stopped) begin
      // Nothing may come out once the job is dropped
      repeat (200) @(negedge clk);
      check(beats < total, "job stopped after its last beat");
    end else begin
      drain(lag_count);
      if (measure != 0) begin
        int total_cycles = last_result_cycle - first_beat_cycle;
        int full_rate_tail = total_cycles - (total - 1);
        $display(
            "mrm_chk_alias_tb: D %0d, %0d lags: last result %0d cycles after the first beat, %0d after the last beat taken, %0d after the last beat of a stream at one beat a cycle, %0.1f cycles per lag",
            depth, lag_count, total_cycles, last_result_cycle - last_beat_cycle, full_rate_tail,
            real'(total_cycles) / lag_count);
        check(full_rate_tail <= TailBudget, $sformatf(
              "last result %0d cycles after a full-rate stream ends, budget %0d",
              full_rate_tail,
              TailBudget
              ));
      end
    end
    jobs_run++;
  endtask

  string vectors;
  int file;

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    alias_depth = '0;
    count = '0;
    recip = '0;
    count_len = '0;
    fp_shift = '0;
    corr_sums = '0;
    pair_sums = '0;
    idle_stream();
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "no +vectors= given");
    file = $fopen(vectors, "r");
    if (file == 0) $fatal(1, "cannot open %s", vectors);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Nothing is taken before the first start
    in_valid = 1'b1;
    @(posedge clk);
    check(!in_ready, "beat taken before the first start");
    @(negedge clk);
    idle_stream();

    while (read_job(
        file
    )) begin
      run_job();
      if (jobs_run % 10 == 0)
        $display("mrm_chk_alias_tb: %0d jobs, %0d lags checked", jobs_run, lags_checked);
    end
    $fclose(file);
    $display(
        "mrm_chk_alias_tb: %0d jobs, %0d lags checked (%0d past a width), %0d checks, %0d errors",
        jobs_run, lags_checked, wide_checked, checks, errors);
    if (lags_checked == 0) begin
      errors++;
      $display("ERROR: no lag was checked");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
