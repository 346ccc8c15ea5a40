// Checker unit testbench

module tb_chk;

  parameter int DELAY_EN = 1;

  localparam int MET_LATENCY = 2;
  localparam int MET_BEATS = 128;
  localparam int SPAN_BEATS = 16;
  localparam int MAX_PAIRS = 40000;
  localparam int MAX_EVENTS = 5000;

  logic          clk;
  logic          rst_n;
  logic [1023:0] seq_desc;
  logic          seq_arm;
  logic          seq_end;
  logic          mf_valid;
  logic          mf_sof;
  logic [  19:0] mf_idx;
  logic [  11:0] mf_i0;
  logic [  11:0] mf_q0;
  logic [  11:0] mf_i1;
  logic [  11:0] mf_q1;
  logic          sch_k_valid;
  logic          sch_k_ready;
  logic [  51:0] sch_k_event;
  logic          fp_place_valid;
  logic          fp_place_found;
  logic [  10:0] fp_place_lag;
  logic          fp_done;
  logic          fp_no_path;
  logic [  10:0] fp_lag;
  logic          chk_done;
  logic          chk_overrun;
  logic [   5:0] chk_reason;
  logic [  10:0] chk_base;
  logic [  15:0] chk_n;
  logic [  31:0] chk_e_fp;
  logic [  31:0] chk_early;
  logic [   6:0] chk_agree;
  logic [   6:0] chk_disp;
  logic [  15:0] chk_cnt;
  logic [  25:0] chk_t_i;
  logic [  25:0] chk_t_q;
  logic          sch_jit_valid;
  logic [  30:0] sch_jit_s1;
  logic [  44:0] sch_jit_s2;
  logic [  35:0] fp_thr_full;
  logic          fp_span_valid;
  logic          fp_span_ready;
  logic          fp_span_first;
  logic          fp_span_last;
  logic          fp_span_end;
  logic [  17:0] fp_span_x_i;
  logic [  17:0] fp_span_x_q;
  logic [  41:0] fp_span_tail;
  logic [  37:0] fp_span_slope;
  logic [   2:0] chk_span_reason;
  logic [   4:0] chk_span_beats;
  logic          dma_met_req;
  logic [   7:0] dma_met_idx;
  logic          chk_met_valid;
  logic [  63:0] chk_met_data;

  mrm_chk #(
      .DELAY_EN(DELAY_EN)
  ) dut (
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
      .fp_span_inside (1'b1),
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

  // Job vectors
  int unsigned        head             [                  12];
  logic        [31:0] desc_words       [                  32];
  int                 pairs;
  int                 event_count;
  logic        [11:0] pair_data        [           MAX_PAIRS] [4];
  logic        [51:0] events           [          MAX_EVENTS];
  logic        [31:0] expect_fields    [                  12];
  logic        [63:0] expect_beats     [MET_BEATS+SPAN_BEATS];

  int                 errors;
  int                 checks;
  int                 fields_compared;
  int                 field_mismatches;
  int                 job_fields;
  int                 job_beats;
  int                 job_mismatches;
  int                 cycle;
  int                 fd;

  initial clk = 1'b0;
  always #2 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Count accepted events and span beats
  int events_taken;
  int span_taken;
  always @(posedge clk) begin
    if (sch_k_valid && sch_k_ready) events_taken <= events_taken + 1;
    if (fp_span_valid && fp_span_ready) span_taken <= span_taken + 1;
  end

  // Check metrics answers against their requests
  logic [MET_LATENCY-1:0] req_pipe;
  logic [            7:0] idx_pipe [MET_LATENCY];
  int                     answers;

  always @(posedge clk) begin
    req_pipe    <= {req_pipe[MET_LATENCY-2:0], dma_met_req && rst_n};
    idx_pipe[0] <= dma_met_idx;
    idx_pipe[1] <= idx_pipe[0];
    if (rst_n && (req_pipe[MET_LATENCY-1] !== chk_met_valid)) begin
      $display("TEST FAILED: metrics answer at cycle %0d, valid %b, expected %b", cycle,
               chk_met_valid, req_pipe[MET_LATENCY-1]);
      errors++;
    end
    if (rst_n && req_pipe[MET_LATENCY-1]) begin
      checks++;
      fields_compared++;
      job_beats++;
      answers <= answers + 1;
      if (chk_met_data !== expect_beats[idx_pipe[MET_LATENCY-1]]) begin
        $display("TEST FAILED: metrics beat %0d is %h, expected %h", idx_pipe[MET_LATENCY-1],
                 chk_met_data, expect_beats[idx_pipe[MET_LATENCY-1]]);
        errors++;
        field_mismatches++;
        job_mismatches++;
      end
    end
  end

  // Track the window lead at each task
  int max_lead;
  always @(posedge clk) begin
    if (dut.task_issue && int'(dut.written_q - dut.task_start_q) > max_lead)
      max_lead <= int'(dut.written_q - dut.task_start_q);
  end

  // Record done and overrun pulses
  int done_cycle;
  int done_pulses;
  int overrun_pulses;
  int eval_start_cycle;
  always @(posedge clk) begin
    if (chk_done) begin
      done_pulses <= done_pulses + 1;
      done_cycle  <= cycle;
    end
    if (chk_overrun) overrun_pulses <= overrun_pulses + 1;
    if (dut.eval_start) eval_start_cycle <= cycle;
  end

  task automatic read_job();
    int code;
    foreach (head[k]) code = $fscanf(fd, "%h", head[k]);
    foreach (desc_words[k]) code = $fscanf(fd, "%h", desc_words[k]);
    code = $fscanf(fd, "%h %h", pairs, event_count);
    if (pairs > MAX_PAIRS || event_count > MAX_EVENTS) $fatal(1, "vector file too large");
    for (int k = 0; k < pairs; k++) begin
      code = $fscanf(fd, "%h %h %h %h", pair_data[k][0], pair_data[k][1], pair_data[k][2],
                     pair_data[k][3]);
    end
    for (int k = 0; k < event_count; k++) code = $fscanf(fd, "%h", events[k]);
    foreach (expect_fields[k]) code = $fscanf(fd, "%h", expect_fields[k]);
    foreach (expect_beats[k]) code = $fscanf(fd, "%h", expect_beats[k]);
    if (code != 1) $fatal(1, "vector file ended early");
  endtask

  task automatic compare(string name, logic [31:0] got, logic [31:0] want);
    checks++;
    fields_compared++;
    job_fields++;
    if (got !== want) begin
      $display("TEST FAILED: %s is %h, expected %h", name, got, want);
      errors++;
      field_mismatches++;
      job_mismatches++;
    end
  endtask

  task automatic compare_results();
    compare("chk_base", 32'(chk_base), expect_fields[0]);
    compare("chk_n", 32'(chk_n), expect_fields[1]);
    compare("chk_reason", 32'(chk_reason), expect_fields[2]);
    compare("chk_e_fp", chk_e_fp, expect_fields[3]);
    compare("chk_early", chk_early, expect_fields[4]);
    compare("chk_agree", 32'(chk_agree), expect_fields[5]);
    compare("chk_disp", 32'(chk_disp), expect_fields[6]);
    compare("chk_cnt", 32'(chk_cnt), expect_fields[7]);
    compare("chk_t_i", 32'(chk_t_i), expect_fields[8]);
    compare("chk_t_q", 32'(chk_t_q), expect_fields[9]);
    compare("chk_span_reason", 32'(chk_span_reason), expect_fields[10]);
    compare("chk_span_beats", 32'(chk_span_beats), expect_fields[11]);
  endtask

  // Drive one job, cycle by cycle on the falling edge
  task automatic run_job(int job);
    int unsigned abort_at = head[0];
    // Bit 31 delays the end to the first cycle that issues a lag group other than the last,
    // bit 30 to the first cycle of a done, bit 29 to the first alias result, bit 28 to the
    // overrun and bit 27 to the task that overruns
    bit abort_mid_group = abort_at != 32'hFFFF_FFFF && abort_at[31];
    bit abort_at_done = abort_at != 32'hFFFF_FFFF && abort_at[30];
    bit abort_at_alias = abort_at != 32'hFFFF_FFFF && abort_at[29];
    bit abort_at_overrun = abort_at != 32'hFFFF_FFFF && abort_at[28];
    bit abort_at_task = abort_at != 32'hFFFF_FFFF && abort_at[27];
    int unsigned abort_cycle = abort_at & 32'h07FF_FFFF;
    bit expect_overrun = head[1][0];
    bit stream_span = head[1][1];
    int span_lag_beats = int'(head[1][11:8]);
    int span_beats = span_lag_beats * int'(head[1][23:16]);
    int hold = head[2];
    int sof_delay = head[3];
    int place_at = head[4];
    int done_at = head[7];
    int last_sample = head[10];
    bit by_reset = head[11][0];
    bit place_mode = desc_words[0][7];
    int sof_cycle;
    int start;
    int pair;
    int limit;
    int fp_done_cycle;
    bit ended;
    bit offering;
    bit end_first;

    for (int k = 0; k < 32; k++) seq_desc[32*k+:32] = desc_words[k];
    events_taken   = 0;
    span_taken     = 0;
    max_lead       = 0;
    job_fields     = 0;
    job_beats      = 0;
    job_mismatches = 0;
    done_pulses    = 0;
    overrun_pulses = 0;
    @(negedge clk);
    seq_arm       = 1'b1;
    start         = cycle;
    sof_cycle     = start + sof_delay;
    pair          = 0;
    offering      = 1'b0;
    ended         = 1'b0;
    fp_done_cycle = 0;
    limit         = sof_cycle + pairs + 2 * 640 + 3000;

    while (!ended) begin
      @(negedge clk);

      // Samples
      if (cycle >= sof_cycle && pair < pairs) begin
        mf_valid = 1'b1;
        mf_sof   = (pair == 0);
        mf_idx   = 20'(2 * pair);
        mf_i0    = pair_data[pair][0];
        mf_q0    = pair_data[pair][1];
        mf_i1    = pair_data[pair][2];
        mf_q1    = pair_data[pair][3];
        pair++;
      end else begin
        mf_valid = 1'b0;
        mf_sof   = 1'b0;
        mf_i0    = 12'($urandom);
        mf_q0    = 12'($urandom);
        mf_i1    = 12'($urandom);
        mf_q1    = 12'($urandom);
      end

      // Events, held while offered and not taken
      if (sch_k_valid && events_taken < event_count && sch_k_event == events[events_taken]) begin
        offering = 1'b1;
      end else begin
        offering = (events_taken < event_count) && (hold == 0 || cycle - sof_cycle >= hold) &&
            ($urandom_range(0, 7) != 0);
      end
      sch_k_valid    = offering;
      sch_k_event    = offering ? events[events_taken] : 52'($urandom);

      // First-path strobes
      fp_place_valid = DELAY_EN != 0 && place_mode && (cycle == sof_cycle + place_at);
      fp_place_found = head[5][0];
      fp_place_lag   = 11'(head[6]);
      fp_done        = DELAY_EN != 0 && (cycle == sof_cycle + done_at);
      fp_no_path     = head[8][0];
      fp_lag         = 11'(head[9]);
      if (fp_done) fp_done_cycle = cycle + 1;

      // Span beats once the alias engine runs, each held until taken
      fp_span_valid = stream_span && dut.span_path.started && span_taken < span_beats;
      if (stream_span) begin
        fp_span_first = span_taken % span_lag_beats == 0;
        fp_span_last  = span_taken % span_lag_beats == span_lag_beats - 1;
        fp_span_end   = span_taken >= span_beats - span_lag_beats && fp_span_last;
        fp_span_x_i   = 18'(span_taken * 97 % 4001) - 18'd2000;
        fp_span_x_q   = 18'(span_taken * 61 % 3001) - 18'd1500;
        fp_span_tail  = 42'(span_taken * 1013);
        fp_span_slope = 38'(span_taken * 211);
      end

      // End of the job. The done, the overrun and the alias result are sampled before
      // seq_end rises.
      seq_end = 1'b0;
      if (abort_at != 32'hFFFF_FFFF && cycle >= sof_cycle + int'(abort_cycle) &&
          (!abort_mid_group || (dut.task_issue && dut.task_group_q != 2'd3)) &&
          (!abort_at_done || chk_done) && (!abort_at_alias || dut.span_path.result_valid) &&
          (!abort_at_overrun || chk_overrun) && (!abort_at_task || dut.task_overrun)) begin
        if (by_reset) rst_n = 1'b0;
        else seq_end = 1'b1;
        seq_arm = 1'b0;
        ended   = 1'b1;
        $display("job %0d: job ended at cycle %0d after the first pair, evaluation started %b",
                 job, cycle - sof_cycle, dut.eval_started_q);
        if (abort_at_done) $display("job %0d: ended in the cycle in which its done was due", job);
        if (abort_at_alias) $display("job %0d: ended in the cycle of an alias result", job);
        if (abort_at_overrun) $display("job %0d: ended in the cycle of the overrun", job);
        if (abort_at_task) $display("job %0d: ended in the cycle of the overrunning task", job);
      end else if (expect_overrun && overrun_pulses > 0) begin
        seq_end = 1'b1;
        seq_arm = 1'b0;
        ended   = 1'b1;
        $display("job %0d: overrun flagged, ending the job", job);
      end else if (done_pulses > 0) begin
        ended = 1'b1;
      end else if (cycle > limit) begin
        $display("TEST FAILED: job %0d timed out", job);
        errors++;
        seq_end = 1'b1;
        seq_arm = 1'b0;
        ended   = 1'b1;
      end
    end

    sch_k_valid    = 1'b0;
    mf_valid       = 1'b0;
    fp_done        = 1'b0;
    fp_place_valid = 1'b0;
    fp_span_valid  = 1'b0;

    if (abort_at != 32'hFFFF_FFFF) begin
      // Nothing may finish after the job is ended
      @(negedge clk);
      seq_end = 1'b0;
      if (by_reset) begin
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        $display("job %0d: reset released, next job arms in the first cycle", job);
      end else begin
        // Arm the next job while the ended job's samples are still in the delay line
        repeat ($urandom_range(2, 10)) @(negedge clk);
      end
      checks++;
      if (done_pulses != 0 || overrun_pulses != 0) begin
        $display("TEST FAILED: job %0d finished after seq_end", job);
        errors++;
      end
    end else if (expect_overrun) begin
      @(negedge clk);
      seq_end = 1'b0;
      checks++;
      if (overrun_pulses != 1 || done_pulses != 0) begin
        $display("TEST FAILED: job %0d overrun %0d done %0d", job, overrun_pulses, done_pulses);
        errors++;
      end
      repeat (700) @(negedge clk);
    end else begin
      if (errors == 0) begin
        $display(
            "job %0d: done %0d cycles after fp_done, %0d after the last checked sample, evaluation %0d cycles",
            job, DELAY_EN != 0 ? done_cycle - fp_done_cycle : 0,
            done_cycle - (sof_cycle + last_sample / 2), done_cycle - eval_start_cycle);
      end
      compare_results();

      // End the job before or after the metrics read, which must work both ways
      end_first = $urandom_range(0, 1) != 0;
      if (end_first) begin
        seq_end = 1'b1;
        seq_arm = 1'b0;
        @(negedge clk);
        seq_end = 1'b0;
      end

      // Read the metrics block and the span beats with random gaps
      for (int beat = 0; beat < MET_BEATS + int'(expect_fields[11]); beat++) begin
        dma_met_req = 1'b1;
        if (beat >= MET_BEATS) dma_met_idx = 8'(beat);
        else dma_met_idx = 8'($urandom_range(0, 1) != 0 ? beat : MET_BEATS - 1 - beat);
        @(negedge clk);
        dma_met_req = 1'b0;
        dma_met_idx = 8'($urandom);
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      repeat (4) @(negedge clk);

      // Results hold until the next job
      compare_results();
      checks++;
      if (done_pulses != 1) begin
        $display("TEST FAILED: job %0d gave %0d done pulses", job, done_pulses);
        errors++;
      end
      if (!end_first) begin
        seq_end = 1'b1;
        seq_arm = 1'b0;
        @(negedge clk);
        seq_end = 1'b0;
      end
    end
    seq_arm = 1'b0;
    if (!by_reset) repeat ($urandom_range(1, 20)) @(negedge clk);
    $display("job %0d: checked, %0d record field and %0d metrics beat comparisons, %0d mismatches",
             job, job_fields, job_beats, job_mismatches);
    $display("job %0d: largest window lead %0d samples, %0d errors so far", job, max_lead, errors);
  endtask

  initial begin
    string path;
    int jobs;
    int code;
    errors = 0;
    checks = 0;
    fields_compared = 0;
    field_mismatches = 0;
    cycle = 0;
    rst_n = 1'b1;
    seq_desc = '0;
    seq_arm = 1'b0;
    seq_end = 1'b0;
    mf_valid = 1'b0;
    mf_sof = 1'b0;
    mf_idx = '0;
    sch_k_valid = 1'b0;
    sch_k_event = '0;
    fp_place_valid = 1'b0;
    fp_place_found = 1'b0;
    fp_place_lag = '0;
    fp_done = 1'b0;
    fp_no_path = 1'b0;
    fp_lag = '0;
    dma_met_req = 1'b0;
    dma_met_idx = '0;
    sch_jit_valid = 1'b0;
    sch_jit_s1 = '0;
    sch_jit_s2 = '0;
    fp_thr_full = '0;
    fp_span_valid = 1'b0;
    fp_span_first = 1'b0;
    fp_span_last = 1'b0;
    fp_span_end = 1'b0;
    fp_span_x_i = '0;
    fp_span_x_q = '0;
    fp_span_tail = '0;
    fp_span_slope = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%h", jobs);
    $display("running %0d jobs from %s", jobs, path);
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    for (int job = 0; job < jobs; job++) begin
      read_job();
      run_job(job);
    end
    $display("%0d fields compared with the model, %0d mismatches", fields_compared,
             field_mismatches);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0 && fields_compared > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
