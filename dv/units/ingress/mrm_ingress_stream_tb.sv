// Stream ingress unit testbench

`timescale 1ns / 1ps

module mrm_ingress_stream_tb #(
    parameter int Seed = 4242
);

  `include "mrm_defs.vh"

  localparam longint TsMod = longint'(1) << MRM_TS_W;
  localparam longint TsMask = TsMod - 1;
  localparam longint TsHalf = longint'(1) << (MRM_TS_W - 1);
  localparam int BeatSamples = 4;
  localparam int Watchdog = 200000;

  logic                      clk;
  logic                      rst_n;
  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic [MRM_AXI_DATA_W-1:0] s_axis_tdata;
  logic                      s_axis_tuser;
  logic                      s_axis_tlast;
  logic [    MRM_DESC_W-1:0] seq_desc;
  logic                      seq_arm;
  logic                      seq_end;
  logic                      sch_span_valid;
  logic [     MRM_IDX_W-1:0] sch_span_end;
  logic                      ing_edge;
  logic                      ing_bind;
  logic [      MRM_TS_W-1:0] ing_frame_ts;
  logic                      ing_gap;
  logic                      ing_span_done;
  logic [              15:0] ing_sat_count;
  logic [               1:0] ing_sat_inc;
  logic                      ing_valid;
  logic                      ing_sof;
  logic [     MRM_IDX_W-1:0] ing_idx;
  logic [     MRM_ING_W-1:0] ing_i0;
  logic [     MRM_ING_W-1:0] ing_q0;
  logic [     MRM_ING_W-1:0] ing_i1;
  logic [     MRM_ING_W-1:0] ing_q1;

  mrm_ingress #(
      .STREAM(1)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_valid      (1'b0),
      .adc_frame_start(1'b0),
      .adc_i0         ('0),
      .adc_q0         ('0),
      .adc_i1         ('0),
      .adc_q1         ('0),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .seq_desc       (seq_desc),
      .seq_arm        (seq_arm),
      .seq_end        (seq_end),
      .sch_span_valid (sch_span_valid),
      .sch_span_end   (sch_span_end),
      .ing_edge       (ing_edge),
      .ing_bind       (ing_bind),
      .ing_frame_ts   (ing_frame_ts),
      .ing_gap        (ing_gap),
      .ing_span_done  (ing_span_done),
      .ing_sat_count  (ing_sat_count),
      .ing_sat_inc    (ing_sat_inc),
      .ing_valid      (ing_valid),
      .ing_sof        (ing_sof),
      .ing_idx        (ing_idx),
      .ing_i0         (ing_i0),
      .ing_q0         (ing_q0),
      .ing_i1         (ing_i1),
      .ing_q1         (ing_q1)
  );

  // One beat of the host stream
  typedef struct {
    bit     tag;
    bit     last;
    longint value;
    int     sample[BeatSamples];
    int     idle;
  } beat_t;

  // One expected sample of the span
  typedef struct {
    int idx;
    int i;
    int q;
  } sample_t;

  beat_t   beats           [$];
  sample_t expect_samples  [$];
  int      got_idx         [$];
  int      got_i           [$];
  int      got_q           [$];

  int      errors;
  int      checks;
  int      cycle;
  int      binds_seen;
  int      gaps_seen;
  int      edges_seen;
  int      sat_at_gap;
  int      sat_inc_total;
  int      sat_at_end;
  longint  frame_ts_seen;
  int      stalls_in_span;
  int      beats_taken;
  bit      in_span;
  bit      took_last_cycle;
  bit      span_done_seen;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    if (errors <= 40) $display("%0t cycle %0d ERROR %s", $time, cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  function automatic int to_signed(input int value, input int width);
    int v;
    v = value & ((1 << width) - 1);
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  function automatic bit is_saturated(input int i, input int q);
    return i == -128 || i == 127 || q == -128 || q == 127;
  endfunction

  function automatic int random_component();
    int r;
    r = $urandom_range(0, 99);
    if (r < 3) return -128;
    if (r < 6) return 127;
    return $urandom_range(0, 255) - 128;
  endfunction

  // Observe the outputs
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (ing_bind) begin
        binds_seen++;
        frame_ts_seen = longint'(ing_frame_ts);
      end
      if (ing_gap) begin
        gaps_seen++;
        sat_at_gap = int'(ing_sat_count);
      end
      if (ing_edge) edges_seen++;

      // CNT_SAT takes every ing_sat_inc, and the sequencer copies SAT_CNT in
      // the seq_end cycle
      if (ing_bind) sat_inc_total = int'(ing_sat_inc);
      else sat_inc_total += int'(ing_sat_inc);
      if (seq_end) sat_at_end = int'(ing_sat_count);
      if (ing_span_done) span_done_seen = 1'b1;
      if (ing_valid) begin
        got_idx.push_back(int'(ing_idx));
        got_i.push_back(to_signed(int'(ing_i0), MRM_ING_W));
        got_q.push_back(to_signed(int'(ing_q0), MRM_ING_W));
        got_idx.push_back(int'(ing_idx) + 1);
        got_i.push_back(to_signed(int'(ing_i1), MRM_ING_W));
        got_q.push_back(to_signed(int'(ing_q1), MRM_ING_W));
      end

      // A beat offered inside the span waits only in the cycle after a handshake
      if (in_span && s_axis_tvalid && !s_axis_tready && !took_last_cycle) stalls_in_span++;
      took_last_cycle = s_axis_tvalid && s_axis_tready;
      if (s_axis_tvalid && s_axis_tready) beats_taken++;
    end else begin
      took_last_cycle = 1'b0;
    end
  end

  // Build beats
  function automatic beat_t tag_beat(input longint value, input int idle = 0);
    beat_t b;
    b.tag = 1'b1;
    b.last = 1'b0;
    b.value = value & TsMask;
    b.idle = idle;
    for (int s = 0; s < BeatSamples; s++) b.sample[s] = 0;
    return b;
  endfunction

  function automatic beat_t data_beat(input bit last, input int idle = 0);
    beat_t b;
    b.tag = 1'b0;
    b.last = last;
    b.value = 0;
    b.idle = idle;
    for (int s = 0; s < BeatSamples; s++) begin
      b.sample[s] = (random_component() & 8'hFF) | ((random_component() & 8'hFF) << 8);
    end
    return b;
  endfunction

  // Append a capture: a tag, then count data beats, the last with TLAST
  task automatic add_capture(input longint first_ts, input int count, input int max_idle,
                             input bit with_last = 1'b1);
    beats.push_back(tag_beat(first_ts, max_idle > 0 ? $urandom_range(0, max_idle) : 0));
    for (int n = 0; n < count; n++) begin
      beats.push_back(data_beat(with_last && (n == count - 1),
                                max_idle > 0 ? $urandom_range(0, max_idle) : 0));
    end
  endtask

  // Expected outcome of one job over the beats it is offered
  typedef struct {
    bit bound_job;
    bit gap;
    int sat;
    int used;
  } outcome_t;

  function automatic outcome_t reference(input longint earliest, input int span_end,
                                         input int first_beat);
    outcome_t o;
    bit open;
    bit bound;
    bit drain;
    longint ts;
    int idx;
    o.bound_job = 0;
    o.gap = 0;
    o.sat = 0;
    o.used = beats.size();
    open = 0;
    bound = 0;
    drain = 0;
    ts = 0;
    idx = 0;
    expect_samples.delete();
    for (int n = first_beat; n < beats.size(); n++) begin
      beat_t b;
      b = beats[n];
      if (drain) begin
        if (!b.tag && b.last) begin
          o.used = n + 1;
          return o;
        end
        continue;
      end
      if (b.tag) begin
        if (bound && b.value != ts) begin
          o.gap = 1;
          drain = 1;
          continue;
        end
        open = 1;
        ts = b.value;
        continue;
      end
      if (!open) continue;
      if (!bound) begin
        longint d;
        d = (ts - earliest) & TsMask;
        if (d == 0 || d >= TsMod - 3) begin
          int skip;
          skip = int'((earliest - ts) & 3);
          bound = 1;
          o.bound_job = 1;
          for (int s = skip; s < BeatSamples; s++) begin
            sample_t x;
            x.idx = idx;
            x.i = to_signed(b.sample[s] & 8'hFF, 8);
            x.q = to_signed((b.sample[s] >> 8) & 8'hFF, 8);
            expect_samples.push_back(x);
            if (is_saturated(x.i, x.q)) o.sat++;
            idx++;
          end
          if (b.last) begin
            o.gap = 1;
            o.used = n + 1;
            return o;
          end
        end else if (d < TsHalf) begin
          o.gap = 1;
          if (b.last) begin
            o.used = n + 1;
            return o;
          end
          drain = 1;
        end
      end else begin
        for (int s = 0; s < BeatSamples; s++) begin
          sample_t x;
          x.idx = idx;
          x.i = to_signed(b.sample[s] & 8'hFF, 8);
          x.q = to_signed((b.sample[s] >> 8) & 8'hFF, 8);
          if (idx <= span_end) begin
            expect_samples.push_back(x);
            if (is_saturated(x.i, x.q)) o.sat++;
          end
          idx++;
        end
        if (idx - 1 >= span_end) begin
          if (b.last) begin
            o.used = n + 1;
            return o;
          end
          drain = 1;
        end else if (b.last) begin
          o.gap = 1;
          o.used = n + 1;
          return o;
        end
      end
      ts = (ts + BeatSamples) & TsMask;
      if (b.last) open = 0;
    end
    return o;
  endfunction

  // Drive beats in order, honouring each beat's idle cycles
  int next_beat;
  int drive_until;

  task automatic drive();
    while (next_beat < drive_until) begin
      beat_t b;
      b = beats[next_beat];
      for (int w = 0; w < b.idle; w++) begin
        @(negedge clk);
        s_axis_tvalid = 1'b0;
      end
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tuser  = b.tag;
      s_axis_tlast  = b.last;
      if (b.tag) begin
        s_axis_tdata = 64'(b.value);
      end else begin
        for (int s = 0; s < BeatSamples; s++) s_axis_tdata[16*s+:16] = 16'(b.sample[s]);
      end
      @(posedge clk);
      while (!s_axis_tready) @(posedge clk);
      next_beat++;
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
  endtask

  task automatic reset_dut(input int cycles);
    rst_n          = 1'b0;
    s_axis_tvalid  = 1'b0;
    s_axis_tuser   = 1'b0;
    s_axis_tlast   = 1'b0;
    s_axis_tdata   = '0;
    seq_arm        = 1'b0;
    seq_end        = 1'b0;
    sch_span_valid = 1'b0;
    sch_span_end   = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_job(input longint earliest, input bit dc_en, input int dc_log2);
    seq_desc = '0;
    seq_desc[MRM_D_EARLIEST_LSB+:MRM_TS_W] = MRM_TS_W'(earliest);
    seq_desc[MRM_D_EARLY_EN_LSB] = 1'b1;
    seq_desc[MRM_D_DC_EN_LSB] = dc_en;
    seq_desc[MRM_D_DC_LOG2_LSB+:MRM_D_DC_LOG2_W] = 4'(dc_log2);
  endtask

  // End the job as the sequencer does: arm low with a one-cycle end pulse
  task automatic end_job();
    @(negedge clk);
    seq_arm = 1'b0;
    seq_end = 1'b1;
    sch_span_valid = 1'b0;
    @(negedge clk);
    seq_end = 1'b0;
  endtask

  // Run one job over beats[first .. ) and compare with the reference
  task automatic run_job(input string name, input longint earliest, input int span_end,
                         input bit dc_en, input int dc_log2, input bit full_rate,
                         input int first_beat);
    outcome_t o;
    int waited;
    int limit;
    int pairs_expected;
    $display("job %s: EARLIEST 0x%012h, span end %0d, beats %0d to %0d", name, earliest,
             span_end, first_beat, beats.size() - 1);
    o = reference(earliest, span_end, first_beat);
    binds_seen = 0;
    gaps_seen = 0;
    span_done_seen = 0;
    stalls_in_span = 0;
    got_idx.delete();
    got_i.delete();
    got_q.delete();

    set_job(earliest, dc_en, dc_log2);
    @(negedge clk);
    seq_arm = 1'b1;
    sch_span_valid = 1'b1;
    sch_span_end = MRM_IDX_W'(span_end);

    // Span watch: from the bind until the span or job ends
    fork
      begin
        wait (ing_bind);
        in_span = 1'b1;
        wait (span_done_seen || gaps_seen > 0 || !seq_arm);
        in_span = 1'b0;
      end
    join_none

    next_beat = first_beat;
    drive_until = o.used;
    fork
      drive();
    join_none

    // Wait for the outcome, at most four cycles a beat plus some slack
    limit = 4 * (o.used - first_beat) + 2000;
    waited = 0;
    while (waited < limit) begin
      @(posedge clk);
      waited++;
      if (gaps_seen > 0 && next_beat >= drive_until) break;
      if (span_done_seen && next_beat >= drive_until) break;
      if (!o.bound_job && !o.gap && next_beat >= drive_until) break;
    end
    if (waited >= limit) begin
      fail($sformatf("%s: cycle watchdog, no outcome after %0d cycles (%0d of %0d beats taken)",
                     name, waited, next_beat - first_beat, drive_until - first_beat));
      $display("TEST FAILED");
      $finish;
    end
    repeat (6) @(posedge clk);
    end_job();
    disable fork;
    in_span = 1'b0;
    repeat (4) @(negedge clk);

    // Compare
    check(binds_seen == int'(o.bound_job), $sformatf("%s: %0d binds, expected %0d", name,
                                                binds_seen, o.bound_job));
    check(gaps_seen == int'(o.gap), $sformatf("%s: %0d gaps, expected %0d", name, gaps_seen,
                                              o.gap));
    check(edges_seen == 0, $sformatf("%s: frame-start edges in the stream build", name));
    if (o.bound_job) begin
      check(frame_ts_seen == earliest, $sformatf("%s: FRAME_TS 0x%012h, expected 0x%012h",
                                                 name, frame_ts_seen, earliest));
    end
    if (o.gap) begin
      check(sat_at_gap == o.sat, $sformatf("%s: SAT_CNT %0d at the gap, expected %0d", name,
                                           sat_at_gap, o.sat));
      // Samples before the gap are a prefix of the span
      check(got_idx.size() <= expect_samples.size() + 1,
            $sformatf("%s: %0d samples after a gap, at most %0d", name, got_idx.size(),
                      expect_samples.size() + 1));
    end else if (o.bound_job) begin
      pairs_expected = (span_end / 2) + 1;
      check(got_idx.size() == 2 * pairs_expected,
            $sformatf("%s: %0d samples, expected %0d", name, got_idx.size(),
                      2 * pairs_expected));
      check(span_done_seen, $sformatf("%s: no span done", name));
      check(int'(ing_sat_count) == (o.sat > 65535 ? 65535 : o.sat),
            $sformatf("%s: SAT_CNT %0d, expected %0d", name, ing_sat_count, o.sat));
    end else begin
      check(got_idx.size() == 0, $sformatf("%s: %0d samples with no binding", name,
                                           got_idx.size()));
    end
    if (full_rate && o.bound_job) begin
      check(stalls_in_span == 0, $sformatf("%s: TREADY low %0d times inside the span", name,
                                           stalls_in_span));
    end
    compare_samples(name, dc_en, dc_log2);
  endtask

  // Compare the sample bus with the spec's DC removal over the expected samples
  task automatic compare_samples(input string name, input bit dc_en, input int dc_log2);
    int dc_i;
    int dc_q;
    int window;
    int mismatches;
    int limit;
    dc_i = 0;
    dc_q = 0;
    window = 1 << dc_log2;
    if (dc_en) begin
      int sum_i;
      int sum_q;
      sum_i = 0;
      sum_q = 0;
      for (int n = 0; n < window && n < expect_samples.size(); n++) begin
        sum_i += expect_samples[n].i;
        sum_q += expect_samples[n].q;
      end
      dc_i = (sum_i + (window >> 1)) >>> dc_log2;
      dc_q = (sum_q + (window >> 1)) >>> dc_log2;
    end
    mismatches = 0;
    limit = got_idx.size();
    for (int n = 0; n < limit; n++) begin
      int want_i;
      int want_q;
      check(got_idx[n] == n, $sformatf("%s: sample %0d has index %0d", name, n, got_idx[n]));
      if (n >= expect_samples.size()) continue;
      want_i = expect_samples[n].i;
      want_q = expect_samples[n].q;
      if (dc_en) begin
        want_i = (n < window) ? 0 : want_i - dc_i;
        want_q = (n < window) ? 0 : want_q - dc_q;
      end
      if (got_i[n] != want_i || got_q[n] != want_q) begin
        mismatches++;
        if (mismatches <= 5) begin
          fail($sformatf("%s: sample %0d is (%0d, %0d), expected (%0d, %0d)", name, n, got_i[n],
                         got_q[n], want_i, want_q));
        end
      end
      checks++;
    end
    if (mismatches > 0) fail($sformatf("%s: %0d sample mismatches", name, mismatches));
  endtask

  // End a bound job of clipped samples at a given cycle after its binding,
  // either with seq_arm falling in the seq_end cycle (a bound job) or one
  // cycle before it (an end request that met the binding). SAT_CNT and
  // CNT_SAT must count the same samples.
  task automatic sat_at_job_end(input int offset, input bit disarm_first);
    string name;
    longint e;
    int waited;
    name = $sformatf("sat_end_%0d%s", offset, disarm_first ? "_disarm" : "");
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_A000 + longint'(offset);
    add_capture(e - 2, 80, 0);
    for (int n = 1; n < beats.size(); n++) begin
      for (int k = 0; k < BeatSamples; k++) beats[n].sample[k] = (k % 2 == 0) ? 16'h7F80 : 16'h807F;
    end
    set_job(e, 0, 4);
    @(negedge clk);
    seq_arm = 1'b1;
    sch_span_valid = 1'b1;
    sch_span_end = 20'd4000;
    binds_seen = 0;
    sat_inc_total = 0;
    sat_at_end = -1;
    next_beat = 0;
    drive_until = beats.size();
    fork
      drive();
    join_none
    waited = 0;
    while (binds_seen == 0 && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    repeat (offset) @(posedge clk);
    if (disarm_first) begin
      @(negedge clk);
      seq_arm = 1'b0;
    end
    end_job();
    repeat (12) @(posedge clk);
    disable fork;
    check(binds_seen == 1, $sformatf("%s: %0d binds, expected 1", name, binds_seen));
    check(sat_at_end > 0, $sformatf("%s: no saturated sample counted before the end", name));
    check(sat_at_end == sat_inc_total,
          $sformatf("%s: SAT_CNT %0d copied at seq_end, CNT_SAT rose by %0d", name, sat_at_end,
                    sat_inc_total));
  endtask

  // Scenarios
  initial begin
    longint e;
    int first;
    void'($urandom(Seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    edges_seen = 0;
    seq_desc = '0;
    in_span = 1'b0;

    // Binding at each of the four positions of a beat, full rate
    for (int position = 0; position < 4; position++) begin
      reset_dut(4);
      beats.delete();
      e = 64'h0000_1234_5678 + position;
      add_capture(64'h0000_1234_5678 - 40, 120, 0);
      run_job($sformatf("bind_pos%0d", position), e, 301 + 2 * position, 0, 4, 1, 0);
    end

    // A capture that ends before EARLIEST, then the one that holds it
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_9000;
    add_capture(e - 2000, 30, 2);
    add_capture(e - 13, 200, 1);
    run_job("ends_before", e, 400, 0, 4, 0, 0);

    // SAMPLE_GAP: first sample after EARLIEST
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_5000;
    add_capture(e + 4, 40, 0);
    run_job("gap_start_after", e, 300, 0, 4, 1, 0);

    // SAMPLE_GAP: a tag jump inside the span, with the rest of the capture dropped
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_7000;
    add_capture(e - 6, 30, 0, 1'b0);
    beats.push_back(tag_beat(e - 6 + 30 * 4 + 8));
    for (int n = 0; n < 10; n++) beats.push_back(data_beat(n == 9));
    run_job("gap_tag_jump", e, 600, 0, 4, 1, 0);

    // SAMPLE_GAP: TLAST before the end of the span
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_7100;
    add_capture(e - 1, 50, 0);
    run_job("gap_early_last", e, 600, 0, 4, 1, 0);

    // Tag repeats inside the span change nothing
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0002_0003;
    beats.push_back(tag_beat(e - 3));
    for (int n = 0; n < 90; n++) begin
      beats.push_back(data_beat(n == 89));
      if (n % 17 == 5) beats.push_back(tag_beat(e - 3 + 4 * (n + 1)));
    end
    run_job("tag_repeat", e, 300, 0, 4, 0, 0);

    // A capture across the wrap of the 48-bit timestamp
    reset_dut(3);
    beats.delete();
    e = TsMod - 2;
    add_capture(TsMod - 30, 100, 0);
    run_job("wrap", e, 250, 0, 4, 1, 0);

    // EARLIEST just past the wrap, with an earlier capture before the wrap
    reset_dut(3);
    beats.delete();
    e = 1;
    add_capture(TsMod - 400, 20, 0);
    add_capture(TsMod - 9, 100, 0);
    run_job("wrap_after", e, 250, 0, 4, 1, 0);

    // TVALID gaps and DC removal
    reset_dut(3);
    beats.delete();
    e = 64'h0000_00AB_CDE2;
    add_capture(e - 50, 300, 3);
    run_job("tvalid_gaps_dc", e, 1001, 1, 6, 0, 0);

    // The span ends inside a capture: the rest is dropped, then a second job binds
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_3000;
    add_capture(e - 8, 120, 0);
    first = beats.size();
    add_capture(e + 4000 - 5, 120, 0);
    run_job("drain_first", e, 301, 0, 4, 1, 0);
    run_job("drain_second", e + 4000, 301, 0, 4, 1, first);

    // Full-rate streaming over a long span
    reset_dut(3);
    beats.delete();
    e = 64'h0000_4000_0001;
    add_capture(e - 3, 16384 * 8 / 4 + 300, 0);
    run_job("full_rate_long", e, 16384 * 8 + 1000, 0, 4, 1, 0);

    // Reset in mid-capture, then a beat and an arm in the first cycle after reset
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_8000;
    add_capture(e - 4, 200, 0);
    set_job(e, 0, 4);
    @(negedge clk);
    seq_arm = 1'b1;
    sch_span_valid = 1'b1;
    sch_span_end = 20'd600;
    next_beat = 0;
    drive_until = 100;
    binds_seen = 0;
    fork
      drive();
    join_none
    for (int w = 0; w < 2000 && next_beat < 60; w++) @(posedge clk);
    disable fork;
    check(next_beat >= 60, "reset: the stream stalled before the reset");
    check(binds_seen == 1, "reset: the job did not bind before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    seq_arm = 1'b0;
    sch_span_valid = 1'b0;
    repeat (3) @(negedge clk);

    // Offer a data beat with no capture open in the first cycle after reset
    beats.delete();
    e = 64'h0000_0000_8800;
    beats.push_back(data_beat(1'b0));
    beats.push_back(data_beat(1'b1));
    add_capture(e - 2, 150, 0);
    rst_n = 1'b1;
    s_axis_tvalid = 1'b1;
    s_axis_tuser = 1'b0;
    s_axis_tlast = 1'b0;
    for (int s = 0; s < 4; s++) s_axis_tdata[16*s+:16] = 16'(beats[0].sample[s]);
    @(posedge clk);
    #0.1;
    check(!s_axis_tready, "reset: ready with no job in the first cycle after reset");
    run_job("after_reset", e, 401, 0, 4, 1, 0);

    // SAMPLE_GAP: TLAST on the beat that binds
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_6002;
    add_capture(e - 14, 4, 0);
    run_job("gap_last_at_bind", e, 300, 0, 4, 1, 0);

    // A job ended in mid-capture: the rest of the capture is taken and dropped
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0000_9100;
    add_capture(e - 4, 100, 0);
    first = beats.size();
    add_capture(e + 2000 - 3, 150, 0);
    set_job(e, 0, 4);
    @(negedge clk);
    seq_arm = 1'b1;
    sch_span_valid = 1'b1;
    sch_span_end = 20'd2000;
    binds_seen = 0;
    next_beat = 0;
    drive_until = first;
    fork
      drive();
    join_none
    for (int w = 0; w < 2000 && next_beat < 40; w++) @(posedge clk);
    check(binds_seen == 1, "abort: the job did not bind");
    end_job();
    got_idx.delete();
    for (int w = 0; w < 2000 && next_beat < first; w++) @(posedge clk);
    check(next_beat == first, $sformatf("abort: %0d of %0d beats of the capture taken",
                                        next_beat, first));
    repeat (4) @(negedge clk);
    check(!s_axis_tready, "abort: ready after the dropped capture with no job armed");
    check(got_idx.size() <= 8, $sformatf("abort: %0d samples after the job end",
                                         got_idx.size()));
    disable fork;
    run_job("after_abort", e + 2000, 301, 0, 4, 1, first);

    // SAT_CNT saturates at 65,535 over a long span of clipped samples
    reset_dut(3);
    beats.delete();
    e = 64'h0000_0001_0000;
    beats.push_back(tag_beat(e));
    for (int n = 0; n < 17000; n++) begin
      beat_t b;
      b = data_beat(n == 16999);
      for (int k = 0; k < BeatSamples; k++) b.sample[k] = (n % 3 == 0) ? 16'h7F80 : 16'h807F;
      beats.push_back(b);
    end
    run_job("sat_limit", e, 67999, 0, 4, 1, 0);

    // A job end at every phase of the two-cycle beat cadence
    for (int offset = 0; offset < 8; offset++) begin
      sat_at_job_end(offset, 1'b0);
      sat_at_job_end(offset, 1'b1);
    end

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("ERROR cycle watchdog: the testbench did not finish in %0d cycles", Watchdog);
    $display("TEST FAILED");
    $finish;
  end

endmodule
