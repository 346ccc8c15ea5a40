// Scheduler unit testbench

`timescale 1ns / 1ps

module mrm_sched_tb;

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam int BlockBits = 128;
  localparam int BufferDepth = 256;
  localparam int JobTimeout = 200000;

  typedef struct {
    string name;
    int    spacing;
    int    nseg;
    bit    place;
    int    window;
    int    sts_offset;
    int    seg_len[4];
    int    gap[3];
    int    drift;
    int    blk_pct;
    int    c_ready_pct;
    int    k_ready_pct;
    int    k_hold;
    int    abort_after;
    bit    abort_by_reset;
    bit    next_at_once;
    bit    check_scrub;
    bit    check_rate;
    int    chk_lag;
    bit    model_sums;
    longint model_s1;
    longint model_s2;
  } job_t;

  logic                  clk;
  logic                  rst_n;
  logic [MRM_DESC_W-1:0] seq_desc;
  logic                  seq_arm;
  logic                  seq_end;
  logic                  sts_blk_valid;
  logic                  sts_blk_ready;
  logic [ BlockBits-1:0] sts_blk_data;
  logic                  sch_c_valid;
  logic                  sch_c_ready;
  logic [  MRM_EV_W-1:0] sch_c_event;
  logic                  sch_k_valid;
  logic                  sch_k_ready;
  logic [  MRM_EV_W-1:0] sch_k_event;
  logic                  sch_span_valid;
  logic [ MRM_IDX_W-1:0] sch_span_end;
  logic                  sch_resid_valid;
  logic [          15:0] sch_resid_q10;
  logic [          15:0] sch_n_checked;
  logic                  sch_jit_valid;
  logic [MRM_JIT_S1_W-1:0] sch_jit_s1;
  logic [MRM_JIT_S2_W-1:0] sch_jit_s2;

  mrm_sched dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_desc       (seq_desc),
      .seq_arm        (seq_arm),
      .seq_end        (seq_end),
      .sts_blk_valid  (sts_blk_valid),
      .sts_blk_ready  (sts_blk_ready),
      .sts_blk_data   (sts_blk_data),
      .sch_c_valid    (sch_c_valid),
      .sch_c_ready    (sch_c_ready),
      .sch_c_event    (sch_c_event),
      .sch_k_valid    (sch_k_valid),
      .sch_k_ready    (sch_k_ready),
      .sch_k_event    (sch_k_event),
      .sch_span_valid (sch_span_valid),
      .sch_span_end   (sch_span_end),
      .sch_resid_valid(sch_resid_valid),
      .sch_resid_q10  (sch_resid_q10),
      .sch_n_checked  (sch_n_checked),
      .sch_jit_valid  (sch_jit_valid),
      .sch_jit_s1     (sch_jit_s1),
      .sch_jit_s2     (sch_jit_s2)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // A second event buffer on its own, fed by a producer that issues from the
  // first cycle after a flush and in back-to-back cycles, which the scheduler
  // never does. Its jobs catch up with the scrub.
  localparam int EbJobs = 60;

  logic                eb_flush;
  logic                eb_req;
  logic                eb_room;
  logic                eb_issue;
  logic [         8:0] eb_issue_ptr;
  logic                eb_valid_s1;
  logic                eb_valid_s2;
  logic [MRM_EV_W-1:0] eb_data_s1;
  logic [MRM_EV_W-1:0] eb_data_s2;
  logic                eb_c_valid;
  logic                eb_c_ready;
  logic [MRM_EV_W-1:0] eb_c_event;
  logic                eb_k_valid;
  logic                eb_k_ready;
  logic [MRM_EV_W-1:0] eb_k_event;
  logic [MRM_EV_W-1:0] eb_written   [$];
  int                  eb_c_idx;
  int                  eb_k_idx;
  int                  eb_caught;

  assign eb_issue = eb_req && eb_room && !eb_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eb_issue_ptr <= '0;
      eb_valid_s1  <= 1'b0;
      eb_valid_s2  <= 1'b0;
    end else begin
      if (eb_flush) eb_issue_ptr <= '0;
      else if (eb_issue) eb_issue_ptr <= eb_issue_ptr + 1'b1;
      eb_valid_s1 <= eb_issue;
      eb_valid_s2 <= eb_valid_s1 && !eb_flush;
    end
  end

  // Spread a cycle count over all event bits, leaving the random stream of
  // the scheduler jobs as it was
  always @(posedge clk) begin
    eb_data_s1 <= MRM_EV_W'(64'(cycle + 1) * 64'h9e37_79b9_7f4a_7c15);
    eb_data_s2 <= eb_data_s1;
  end

  mrm_sched_evbuf evbuf_alone (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (eb_flush),
      .issue_ptr(eb_issue_ptr),
      .room     (eb_room),
      .wr_en    (eb_valid_s2),
      .wr_data  (eb_data_s2),
      .c_valid  (eb_c_valid),
      .c_ready  (eb_c_ready),
      .c_event  (eb_c_event),
      .k_valid  (eb_k_valid),
      .k_ready  (eb_k_ready),
      .k_event  (eb_k_event)
  );

  // Score the second buffer against the written events of its job
  always @(posedge clk) begin
    if (eb_flush) begin
      eb_written = {};
      eb_c_idx   = 0;
      eb_k_idx   = 0;
    end else begin
      if (eb_c_valid && eb_c_ready) begin
        if (eb_c_idx >= eb_written.size() || eb_c_event !== eb_written[eb_c_idx]) begin
          errors++;
          $display("  evbuf_alone: correlator event %0d is %013h", eb_c_idx, eb_c_event);
        end
        eb_c_idx++;
      end
      if (eb_k_valid && eb_k_ready) begin
        if (eb_k_idx >= eb_written.size() || eb_k_event !== eb_written[eb_k_idx]) begin
          errors++;
          $display("  evbuf_alone: checker event %0d is %013h", eb_k_idx, eb_k_event);
        end
        eb_k_idx++;
      end
      if (eb_valid_s2) eb_written.push_back(eb_data_s2);
      if (eb_valid_s2 && evbuf_alone.scrub_active && evbuf_alone.scrub_ptr_q == evbuf_alone.wr_ptr_q)
        eb_caught++;
    end
  end

  // Run short jobs with random producer and reader rates, each ended by a
  // flush in mid-traffic
  task automatic run_evbuf_alone();
    int length;
    int req_pct;
    int c_pct;
    int k_pct;
    eb_caught = 0;
    for (int job = 0; job < EbJobs; job++) begin
      length  = 20 + $urandom % 700;
      req_pct = 40 + $urandom % 61;
      c_pct   = 30 + $urandom % 71;
      k_pct   = 30 + $urandom % 71;
      for (int step = 0; step < length; step++) begin
        eb_req     <= ($urandom % 100) < req_pct;
        eb_c_ready <= ($urandom % 100) < c_pct;
        eb_k_ready <= ($urandom % 100) < k_pct;
        @(posedge clk);
      end
      eb_req   <= 1'b0;
      eb_flush <= 1'b1;
      @(posedge clk);
      eb_flush <= 1'b0;
    end
    eb_req     <= 1'b0;
    eb_c_ready <= 1'b0;
    eb_k_ready <= 1'b0;
    $display("evbuf_alone: %0d jobs, %0d writes that met the scrub pointer", EbJobs, eb_caught);
    if (eb_caught == 0) begin
      errors++;
      $display("  evbuf_alone: no job caught up with the scrub");
    end
  endtask

  // Read the output register of one macro row of the second buffer
  function automatic logic [MRM_EV_W-1:0] eb_row_output(int row);
    logic [63:0] word;
    if (row == 0) word = evbuf_alone.ram.g_macros.tiles.g_row[0].g_column[0].g_regfile.g_128x64.macro.rdata_out;
    else word = evbuf_alone.ram.g_macros.tiles.g_row[1].g_column[0].g_regfile.g_128x64.macro.rdata_out;
    return word[MRM_EV_W-1:0];
  endfunction

  // Fill the second buffer with a job that both readers take whole, end it,
  // and start a job that writes only the first half. Its readers wait while
  // it writes, then take the read port in every cycle of the second half of
  // the scrub. Once the scrub has written its last entry, neither macro row
  // may hold an event of the ended job at its output.
  task automatic run_evbuf_row_leak();
    logic [MRM_EV_W-1:0] ended[$];
    int issued;
    int leaks;
    int busy;
    int scrub_cycles;

    // Match the read-back rows to the wrapper's macro rows
    if (evbuf_alone.ROW_DEPTH != evbuf_alone.ram.g_macros.tiles.MACRO_DEPTH ||
        dut.evbuf.ROW_DEPTH != dut.evbuf.ram.g_macros.tiles.MACRO_DEPTH) begin
      errors++;
      $display("  evbuf_row_leak: read-back rows of %0d entries, macro rows of %0d",
               evbuf_alone.ROW_DEPTH, evbuf_alone.ram.g_macros.tiles.MACRO_DEPTH);
    end

    // Run the ended job through every entry
    $display("evbuf_row_leak: ended job of %0d events", BufferDepth);
    eb_c_ready <= 1'b1;
    eb_k_ready <= 1'b1;
    issued = 0;
    while (issued < BufferDepth) begin
      eb_req <= 1'b1;
      @(posedge clk);
      if (eb_issue) issued++;
    end
    eb_req <= 1'b0;
    while (eb_c_idx < BufferDepth || eb_k_idx < BufferDepth) @(posedge clk);
    repeat (4) @(posedge clk);
    ended = eb_written;
    $display("evbuf_row_leak: row outputs %013h and %013h before the job end", eb_row_output(0),
             eb_row_output(1));

    // End it, then write the first half with the readers held
    eb_c_ready <= 1'b0;
    eb_k_ready <= 1'b0;
    eb_flush   <= 1'b1;
    eb_req     <= 1'b1;
    @(posedge clk);
    eb_flush <= 1'b0;
    issued = 0;
    while (issued < BufferDepth / 2 - 1) begin
      @(posedge clk);
      if (eb_issue) issued++;
    end
    eb_req <= 1'b0;
    $display("evbuf_row_leak: next job wrote %0d events with its readers held", issued);

    // Release the readers before the scrub reaches the second half
    while (int'(evbuf_alone.scrub_ptr_q) < 110) @(posedge clk);
    eb_c_ready <= 1'b1;
    eb_k_ready <= 1'b1;
    while (int'(evbuf_alone.scrub_ptr_q) < BufferDepth / 2) @(posedge clk);
    busy         = 0;
    scrub_cycles = 0;
    while (!evbuf_alone.scrub_ptr_q[8]) begin
      @(posedge clk);
      scrub_cycles++;
      if (evbuf_alone.grant != 0) busy++;
    end
    $display("evbuf_row_leak: readers took the port in %0d of the last %0d scrub cycles", busy,
             scrub_cycles);
    if (busy != scrub_cycles) begin
      errors++;
      $display("  evbuf_row_leak: the readers left the port free, so the case tests nothing");
    end

    // Check both rows against every event of the ended job
    leaks = 0;
    for (int row = 0; row < 2; row++) begin
      logic [MRM_EV_W-1:0] out;
      out = eb_row_output(row);
      if ($isunknown(out)) begin
        leaks++;
        $display("  evbuf_row_leak: macro row %0d output is unknown (%013h)", row, out);
      end else begin
        for (int idx = 0; idx < ended.size(); idx++) begin
          if (out == ended[idx]) begin
            leaks++;
            $display("  evbuf_row_leak: macro row %0d output holds event %0d of the ended job (%013h, NEG %0d)",
                     row, idx, out, out[MRM_EV_NEG_LSB]);
          end
        end
      end
    end
    if (leaks > 0) errors++;
    else
      $display("evbuf_row_leak: row outputs %013h and %013h hold no event of the ended job",
               eb_row_output(0), eb_row_output(1));

    // Let the readers finish the job
    while (eb_c_idx < issued || eb_k_idx < issued) @(posedge clk);
    eb_c_ready <= 1'b0;
    eb_k_ready <= 1'b0;
  endtask

  // Reference results for the current job
  logic [ MRM_EV_W-1:0] expected      [$];
  logic [BlockBits-1:0] blocks        [$];
  int                   exp_resid;
  int                   exp_span;
  int                   exp_n;
  longint               exp_s1;
  longint               exp_s2;
  int                   sums_checked;
  int                   slips;
  int                   gap_slips;

  // Stimulus and scoreboard state
  int                   errors;
  int                   blk_idx;
  int                   c_idx;
  int                   k_idx;
  int                   c_first_cycle;
  int                   c_last_cycle;
  int                   cycle;
  int                   stall_cycles;
  int                   end_cycle;
  bit                   running;
  job_t                 cur;

  // Sample-timed readers
  localparam int OpenPulses = 128;
  localparam int ChkPipeline = 8;
  int                   writer_start;
  int                   writer;
  int                   retired;
  int                   min_lead;
  int                   lead_pulse;
  int                   steady_lead;
  int                   steady_pulse;

  // Floor division for a positive divisor
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b) != 0 && a < 0) q = q - 1;
    return q;
  endfunction

  function automatic longint round_pos(longint a);
    return (a + (64'sd1 <<< 29)) >>> 30;
  endfunction

  // Position model: returns every t_p and r_p of a job
  function automatic void positions(input job_t j, output longint t[$], output longint r[$]);
    longint acc;
    longint ratio;
    int     samples;
    int     p;
    t = {};
    r = {};
    ratio = (64'sd1 <<< 30) + longint'(j.drift);
    samples = 8 << j.spacing;
    acc = longint'(j.sts_offset) <<< 30;
    p = 0;
    for (int s = 0; s <= j.nseg; s++) begin
      for (int i = 0; i < j.seg_len[s]; i++) begin
        if (p > 0) begin
          acc += longint'(samples) * ratio;
          if (i == 0) acc += 2 * longint'(j.gap[s-1]) * ratio;
        end
        t.push_back(round_pos(acc));
        r.push_back(acc - (round_pos(acc) <<< 30));
        p++;
      end
    end
  endfunction

  // Event model from the specification
  task automatic build_expected(input job_t j);
    longint                t           [$];
    longint                r           [$];
    longint                rsum;
    int                    n;
    int                    q;
    int                    rem;
    int                    p;
    int                    checked_idx;
    int                    samples;
    logic   [MRM_EV_W-1:0] ev;

    positions(j, t, r);
    samples = 8 << j.spacing;
    expected = {};
    n = 0;
    for (int s = 0; s <= j.nseg; s++) if (!j.place || s > 0) n += j.seg_len[s];
    q = n >> 6;
    rem = n % 64;
    rsum = 0;
    exp_s1 = 0;
    exp_s2 = 0;
    slips = 0;
    gap_slips = 0;
    p = 0;
    checked_idx = 0;
    for (int s = 0; s <= j.nseg; s++) begin
      for (int i = 0; i < j.seg_len[s]; i++) begin
        bit chk;
        int blk;
        int blk_start;
        int blk_size;
        chk = !j.place || s > 0;
        if (chk) begin
          if (checked_idx < rem * (q + 1)) begin
            blk = checked_idx / (q + 1);
            blk_start = blk * (q + 1);
            blk_size = q + 1;
          end else begin
            blk = rem + (checked_idx - rem * (q + 1)) / q;
            blk_start = rem * (q + 1) + (blk - rem) * q;
            blk_size = q;
          end
        end else begin
          blk = 0;
          blk_start = 0;
          blk_size = 0;
        end
        if (p > 0) begin
          longint nominal;
          nominal = samples + ((i == 0) ? 2 * j.gap[s-1] : 0);
          if (t[p] - t[p-1] != nominal) begin
            slips++;
            if (i == 0) gap_slips++;
          end
        end
        ev = '0;
        ev[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W] = p[MRM_EV_PULSE_W-1:0];
        ev[MRM_EV_POS_LSB+:MRM_IDX_W] = t[p][MRM_IDX_W-1:0];
        ev[MRM_EV_NEG_LSB] = blocks[p/128][127-(p%128)];
        ev[MRM_EV_SEG_LSB+:2] = s[1:0];
        ev[MRM_EV_BLOCK_LSB+:MRM_EV_BLOCK_W] = blk[MRM_EV_BLOCK_W-1:0];
        ev[MRM_EV_CIR_LSB] = chk;
        ev[MRM_EV_CIR_FIRST_LSB] = (p == 0) || (j.place && s == 1 && i == 0);
        ev[MRM_EV_CHECKED_LSB] = chk;
        ev[MRM_EV_CHK_FIRST_LSB] = chk && checked_idx == 0;
        ev[MRM_EV_BLOCK_LAST_LSB] = chk && (checked_idx == blk_start + blk_size - 1);
        ev[MRM_EV_SEG1_LAST_LSB] = (s == 0) && (i == j.seg_len[0] - 1);
        ev[MRM_EV_LAST_LSB] = (s == j.nseg) && (i == j.seg_len[s] - 1);
        ev[MRM_EV_SEG_FIRST_LSB] = (i == 0);
        expected.push_back(ev);
        if (chk) begin
          longint value;
          value = r[p] >>> 14;
          exp_s1 += value;
          exp_s2 += value * value;
          rsum += r[p];
          checked_idx++;
        end
        p++;
      end
    end
    exp_n = n;
    exp_resid =
        int'(floor_div(rsum + longint'(n) * (64'sd1 <<< 19), longint'(n) * (64'sd1 <<< 20)));
    exp_span = int'(t[p-1]) + j.window;
  endtask

  function automatic int total_pulses(job_t j);
    int n;
    n = 0;
    for (int s = 0; s <= j.nseg; s++) n += j.seg_len[s];
    return n;
  endfunction

  function automatic logic [MRM_DESC_W-1:0] make_desc(job_t j);
    logic [MRM_DESC_W-1:0] d;
    d = '0;
    d[MRM_D_SPACING_LSB+:MRM_D_SPACING_W] = j.spacing[1:0];
    d[MRM_D_NSEG_LSB+:MRM_D_NSEG_W] = j.nseg[1:0];
    d[MRM_D_PLACE_LSB] = j.place;
    d[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W] = j.window[MRM_D_WINDOW_W-1:0];
    d[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W] = j.sts_offset[15:0];
    d[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W] = j.seg_len[0][12:0];
    d[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W] = j.seg_len[1][12:0];
    d[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W] = j.seg_len[2][12:0];
    d[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W] = j.seg_len[3][12:0];
    d[MRM_D_GAP0_LSB+:MRM_D_GAP_W] = j.gap[0][15:0];
    d[MRM_D_GAP1_LSB+:MRM_D_GAP_W] = j.gap[1][15:0];
    d[MRM_D_GAP2_LSB+:MRM_D_GAP_W] = j.gap[2][15:0];
    d[MRM_D_DRIFT_LSB+:MRM_D_DRIFT_W] = j.drift;
    // Unused fields carry noise so that decoding mistakes show
    d[MRM_D_SLOT_LSB+:MRM_D_SLOT_W] = $urandom;
    d[MRM_D_TAG_LSB+:MRM_D_TAG_W] = $urandom;
    d[MRM_D_NCO_INC_LSB+:32] = $urandom;
    d[MRM_D_SEED_LSB+:32] = $urandom;
    return d;
  endfunction

  function automatic job_t default_job(string name);
    job_t j;
    j.name = name;
    j.spacing = 1;
    j.nseg = 0;
    j.place = 0;
    j.window = 1024;
    j.sts_offset = 40;
    j.seg_len = '{300, 64, 64, 64};
    j.gap = '{0, 0, 0};
    j.drift = 0;
    j.blk_pct = 100;
    j.c_ready_pct = 100;
    j.k_ready_pct = 100;
    j.k_hold = 0;
    j.abort_after = -1;
    j.abort_by_reset = 0;
    j.next_at_once = 0;
    j.check_scrub = 0;
    j.check_rate = 0;
    j.chk_lag = 0;
    j.model_sums = 0;
    j.model_s1 = 0;
    j.model_s2 = 0;
    return j;
  endfunction

  // Compare one delivered event
  task automatic compare_event(string reader, int idx, logic [MRM_EV_W-1:0] got);
    logic [MRM_EV_W-1:0] exp;
    if (idx >= expected.size()) begin
      errors++;
      $display("  %s: %s event %0d beyond the %0d expected", cur.name, reader, idx,
               expected.size());
      return;
    end
    exp = expected[idx];
    if (got !== exp) begin
      errors++;
      if (errors < 20)
        $display(
            "  %s: %s event %0d: got %013h expected %013h (pos %0d/%0d, flags %0h/%0h)",
            cur.name,
            reader,
            idx,
            got,
            exp,
            got[MRM_EV_POS_LSB+:MRM_IDX_W],
            exp[MRM_EV_POS_LSB+:MRM_IDX_W],
            got[MRM_EV_W-1:MRM_EV_NEG_LSB],
            exp[MRM_EV_W-1:MRM_EV_NEG_LSB]
        );
    end
  endtask

  // Keystream source with random valid
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!running) begin
      sts_blk_valid <= 1'b0;
    end else begin
      if (sts_blk_valid && sts_blk_ready) blk_idx = blk_idx + 1;
      if (blk_idx < blocks.size() && ($urandom % 100) < cur.blk_pct) begin
        sts_blk_valid <= 1'b1;
        sts_blk_data  <= blocks[blk_idx];
      end else if (!(sts_blk_valid && !sts_blk_ready)) begin
        sts_blk_valid <= 1'b0;
        sts_blk_data  <= {BlockBits{1'bx}};
      end
    end
  end

  // Position of an expected event
  function automatic int event_pos(int idx);
    return int'(expected[idx][MRM_EV_POS_LSB+:MRM_IDX_W]);
  endfunction

  // Two readers with their own ready patterns. With chk_lag set, both follow a
  // sample writer that starts with the first correlator event and writes two
  // samples a cycle. The correlator takes an event while its open-pulse table
  // has room, and the checker takes event k once the writer is chk_lag samples
  // past event k - 2, as its one-event register and task pipeline do.
  always @(posedge clk) begin
    if (running && cur.chk_lag > 0 && c_idx > 0) writer = 2 * (cycle - writer_start);
    if (running && cur.chk_lag > 0) begin
      while (retired < c_idx && event_pos(retired) + cur.window < writer) retired++;
    end
  end

  always @(posedge clk) begin
    if (running) begin
      if (sch_c_valid && sch_c_ready) begin
        if (cur.chk_lag > 0) begin
          if (c_idx == 0) writer_start = cycle;
          if (event_pos(c_idx) - writer < min_lead) begin
            min_lead   = event_pos(c_idx) - writer;
            lead_pulse = c_idx;
          end
          if (c_idx >= BufferDepth && event_pos(c_idx) - writer < steady_lead) begin
            steady_lead  = event_pos(c_idx) - writer;
            steady_pulse = c_idx;
          end
        end
        compare_event("corr", c_idx, sch_c_event);
        if (c_idx == 0) c_first_cycle = cycle;
        c_last_cycle = cycle;
        c_idx = c_idx + 1;
      end
      if (sch_k_valid && sch_k_ready) begin
        compare_event("chk", k_idx, sch_k_event);
        k_idx = k_idx + 1;
      end
      if (!dut.room) stall_cycles = stall_cycles + 1;
      if (cur.chk_lag > 0) begin
        sch_c_ready <= (c_idx - retired) < OpenPulses;
        sch_k_ready <= k_idx < 2 || k_idx >= expected.size() ||
            !expected[k_idx-1][MRM_EV_CHECKED_LSB] ||
            writer >= event_pos(k_idx - 2) + cur.chk_lag + ChkPipeline;
      end else begin
        sch_c_ready <= ($urandom % 100) < cur.c_ready_pct;
        sch_k_ready <= (stall_cycles >= cur.k_hold) ? (($urandom % 100) < cur.k_ready_pct) : 1'b0;
      end
    end else begin
      sch_c_ready <= 1'b0;
      sch_k_ready <= 1'b0;
    end
  end

  // Read one event buffer entry from the RAM model. The 256 x 52 buffer maps
  // to two rows of the 128 x 64 register file macro.
  function automatic logic [MRM_EV_W-1:0] ram_entry(int idx);
    logic [63:0] word;
    if (idx < 128) begin
      word = dut.evbuf.ram.g_macros.tiles.g_row[0].g_column[0].g_regfile.g_128x64.macro.model.memory[idx];
    end else begin
      word = dut.evbuf.ram.g_macros.tiles.g_row[1].g_column[0].g_regfile.g_128x64.macro.model.memory[idx-128];
    end
    return word[MRM_EV_W-1:0];
  endfunction

  // Check that the buffer holds this job's events and zero elsewhere, once
  // the scrub after the last job end has had its longest time
  task automatic check_scrubbed(int np);
    int bad;
    while (cycle - end_cycle < 2 * BufferDepth + 4) @(posedge clk);
    bad = 0;
    for (int idx = 0; idx < BufferDepth; idx++) begin
      logic [MRM_EV_W-1:0] exp;
      exp = (idx < np) ? expected[idx] : '0;
      if (ram_entry(idx) !== exp) begin
        bad++;
        if (bad < 5)
          $display("  %s: buffer entry %0d holds %013h, expected %013h", cur.name, idx,
                   ram_entry(idx), exp);
      end
    end
    if (bad > 0) begin
      errors++;
      $display("  %s: %0d buffer entries not scrubbed", cur.name, bad);
    end else begin
      $display("job %s: %0d buffer entries hold the job, %0d are zero", cur.name, np,
               BufferDepth - np);
    end
  endtask

  // Run one job to its end, or abort it after some events
  task automatic run_job(job_t j);
    int nblocks;
    int waited;
    int np;
    cur = j;
    np = total_pulses(j);
    nblocks = (np + 127) / 128;
    blocks = {};
    for (int b = 0; b < nblocks; b++) blocks.push_back({$urandom, $urandom, $urandom, $urandom});
    build_expected(j);
    $display(
        "job %s: %0d pulses, spacing %0d, %0d segments, drift %0d, place %0d, %0d slips (%0d at a gap)",
        j.name, np, 8 << j.spacing, j.nseg + 1, j.drift, j.place, slips, gap_slips);
    blk_idx = 0;
    c_idx = 0;
    k_idx = 0;
    stall_cycles = 0;
    writer = 0;
    retired = 0;
    min_lead = 1 << 30;
    lead_pulse = -1;
    steady_lead = 1 << 30;
    steady_pulse = -1;
    seq_desc <= make_desc(j);
    @(posedge clk);
    seq_arm <= 1'b1;
    running = 1'b1;
    waited  = 0;
    if (j.abort_after >= 0) begin
      while (c_idx < j.abort_after && waited < JobTimeout) begin
        @(posedge clk);
        waited++;
      end
      if (j.abort_by_reset) begin
        // Reset in mid-traffic with the job still armed
        rst_n   <= 1'b0;
        seq_arm <= 1'b0;
        running = 1'b0;
        @(posedge clk);
        if (sch_c_valid || sch_k_valid || sts_blk_ready || sch_span_valid) begin
          errors++;
          $display("  %s: outputs active in reset", j.name);
        end
        rst_n <= 1'b1;
        $display("job %s: reset after %0d corr and %0d chk events", j.name, c_idx, k_idx);
        return;
      end
      // End as the sequencer does, with seq_arm low in the seq_end cycle, and
      // go straight on to the next job when asked
      if (j.next_at_once) begin
        seq_end <= 1'b1;
        seq_arm <= 1'b0;
        @(posedge clk);
        end_cycle = cycle;
        seq_end <= 1'b0;
        running = 1'b0;
        $display("job %s: ended after %0d corr and %0d chk events, next job at once", j.name,
                 c_idx, k_idx);
        return;
      end
      seq_end <= 1'b1;
      @(posedge clk);
      end_cycle = cycle;
      seq_end <= 1'b0;
      seq_arm <= 1'b0;
      running = 1'b0;
      repeat (2) @(posedge clk);
      if (sch_c_valid || sch_k_valid) begin
        errors++;
        $display("  %s: events still offered after seq_end", j.name);
      end
      if (sch_span_valid) begin
        errors++;
        $display("  %s: span still valid after seq_end", j.name);
      end
      if (sch_jit_valid) begin
        errors++;
        $display("  %s: residual sums valid after a job that ended early", j.name);
      end
      $display("job %s: ended after %0d corr and %0d chk events", j.name, c_idx, k_idx);
      repeat (5) @(posedge clk);
      return;
    end
    while ((c_idx < np || k_idx < np || !sch_resid_valid || !sch_jit_valid) &&
           waited < JobTimeout) begin
      @(posedge clk);
      waited++;
      if (waited == 2 && sch_jit_valid) begin
        errors++;
        $display("  %s: residual sums of the previous job still valid after the start", j.name);
      end
      if (sch_span_valid && sch_span_end !== exp_span[MRM_IDX_W-1:0]) begin
        errors++;
        $display("  %s: span end %0d, expected %0d", j.name, sch_span_end, exp_span);
        break;
      end
    end
    if (waited >= JobTimeout) begin
      errors++;
      $display("  %s: timed out with %0d/%0d corr and %0d/%0d chk events", j.name, c_idx, np,
               k_idx, np);
    end
    repeat (4) @(posedge clk);
    if (sch_c_valid || sch_k_valid) begin
      errors++;
      $display("  %s: extra events after the last", j.name);
    end
    if (!sch_span_valid || sch_span_end !== exp_span[MRM_IDX_W-1:0]) begin
      errors++;
      $display("  %s: span %0d valid %0d, expected %0d", j.name, sch_span_end, sch_span_valid,
               exp_span);
    end
    if ($signed(sch_resid_q10) !== exp_resid[15:0] || sch_n_checked !== exp_n[15:0]) begin
      errors++;
      $display("  %s: RESID_Q10 %0d N %0d, expected %0d and %0d", j.name, $signed(sch_resid_q10),
               sch_n_checked, exp_resid, exp_n);
    end
    if (j.model_sums && (exp_s1 != j.model_s1 || exp_s2 != j.model_s2)) begin
      errors++;
      $display("  %s: testbench sums %0d and %0d disagree with the model's %0d and %0d", j.name,
               exp_s1, exp_s2, j.model_s1, j.model_s2);
    end
    if ($signed(sch_jit_s1) !== MRM_JIT_S1_W'(exp_s1) || sch_jit_s2 !== MRM_JIT_S2_W'(exp_s2)) begin
      errors++;
      $display("  %s: S1 %0d S2 %0d, expected %0d and %0d", j.name, $signed(sch_jit_s1),
               sch_jit_s2, exp_s1, exp_s2);
    end
    sums_checked++;
    $display("job %s: S1 %0d, S2 %0d%s", j.name, exp_s1, exp_s2,
             j.model_sums ? ", as the model's" : "");
    if (j.check_rate && (c_last_cycle - c_first_cycle) > 2 * (np - 1) + 4) begin
      errors++;
      $display("  %s: %0d events took %0d cycles", j.name, np, c_last_cycle - c_first_cycle);
    end
    if (j.chk_lag > 0) begin
      $display("job %s: smallest correlator lead %0d samples at pulse %0d, %0d at pulse %0d after the first fill",
               j.name, min_lead, lead_pulse, steady_lead, steady_pulse);
      if (min_lead < 0) begin
        errors++;
        $display("  %s: pulse %0d reached the correlator %0d samples late", j.name, lead_pulse,
                 -min_lead);
      end
    end
    if (j.k_hold > 0 && stall_cycles == 0) begin
      errors++;
      $display("  %s: the buffer never filled", j.name);
    end
    $display("job %s: RESID_Q10 %0d, N %0d, span end %0d, %0d full-buffer cycles, %0d cycles",
             j.name, exp_resid, exp_n, exp_span, stall_cycles, waited);
    if (j.check_scrub) check_scrubbed(np);
    seq_end <= 1'b1;
    @(posedge clk);
    end_cycle = cycle;
    seq_end <= 1'b0;
    seq_arm <= 1'b0;
    running = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  // Pick a segment-1 length whose gap interval slips
  function automatic job_t slip_at_gap(job_t j);
    longint t[$];
    longint r[$];
    for (int len = 64; len <= 4096; len++) begin
      j.seg_len[0] = len;
      positions(j, t, r);
      if (t[len] - t[len-1] != (8 << j.spacing) + 2 * j.gap[0]) return j;
    end
    $display("  no slip at the first gap found");
    errors++;
    return j;
  endfunction

  // Jobs whose residual sums come from the reference model
  task automatic run_model_jobs();
    string path;
    string name;
    int file;
    int count;
    int jobs_read;
    job_t j;
    if (!$value$plusargs("jitter_cases=%s", path)) return;
    file = $fopen(path, "r");
    if (file == 0) begin
      errors++;
      $display("  cannot open %s", path);
      return;
    end
    jobs_read = 0;
    while (!$feof(
        file
    )) begin
      j = default_job("");
      count = $fscanf(file, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", name,
                      j.spacing, j.nseg, j.place, j.window, j.sts_offset, j.seg_len[0],
                      j.seg_len[1], j.seg_len[2], j.seg_len[3], j.gap[0], j.gap[1], j.gap[2],
                      j.drift, j.model_s1, j.model_s2);
      if (count != 16) break;
      j.name = {"model_", name};
      j.model_sums = 1;
      j.c_ready_pct = 70 + $urandom % 31;
      j.k_ready_pct = 70 + $urandom % 31;
      run_job(j);
      jobs_read++;
    end
    $fclose(file);
    if (jobs_read < 8) begin
      errors++;
      $display("  only %0d model jobs read from %s", jobs_read, path);
    end
  endtask

  initial begin
    job_t j;
    int   boundary_drift[4] = '{1024, 1023, -1024, -1025};
    errors  = 0;
    sums_checked = 0;
    cycle   = 0;
    running = 1'b0;
    // Drive a falling edge so that the asynchronous reset acts before the first clock
    rst_n   = 1'b1;
    #0.2 rst_n = 1'b0;
    seq_arm = 1'b0;
    seq_end = 1'b0;
    seq_desc = '0;
    sts_blk_valid = 1'b0;
    sch_c_ready = 1'b0;
    sch_k_ready = 1'b0;
    eb_flush = 1'b0;
    eb_req = 1'b0;
    eb_c_ready = 1'b0;
    eb_k_ready = 1'b0;
    void'($urandom(32'd7));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // One segment, both readers always ready, full rate
    j = default_job("one_segment");
    j.spacing = 0;
    j.seg_len[0] = 1000;
    j.check_rate = 1;
    run_job(j);

    // Four segments with gaps of 0 and 512 chips, +40 ppm
    j = default_job("four_segments_plus");
    j.nseg = 3;
    j.seg_len = '{700, 900, 520, 1100};
    j.gap = '{0, 512, 512};
    j.drift = 42950;
    j.check_rate = 1;
    run_job(j);

    // -40 ppm with a slip at the first gap
    j = default_job("slip_at_gap_minus");
    j.nseg = 3;
    j.spacing = 1;
    j.seg_len = '{64, 300, 200, 64};
    j.gap = '{512, 0, 512};
    j.drift = -42950;
    j = slip_at_gap(j);
    run_job(j);

    // +40 ppm with a slip at the first gap
    j = default_job("slip_at_gap_plus");
    j.nseg = 1;
    j.spacing = 2;
    j.seg_len = '{64, 200, 64, 64};
    j.gap = '{512, 0, 0};
    j.drift = 42950;
    j = slip_at_gap(j);
    run_job(j);

    // Previous-segment placement with random ready and a slow checker
    j = default_job("place_slow_checker");
    j.nseg = 2;
    j.place = 1;
    j.seg_len = '{600, 1300, 333, 64};
    j.gap = '{512, 7, 0};
    j.drift = -20001;
    j.c_ready_pct = 70;
    j.k_ready_pct = 60;
    j.k_hold = 20;
    j.blk_pct = 50;
    run_job(j);

    // Checker held off until the buffer fills, then both random
    j = default_job("buffer_full");
    j.nseg = 1;
    j.place = 1;
    j.seg_len = '{800, 900, 64, 64};
    j.drift = 31337;
    j.c_ready_pct = 90;
    j.k_ready_pct = 30;
    j.k_hold = 300;
    run_job(j);

    // Job ended in mid-frame, then a clean job
    j = default_job("end_mid_job");
    j.nseg = 2;
    j.seg_len = '{700, 700, 700, 64};
    j.k_ready_pct = 50;
    j.abort_after = 450;
    run_job(j);
    j = default_job("after_end");
    j.seg_len[0] = 500;
    j.drift = -1;
    run_job(j);

    // Reset in mid-frame, then a job armed in the first cycle after it
    j = default_job("reset_mid_job");
    j.nseg = 1;
    j.seg_len = '{900, 900, 64, 64};
    j.c_ready_pct = 80;
    j.abort_after = 333;
    j.abort_by_reset = 1;
    run_job(j);
    j = default_job("after_reset");
    j.seg_len[0] = 400;
    j.drift = 12345;
    j.check_rate = 1;
    run_job(j);

    // Mean residual at the rounding edges of RESID_Q10. At 129 pulses 8
    // samples apart, a drift of 1,024 puts it at exactly 1/2048 sample,
    // which rounds up to 1, and 1,023 just below, which rounds to 0. The
    // negative drifts mirror this about zero.
    foreach (boundary_drift[k]) begin
      j = default_job($sformatf("resid_edge_%0d", boundary_drift[k]));
      j.spacing = 0;
      j.seg_len[0] = 129;
      j.drift = boundary_drift[k];
      run_job(j);
    end

    // Largest positions: 4 x 4,096 pulses, spacing 32, longest gaps
    j = default_job("longest");
    j.nseg = 3;
    j.spacing = 2;
    j.seg_len = '{4096, 4096, 4096, 4096};
    j.gap = '{65535, 65535, 65535};
    j.sts_offset = 65535;
    j.drift = 42950;
    j.check_rate = 1;
    run_job(j);

    // Heaviest checker lag: delay line, checker base at W - 64 and 64 lags
    // behind the correlator, over the longest STS at -40 ppm
    j = default_job("lead_s4_w512_b448");
    j.spacing = 0;
    j.window = 512;
    j.nseg = 3;
    j.seg_len = '{4096, 4096, 4096, 4096};
    j.drift = -42950;
    j.chk_lag = MRM_DELAY_SAMPLES + 448 + MRM_CHK_LAGS;
    run_job(j);

    j = default_job("lead_s4_w512_b448_place");
    j.spacing = 0;
    j.window = 512;
    j.nseg = 3;
    j.place = 1;
    j.seg_len = '{64, 4096, 4096, 4096};
    j.drift = 42950;
    j.chk_lag = MRM_DELAY_SAMPLES + 448 + MRM_CHK_LAGS;
    run_job(j);

    j = default_job("lead_s8_w1024_b960");
    j.spacing = 1;
    j.window = 1024;
    j.nseg = 3;
    j.seg_len = '{4096, 4096, 4096, 4096};
    j.drift = -42950;
    j.chk_lag = MRM_DELAY_SAMPLES + 960 + MRM_CHK_LAGS;
    run_job(j);

    // Random jobs on fixed seeds
    for (int k = 0; k < 6; k++) begin
      j = default_job($sformatf("random_%0d", k));
      j.spacing = $urandom % 3;
      j.nseg = $urandom % 4;
      j.place = (j.nseg > 0) ? $urandom % 2 : 0;
      j.sts_offset = 16 + $urandom % 2000;
      for (int s = 0; s < 4; s++) j.seg_len[s] = 64 + $urandom % 900;
      for (int g = 0; g < 3; g++) j.gap[g] = ($urandom % 2) ? $urandom % 1024 : 0;
      j.drift = int'($urandom % 85901) - 42950;
      j.window = 256 + 128 * ($urandom % 7);
      j.c_ready_pct = 40 + $urandom % 61;
      j.k_ready_pct = 40 + $urandom % 61;
      j.blk_pct = 30 + $urandom % 71;
      run_job(j);
    end

    // Zeroize with a full buffer, the next job at once and zeroized in turn
    // while the scrub runs, then a short job that leaves most entries to the
    // scrub
    j = default_job("zeroize_full_buffer");
    j.spacing = 0;
    j.seg_len[0] = 1000;
    j.k_ready_pct = 30;
    j.k_hold = 300;
    j.abort_after = 300;
    j.next_at_once = 1;
    run_job(j);
    j = default_job("zeroize_in_scrub");
    j.spacing = 0;
    j.seg_len[0] = 600;
    j.abort_after = 20;
    j.next_at_once = 1;
    run_job(j);
    j = default_job("after_zeroize");
    j.spacing = 0;
    j.seg_len[0] = 100;
    j.drift = 4321;
    j.check_scrub = 1;
    run_job(j);

    run_model_jobs();

    // Event buffer alone with a faster producer
    run_evbuf_alone();
    run_evbuf_row_leak();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
