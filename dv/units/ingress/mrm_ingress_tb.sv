// Ingress unit testbench

`timescale 1ns / 1ps

module mrm_ingress_tb #(
    parameter int TS_SLICE_W = 16,
    parameter int Seed = 31337
);

  `include "mrm_defs.vh"

  localparam int MaxCycles = 70000;
  localparam longint TsMask = (longint'(1) << MRM_TS_W) - 1;
  localparam longint TsHalf = longint'(1) << (MRM_TS_W - 1);

  logic                  clk;
  logic                  rst_n;
  logic                  adc_valid;
  logic                  adc_frame_start;
  logic [ MRM_ADC_W-1:0] adc_i0;
  logic [ MRM_ADC_W-1:0] adc_q0;
  logic [ MRM_ADC_W-1:0] adc_i1;
  logic [ MRM_ADC_W-1:0] adc_q1;
  logic [MRM_DESC_W-1:0] seq_desc;
  logic                  seq_arm;
  logic                  seq_end;
  logic                  sch_span_valid;
  logic [ MRM_IDX_W-1:0] sch_span_end;
  logic                  ing_edge;
  logic                  ing_bind;
  logic [  MRM_TS_W-1:0] ing_frame_ts;
  logic                  ing_gap;
  logic                  ing_span_done;
  logic [          15:0] ing_sat_count;
  logic [           1:0] ing_sat_inc;
  logic                  ing_valid;
  logic                  ing_sof;
  logic [ MRM_IDX_W-1:0] ing_idx;
  logic [ MRM_ING_W-1:0] ing_i0;
  logic [ MRM_ING_W-1:0] ing_q0;
  logic [ MRM_ING_W-1:0] ing_i1;
  logic [ MRM_ING_W-1:0] ing_q1;

  mrm_ingress #(
      .TS_SLICE_W(TS_SLICE_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_valid      (adc_valid),
      .adc_frame_start(adc_frame_start),
      .adc_i0         (adc_i0),
      .adc_q0         (adc_q0),
      .adc_i1         (adc_i1),
      .adc_q1         (adc_q1),
      .s_axis_tvalid  (1'b0),
      .s_axis_tready  (),
      .s_axis_tdata   ('0),
      .s_axis_tuser   (1'b0),
      .s_axis_tlast   (1'b0),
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

  typedef struct {
    logic sof;
    int   idx;
    int   value[4];
  } pair_t;

  // Stimulus record, indexed by cycle after reset
  bit     fs_plan         [MaxCycles];
  bit     valid_plan      [MaxCycles];
  int     sample_rec      [MaxCycles] [4];
  int     cycle;

  // Observed outputs
  pair_t  got             [        $];
  int     edges_seen;
  int     binds_seen;
  int     bind_cycle_seen;
  longint frame_ts_seen;
  int     gaps_seen;
  int     sat_inc_sum;
  int     sat_at_end;

  int     last_planned;
  int     pairs_at_done;
  int     errors;
  int     compared;
  int     jobs;
  int     checks;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("%0t cycle %0d ERROR %s", $time, cycle, message);
  endtask

  function automatic int to_signed(input int value, input int width);
    int v;
    v = value & ((1 << width) - 1);
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  // Observe the DUT
  always @(posedge clk) begin
    if (rst_n) begin
      if (ing_edge) edges_seen++;
      if (ing_bind) begin
        binds_seen++;
        bind_cycle_seen = cycle;
        frame_ts_seen   = -1;
      end
      if (ing_gap) gaps_seen++;
      sat_inc_sum += int'(ing_sat_inc);
      if (seq_end) sat_at_end = int'(ing_sat_count);
      if (ing_valid) begin
        pair_t p;
        p.sof = ing_sof;
        p.idx = int'(ing_idx);
        p.value[0] = to_signed(int'(ing_i0), MRM_ING_W);
        p.value[1] = to_signed(int'(ing_q0), MRM_ING_W);
        p.value[2] = to_signed(int'(ing_i1), MRM_ING_W);
        p.value[3] = to_signed(int'(ing_q1), MRM_ING_W);
        got.push_back(p);
      end
      if (ing_span_done && pairs_at_done < 0) pairs_at_done = got.size();
    end
  end

  // Latch FRAME_TS one cycle after the bind pulse
  always @(posedge clk) begin
    if (rst_n && binds_seen > 0 && frame_ts_seen == -1) frame_ts_seen = longint'(ing_frame_ts);
  end

  function automatic int random_adc();
    int r;
    r = $urandom_range(0, 99);
    if (r < 5) return -128;
    if (r < 10) return 127;
    return $urandom_range(0, 255) - 128;
  endfunction

  function automatic bit is_saturated(input int value);
    return value == -128 || value == 127;
  endfunction

  // Drive one cycle from the plan
  task automatic step();
    @(negedge clk);
    adc_frame_start <= fs_plan[cycle];
    adc_valid <= valid_plan[cycle];
    if (!sample_fixed[cycle]) begin
      for (int lane = 0; lane < 4; lane++) sample_rec[cycle][lane] = random_adc();
      sample_fixed[cycle] = 1'b1;
    end
    adc_i0 <= 8'(sample_rec[cycle][0]);
    adc_q0 <= 8'(sample_rec[cycle][1]);
    adc_i1 <= 8'(sample_rec[cycle][2]);
    adc_q1 <= 8'(sample_rec[cycle][3]);
    @(posedge clk);
    cycle++;
  endtask

  function automatic bit is_edge(input int c);
    return fs_plan[c] && (c == 0 || !fs_plan[c-1]);
  endfunction

  function automatic bit earlier(input longint t, input longint e);
    return ((t - e) & TsMask) >= TsHalf;
  endfunction

  task automatic strobe(input int at, input int length);
    for (int c = at; c < at + length; c++) fs_plan[c] = 1'b1;
    if (at + length > last_planned) last_planned = at + length;
  endtask

  function automatic int edges_before(input int limit);
    int count;
    count = 0;
    for (int c = 0; c < limit; c++) if (is_edge(c)) count++;
    return count;
  endfunction

  // One job: arm, strobes, bind, span, end
  task automatic run_job(input string kind, input int bind_abs, input int hold,
                         input int early_mode, input int span_pairs, input int gap_pair,
                         input int open_pairs, input int end_after);
    int     arm_at;
    bit     dc_en;
    int     dc_log2;
    bit     early_en;
    longint earliest;
    int     expect_bind;
    int     span_end;
    int     window;
    int     dc          [2];
    pair_t  want        [$];
    int     expect_gap;
    bit     expect_done;
    int     expect_sat;
    int     k;
    int     timeout;
    int     first_edge;
    bit     span_given;
    int     bind_at;

    // A bind at cycle 0 is armed through the reset
    if (bind_abs == 0) begin
      arm_at  = 0;
      bind_at = 0;
    end else begin
      arm_at = cycle + 12;
      if (last_planned + 20 > arm_at) arm_at = last_planned + 20;
      bind_at = (bind_abs > 0) ? bind_abs : arm_at + $urandom_range(60, 400);
      if (bind_at < arm_at + 48) fail($sformatf("%s: plan leaves no room before the bind", kind));
      valid_plan[arm_at+2] = 1'b0;
    end
    dc_en = $urandom_range(0, 3) != 0;
    dc_log2 = $urandom_range(4, 10);
    window = 1 << dc_log2;
    span_end = span_pairs * 2 - $urandom_range(0, 1);
    if (dc_en && span_end < window + 50) span_end = window + 50;

    // Strobes: one before EARLIEST, the binding one, and one in mid-frame
    first_edge = bind_at - 40;
    if (early_mode != 0) strobe(first_edge, 1);
    strobe(bind_at, hold);
    strobe(bind_at + 60, 2);
    strobe(bind_at + 200, 1);

    early_en = early_mode != 0;
    case (early_mode)
      1: earliest = (2 * longint'(bind_at)) & TsMask;
      2: earliest = (2 * longint'(first_edge) + 2) & TsMask;
      3: earliest = (2 * longint'(bind_at) - TsHalf + 1) & TsMask;
      4: earliest = (2 * longint'(first_edge) + TsHalf) & TsMask;
      5: earliest = (2 * longint'(first_edge) - 1) & TsMask;
      default: earliest = longint'($urandom);
    endcase

    // Bind to the first edge after arm that is not earlier than EARLIEST
    expect_bind = -1;
    for (int c = (bind_abs == 0) ? 0 : arm_at + 8; c < bind_at + 400; c++) begin
      if (is_edge(c) && !(early_en && earlier(2 * longint'(c), earliest))) begin
        expect_bind = c;
        break;
      end
    end

    if (gap_pair == -2) gap_pair = span_end / 2 + 2;
    if (gap_pair >= 0 && expect_bind >= 0) valid_plan[expect_bind+gap_pair] = 1'b0;

    // Model the sample stream
    expect_gap = 0;
    expect_done = 0;
    expect_sat = 0;
    dc[0] = 0;
    dc[1] = 0;
    if (expect_bind >= 0) begin
      for (int lane = 0; lane < 2; lane++) begin
        int sum;
        sum = 0;
        for (int n = 0; n < window; n++) sum += sample_rec_pending(expect_bind, n, lane);
        dc[lane] = (sum + window / 2) >>> dc_log2;
      end
    end

    seq_desc = '0;
    seq_desc[MRM_D_DC_EN_LSB] = 1'(dc_en);
    seq_desc[MRM_D_EARLY_EN_LSB] = 1'(early_en);
    seq_desc[MRM_D_DC_LOG2_LSB+:MRM_D_DC_LOG2_W] = 4'(dc_log2);
    seq_desc[MRM_D_EARLIEST_LSB+:MRM_TS_W] = earliest[MRM_TS_W-1:0];

    // Run to the arm and on to the end of the job
    while (cycle < arm_at) step();
    seq_arm <= 1'b1;
    binds_seen  = 0;
    gaps_seen   = 0;
    sat_inc_sum = 0;
    sat_at_end = -1;
    got.delete();
    pairs_at_done = -1;
    span_given = 0;
    timeout = 0;
    while (1) begin
      step();
      timeout++;
      if (!span_given && binds_seen > 0 && bind_cycle_seen + (open_pairs > 0 ? open_pairs + 30 :
                                                                 $urandom_range(
              1, 30
          )) <= cycle) begin
        sch_span_valid <= 1'b1;
        sch_span_end   <= 20'(span_end);
        span_given = 1;
      end
      if (end_after > 0 && binds_seen > 0 && cycle >= bind_cycle_seen + end_after) break;
      if ((ing_span_done || gaps_seen > 0) && span_given) break;
      if (expect_bind < 0 && cycle > bind_at + 420) break;
      if (timeout > 20000) begin
        fail($sformatf("%s: job did not finish", kind));
        break;
      end
    end
    repeat (8) step();
    seq_end <= 1'b1;
    seq_arm <= 1'b0;
    step();
    seq_end <= 1'b0;
    sch_span_valid <= 1'b0;
    repeat (12) step();

    // SAT_CNT, copied by the sequencer in the seq_end cycle, and CNT_SAT,
    // which takes every ing_sat_inc, count the same samples
    if (expect_bind >= 0) begin
      if (sat_at_end != sat_inc_sum)
        fail($sformatf("%s: SAT_CNT %0d copied at seq_end, CNT_SAT rose by %0d", kind, sat_at_end,
                       sat_inc_sum));
      checks++;
    end

    // Expected pairs
    if (expect_bind >= 0) begin
      for (k = 0;; k++) begin
        pair_t p;
        int c;
        bit open;
        c = expect_bind + k;
        open = k < open_pairs;
        if (!open && 2 * k > span_end) begin
          expect_done = 1;
          break;
        end
        if (!valid_plan[c]) begin
          expect_gap = 1;
          break;
        end
        p.sof = (k == 0);
        p.idx = 2 * k;
        for (int lane = 0; lane < 4; lane++) begin
          int n;
          int x;
          n = 2 * k + lane / 2;
          x = sample_rec[c][lane];
          if (!dc_en) p.value[lane] = x;
          else if (n < window) p.value[lane] = 0;
          else p.value[lane] = x - dc[lane%2];
        end
        if (is_saturated(sample_rec[c][0]) || is_saturated(sample_rec[c][1])) expect_sat++;
        if ((open || 2 * k + 1 <= span_end) && (is_saturated(
                sample_rec[c][2]
            ) || is_saturated(
                sample_rec[c][3]
            )))
          expect_sat++;
        want.push_back(p);
        if (!open && 2 * k + 1 >= span_end) begin
          expect_done = 1;
          break;
        end
      end
    end

    // Compare
    if (expect_bind < 0) begin
      if (binds_seen != 0) fail($sformatf("%s: bound with no edge at or after EARLIEST", kind));
    end else begin
      if (binds_seen != 1) fail($sformatf("%s: %0d binds, expected 1", kind, binds_seen));
      if (frame_ts_seen != ((2 * longint'(expect_bind)) & TsMask))
        fail($sformatf(
             "%s: FRAME_TS %0h, expected %0h",
             kind,
             frame_ts_seen,
             (2 * longint'(expect_bind)) & TsMask
             ));
      checks++;
    end
    if (end_after > 0) begin
      // Every pair up to the cycle of the end request is out before seq_end, 8 cycles on
      if (got.size() < end_after)
        fail($sformatf("%s: %0d pairs before the end, expected %0d or more", kind, got.size(),
                       end_after));
      checks++;
      if (got.size() > want.size()) fail($sformatf("%s: more pairs than the span", kind));
      while (want.size() > got.size()) void'(want.pop_back());
      expect_gap = 0;
    end else if (expect_bind >= 0) begin
      if (gaps_seen != expect_gap)
        fail($sformatf("%s: %0d gap pulses, expected %0d", kind, gaps_seen, expect_gap));
      if (expect_done && pairs_at_done != want.size())
        fail($sformatf(
             "%s: span done after %0d pairs, expected %0d", kind, pairs_at_done, want.size()));
      if (!expect_done && pairs_at_done >= 0) fail($sformatf("%s: span done unexpected", kind));
      if (ing_sat_count != 16'(expect_sat) || sat_inc_sum != expect_sat)
        fail($sformatf(
             "%s: saturation %0d/%0d, expected %0d", kind, ing_sat_count, sat_inc_sum, expect_sat));
      checks += 2;
    end
    if (got.size() != want.size())
      fail($sformatf("%s: %0d pairs, expected %0d", kind, got.size(), want.size()));
    for (int i = 0; i < got.size() && i < want.size(); i++) begin
      if (got[i].sof !== want[i].sof || got[i].idx != want[i].idx)
        fail($sformatf(
             "%s: pair %0d sof/idx %0b/%0d, expected %0b/%0d",
             kind,
             i,
             got[i].sof,
             got[i].idx,
             want[i].sof,
             want[i].idx
             ));
      for (int lane = 0; lane < 4; lane++) begin
        if (got[i].value[lane] != want[i].value[lane])
          fail($sformatf(
               "%s: idx %0d lane %0d got %0d expected %0d",
               kind,
               want[i].idx,
               lane,
               got[i].value[lane],
               want[i].value[lane]
               ));
      end
      compared += 4;
    end
    if (edges_seen < edges_before(cycle - 24) || edges_seen > edges_before(cycle))
      fail($sformatf("%s: %0d edges seen, expected %0d", kind, edges_seen, edges_before(cycle)));
    jobs++;
    $display("ingress: job %0d %s bind %0d ts %0h pairs %0d gap %0d sat %0d", jobs, kind,
             expect_bind, frame_ts_seen, want.size(), expect_gap, expect_sat);
  endtask

  task automatic check_reset_outputs(input string where);
    if (ing_valid || ing_bind || ing_edge || ing_gap || ing_span_done || ing_sat_count != 0 ||
        ing_sat_inc != 0)
      fail($sformatf("outputs not at reset values %s", where));
    checks++;
  endtask

  // Reset in mid-frame, then arm for a strobe in the first cycle after it
  task automatic reset_mid_job();
    int start;
    start = cycle;
    seq_desc = '0;
    seq_desc[MRM_D_DC_EN_LSB] = 1'b1;
    seq_desc[MRM_D_DC_LOG2_LSB+:MRM_D_DC_LOG2_W] = 4'd4;
    strobe(cycle + 30, 1);
    got.delete();
    repeat (5) step();
    seq_arm <= 1'b1;
    while (cycle < start + 150) step();
    if (got.size() == 0) fail("no samples before the mid-frame reset");
    #0.3 rst_n = 1'b0;
    #0.1 check_reset_outputs("right after rst_n falls");
    seq_arm <= 1'b0;
    repeat (3) @(posedge clk);
    #0.1 check_reset_outputs("in reset");
    for (int c = 0; c < MaxCycles; c++) begin
      fs_plan[c] = 1'b0;
      valid_plan[c] = 1'b1;
      sample_fixed[c] = 1'b0;
    end
    cycle = 0;
    last_planned = 0;
    edges_seen = 0;
    got.delete();
    @(posedge clk);
    rst_n   <= 1'b1;
    seq_arm <= 1'b1;
    $display("ingress: reset in mid-frame after %0d cycles", 150);
  endtask

  // Samples of a frame are drawn when driven, so DC needs them ahead
  function automatic int sample_rec_pending(input int bind_at, input int n, input int lane);
    int c;
    c = bind_at + n / 2;
    if (!sample_fixed[c]) begin
      for (int l = 0; l < 4; l++) sample_rec[c][l] = random_adc();
      sample_fixed[c] = 1'b1;
    end
    return sample_rec[c][(n%2)*2+lane];
  endfunction

  bit sample_fixed[MaxCycles];

  initial begin
    int targets[$];
    void'($urandom(Seed));
    for (int c = 0; c < MaxCycles; c++) begin
      fs_plan[c] = 1'b0;
      valid_plan[c] = 1'b1;
      sample_fixed[c] = 1'b0;
    end
    errors = 0;
    compared = 0;
    jobs = 0;
    checks = 0;
    cycle = 0;
    edges_seen = 0;
    last_planned = 0;
    binds_seen = 0;
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_frame_start = 1'b0;
    adc_i0 = '0;
    adc_q0 = '0;
    adc_i1 = '0;
    adc_q1 = '0;
    seq_desc = '0;
    seq_arm = 1'b0;
    seq_end = 1'b0;
    sch_span_valid = 1'b0;
    sch_span_end = '0;
    // Release reset at a rising edge, so the next edge is cycle 0
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    $display("ingress: slice width %0d, strobe high out of reset", TS_SLICE_W);
    strobe(0, 3);
    run_job("first", 80, 1, 0, 300, -1, 0, 0);
    run_job("held strobe", -1, 2, 0, 600, -1, 0, 0);
    run_job("earliest at the edge", -1, 1, 1, 400, -1, 0, 0);
    run_job("earliest in the future", -1, 3, 2, 400, -1, 0, 0);
    run_job("earliest past, wrapped", -1, 1, 3, 400, -1, 0, 0);
    run_job("earliest never reached", -1, 1, 4, 400, -1, 0, 0);
    run_job("earliest just past", -1, 1, 5, 400, -1, 0, 0);
    run_job("gap in span", -1, 1, 0, 500, 137, 0, 0);
    run_job("gap at pair 0", -1, 1, 0, 500, 0, 0, 0);
    run_job("gap after span", -1, 1, 0, 200, -2, 0, 0);
    run_job("gap before span end known", -1, 1, 0, 60, 120, 150, 0);
    run_job("ended early", -1, 1, 0, 800, -1, 0, 150);

    $display("ingress: random jobs and slice carries");
    targets = '{8192, 16384, 32767, 49152, 65536};
    while (targets.size() != 0) begin
      int next;
      next = targets[0];
      if (cycle + 2600 < next) begin
        run_job("random", -1, $urandom_range(1, 3), $urandom_range(0, 2), $urandom_range(100, 1200),
                ($urandom_range(0, 3) == 0) ? $urandom_range(0, 300) : -1, 0, 0);
      end else begin
        while (cycle + 200 < next) step();
        run_job("carry", next, 1, 0, $urandom_range(100, 800), -1, 0, 0);
        void'(targets.pop_front());
      end
    end

    // Jobs ended at each of four cycles while their pairs flow
    for (int offset = 0; offset < 4; offset++) begin
      run_job($sformatf("ended early at %0d", 151 + offset), -1, 1, 0, 800, -1, 0, 151 + offset);
    end

    reset_mid_job();
    run_job("strobe in the first cycle after reset", 0, 2, 0, 300, -1, 0, 0);
    run_job("after reset", -1, 1, 0, 300, -1, 0, 0);

    repeat (20) step();
    if (edges_seen != edges_before(cycle)) fail("edge count differs at the end");
    $display("ingress: %0d edges", edges_seen);
    $display("ingress: %0d jobs, %0d samples compared, %0d checks, %0d errors", jobs, compared,
             checks, errors);
    if (errors == 0 && compared > 0 && jobs > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "ingress unit test failed");
    end
    $finish;
  end

endmodule
