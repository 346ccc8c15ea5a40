// Span check unit testbench

`timescale 1ns / 1ps

module mrm_chk_span_tb;

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  parameter int ALIAS_EN = 1;

  localparam int Lags = MRM_CHK_LAGS;
  localparam int Slots = MRM_MET_SPAN_BEATS_MAX;
  localparam int ExplFields = MRM_CHK_SPAN_MAX + 2;
  localparam int DoneLimit = 4000;
  localparam int CycleLimit = 5_000_000;

  logic                               clk;
  logic                               rst_n;
  logic                               job_start;
  logic                               abort;
  logic [       MRM_D_CHK_SPAN_W-1:0] chk_span;
  logic [       MRM_D_PRE_SPAN_W-1:0] pre_span;
  logic [      MRM_D_PRE_SCALE_W-1:0] pre_scale;
  logic [        MRM_D_UEX_REL_W-1:0] uex_rel;
  logic [       MRM_D_UEX_GAIN_W-1:0] uex_gain;
  logic [        MRM_D_UEX_THR_W-1:0] uex_thr;
  logic [        MRM_D_COH_MIN_W-1:0] coh_min;
  logic [       MRM_D_SLF_FRAC_W-1:0] slf_frac;
  logic [     MRM_D_NARROW_MIN_W-1:0] narrow_min;
  logic [    MRM_D_NARROW_FRAC_W-1:0] narrow_frac;
  logic [ExplFields*MRM_D_EXPL_W-1:0] expl;
  logic                               prepare;
  logic [          MRM_CHECKED_W-1:0] count;
  logic                               recip_valid;
  logic [            MRM_RECIP_W-1:0] recip;
  logic [        MRM_COUNT_LEN_W-1:0] count_len;
  logic                               jit_valid;
  logic [           MRM_JIT_S1_W-1:0] jit_s1;
  logic [           MRM_JIT_S2_W-1:0] jit_s2;
  logic [        MRM_FP_ENERGY_W-1:0] thr_full;
  logic                               go;
  logic [                        5:0] index;
  logic                               busy;
  logic [                        5:0] lag_rd;
  logic [           MRM_ENERGY_W-1:0] lag_e;
  logic [              MRM_CIR_W-1:0] lag_t_i;
  logic [              MRM_CIR_W-1:0] lag_t_q;
  logic                               alias_ready;
  logic                               alias_valid;
  logic [       MRM_SPAN_ALIAS_W-1:0] alias_value;
  logic [       MRM_SPAN_SLOPE_W-1:0] alias_slope;
  logic [      MRM_SPAN_CENTRE_W-1:0] alias_centre;
  logic                               alias_wide;
  logic                               done;
  logic                               outside;
  logic [      MRM_SPAN_REASON_W-1:0] reason;
  logic [   MRM_MET_SPAN_BEATS_W-1:0] beats;
  logic [                        3:0] beat_rd;
  logic [                       63:0] beat_data;

  mrm_chk_span #(
      .ALIAS_EN(ALIAS_EN)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .abort       (abort),
      .chk_span    (chk_span),
      .pre_span    (pre_span),
      .pre_scale   (pre_scale),
      .uex_rel     (uex_rel),
      .uex_gain    (uex_gain),
      .uex_thr     (uex_thr),
      .coh_min     (coh_min),
      .slf_frac    (slf_frac),
      .narrow_min  (narrow_min),
      .narrow_frac (narrow_frac),
      .expl        (expl),
      .prepare     (prepare),
      .count       (count),
      .recip_valid (recip_valid),
      .recip       (recip),
      .count_len   (count_len),
      .jit_valid   (jit_valid),
      .jit_s1      (jit_s1),
      .jit_s2      (jit_s2),
      .thr_full    (thr_full),
      .go          (go),
      .index       (index),
      .busy        (busy),
      .lag_rd      (lag_rd),
      .lag_e       (lag_e),
      .lag_t_i     (lag_t_i),
      .lag_t_q     (lag_t_q),
      .alias_ready (alias_ready),
      .alias_valid (alias_valid),
      .alias_value (alias_value),
      .alias_slope (alias_slope),
      .alias_centre(alias_centre),
      .alias_wide  (alias_wide),
      .done        (done),
      .outside     (outside),
      .reason      (reason),
      .beats       (beats),
      .beat_rd     (beat_rd),
      .beat_data   (beat_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int worst_latency = 0;
  int aborts_run = 0;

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
      if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // Lag results as the lanes answer them
  logic [MRM_ENERGY_W-1:0] e_mem[Lags];
  logic [MRM_CIR_W-1:0] t_i_mem[Lags];
  logic [MRM_CIR_W-1:0] t_q_mem[Lags];

  assign lag_e   = e_mem[lag_rd];
  assign lag_t_i = t_i_mem[lag_rd];
  assign lag_t_q = t_q_mem[lag_rd];

  // The lag port is read only while the unit says it is busy
  always @(posedge clk) begin
    if (rst_n && !busy && dut.lag_path.in_valid) begin
      check(1'b0, "item issued while the lag port is not held");
    end
  end

  // Streamed alias results of the present case
  logic [MRM_SPAN_ALIAS_W-1:0] stream_alias[Slots];
  logic [MRM_SPAN_SLOPE_W-1:0] stream_slope[Slots];
  logic [MRM_SPAN_CENTRE_W-1:0] stream_centre[Slots];
  logic stream_wide[Slots];
  int stream_count;
  int stall_pct;
  bit got_done;

  task automatic idle_inputs();
    job_start   = 1'b0;
    abort       = 1'b0;
    prepare     = 1'b0;
    go          = 1'b0;
    jit_valid   = 1'b0;
    alias_valid = 1'b0;
    beat_rd     = '0;
  endtask

  // Send results while the unit takes them, with random gaps
  task automatic stream_results(input int limit);
    int sent = 0;
    int waited = 0;
    while (sent < stream_count && waited < limit && !got_done) begin
      @(negedge clk);
      alias_valid = 1'b0;
      if (alias_ready && ($urandom_range(99) >= stall_pct)) begin
        alias_valid  = 1'b1;
        alias_value  = stream_alias[sent];
        alias_slope  = stream_slope[sent];
        alias_centre = stream_centre[sent];
        alias_wide   = stream_wide[sent];
        sent++;
      end
      waited++;
    end
    @(negedge clk);
    alias_valid = 1'b0;
  endtask

  function automatic logic [127:0] next_value(int fd);
    logic [127:0] value;
    int got;
    got = $fscanf(fd, "%h", value);
    if (got != 1) begin
      $display("ERROR: vector file ends early");
      $display("TEST FAILED");
      $finish;
    end
    return value;
  endfunction

  // Run one job up to done, or up to an abort after a few cycles
  task automatic run_job(input logic [5:0] first_index, input int abort_after, output int latency);
    int waited;
    got_done = 1'b0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    repeat ($urandom_range(3)) @(negedge clk);
    prepare = 1'b1;
    @(negedge clk);
    prepare = 1'b0;
    repeat ($urandom_range(30)) @(negedge clk);
    jit_valid = 1'b1;
    repeat ($urandom_range(40)) @(negedge clk);
    index = first_index;
    go = 1'b1;
    @(negedge clk);
    go = 1'b0;
    latency = 0;
    if (abort_after >= 0) begin
      repeat (abort_after) @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      jit_valid = 1'b0;
      return;
    end
    fork
      begin
        if (ALIAS_EN != 0) stream_results(DoneLimit);
      end
      begin
        waited = 0;
        while (!done && waited < DoneLimit) begin
          @(posedge clk);
          waited++;
        end
        latency  = waited;
        got_done = done;
      end
    join
  endtask

  initial begin
    string path;
    int fd;
    int cases;
    int latency;
    logic [127:0] v;
    logic [MRM_RECIP_W-1:0] want_recip;
    logic [MRM_COUNT_LEN_W-1:0] want_len;
    logic [MRM_JITTER_W-1:0] want_jitter;
    logic want_outside;
    logic [2:0] want_reason;
    int want_beats;
    logic [Slots-1:0] want_check;
    logic [63:0] want_beat[Slots];
    logic [5:0] first_index;
    bit saw_done;

    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (!$value$plusargs("vectors=%s", path)) begin
      $display("ERROR: no +vectors= file");
      $display("TEST FAILED");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("TEST FAILED");
      $finish;
    end
    cases = int'(next_value(fd));
    $display("chk_span: %0d cases from %s, ALIAS_EN=%0d", cases, path, ALIAS_EN);

    for (int c = 0; c < cases; c++) begin
      // Read the case
      count       = next_value(fd);
      chk_span    = next_value(fd);
      pre_span    = next_value(fd);
      pre_scale   = next_value(fd);
      uex_rel     = next_value(fd);
      uex_gain    = next_value(fd);
      uex_thr     = next_value(fd);
      coh_min     = next_value(fd);
      slf_frac    = next_value(fd);
      narrow_min  = next_value(fd);
      narrow_frac = next_value(fd);
      expl        = next_value(fd);
      jit_s1      = next_value(fd);
      jit_s2      = next_value(fd);
      thr_full    = next_value(fd);
      first_index = next_value(fd);
      stall_pct   = int'(next_value(fd));
      for (int i = 0; i < Lags; i++) begin
        e_mem[i]   = next_value(fd);
        t_i_mem[i] = next_value(fd);
        t_q_mem[i] = next_value(fd);
      end
      stream_count = int'(pre_span) + int'(chk_span) + 1;
      for (int k = 0; k < stream_count; k++) begin
        stream_alias[k]  = next_value(fd);
        stream_slope[k]  = next_value(fd);
        stream_centre[k] = next_value(fd);
        stream_wide[k]   = next_value(fd);
      end
      want_recip   = next_value(fd);
      want_len     = next_value(fd);
      want_jitter  = next_value(fd);
      want_outside = next_value(fd);
      want_reason  = next_value(fd);
      want_beats   = int'(next_value(fd));
      want_check   = next_value(fd);
      for (int s = 0; s < Slots; s++) want_beat[s] = next_value(fd);

      // Abort some jobs part way, then run them again whole
      if (c % 7 == 3) begin
        run_job(first_index, $urandom_range(60), latency);
        aborts_run++;
        check(!done && !busy, $sformatf("case %0d: unit still busy after the abort", c));
      end
      run_job(first_index, -1, latency);
      saw_done = got_done;
      check(saw_done, $sformatf("case %0d: no done within %0d cycles", c, DoneLimit));
      if (latency > worst_latency) worst_latency = latency;

      // Compare with the model, once RECIP is formed
      @(negedge clk);
      for (int wait_cycles = 0; wait_cycles < 40 && !recip_valid; wait_cycles++) @(negedge clk);
      check(recip == want_recip, $sformatf("case %0d: RECIP %0d, model %0d", c, recip, want_recip));
      check(count_len == want_len, $sformatf(
            "case %0d: length %0d, model %0d", c, count_len, want_len));
      // JITTER is formed only for a span check that runs
      if (ALIAS_EN != 0 && !want_outside) begin
        check(dut.jitter == want_jitter, $sformatf(
              "case %0d: JITTER %0d, model %0d", c, dut.jitter, want_jitter));
      end
      check(outside == want_outside, $sformatf(
            "case %0d: OUTSIDE %0d, model %0d", c, outside, want_outside));
      check(reason == want_reason, $sformatf("case %0d: reason %b, model %b", c, reason, want_reason
            ));
      check(int'(beats) == want_beats, $sformatf(
            "case %0d: %0d beats, model %0d", c, beats, want_beats));
      for (int s = 0; s < want_beats; s++) begin
        beat_rd = s[3:0];
        #0.1;
        if (want_check[s]) begin
          check(beat_data == want_beat[s], $sformatf(
                "case %0d: beat %0d is %h, model %h", c, s, beat_data, want_beat[s]));
        end
      end
      jit_valid = 1'b0;
    end
    $fclose(fd);

    $display(
        "chk_span: %0d cases, %0d aborted and rerun, %0d checks, worst done latency %0d cycles",
        cases, aborts_run, checks, worst_latency);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
