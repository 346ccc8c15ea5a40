// First-path unit testbench

`timescale 1ns / 1ps

module mrm_fp_tb #(
    parameter int Lanes = 128
);

  `include "mrm_defs.vh"

  localparam int Wmax = 1024;
  localparam int RowW = $clog2(Wmax / Lanes);
  localparam int RowBits = Lanes * MRM_CIR_W;
  localparam int BudgetCycles = 450;
  localparam int JobTimeout = 20000;

  typedef struct {
    string name;
    int    window;
    bit    place;
    int    fp_shift;
    int    nf_log2;
    int    thr_factor;
    int    sb_span;
    longint thr_min;
    int    pk_log2;
    int    gen;
    int    rd_latency;
    int    reset_after;
    int    abort_in_fit;
    bit    keep_done;
    int    wb_gap;
  } job_t;

  logic                    clk;
  logic                    rst_n;
  logic [  MRM_DESC_W-1:0] seq_desc;
  logic                    seq_arm;
  logic                    seq_end;
  logic [   MRM_GEN_W-1:0] seq_fp_gen;
  logic                    ing_bind;
  logic                    reg_fp_tpl_we;
  logic [             3:0] reg_fp_tpl_idx;
  logic [             7:0] reg_fp_tpl_wdata;
  logic                    reg_fp_commit;
  logic [           127:0] fp_tpl;
  logic [   MRM_GEN_W-1:0] fp_gen_active;
  logic [   MRM_GEN_W-1:0] fp_gen_committed;
  logic                    fp_pending;
  logic                    fp_building;
  logic                    cor_wb_valid;
  logic [        RowW-1:0] cor_wb_row;
  logic [     RowBits-1:0] cor_wb_i;
  logic [     RowBits-1:0] cor_wb_q;
  logic                    cor_done;
  logic                    cor_rd_valid;
  logic                    cor_rd_tag;
  logic [        RowW-1:0] cor_rd_row;
  logic [     RowBits-1:0] cor_rd_i;
  logic [     RowBits-1:0] cor_rd_q;
  logic                    fp_rd_req;
  logic [        RowW-1:0] fp_rd_row;
  logic                    fp_place_valid;
  logic                    fp_place_found;
  logic [   MRM_LAG_W-1:0] fp_place_lag;
  logic                    fp_done;
  logic                    fp_no_path;
  logic [   MRM_LAG_W-1:0] fp_lag;
  logic [   MRM_Q10_W-1:0] fp_q10;
  logic [   MRM_LAG_W-1:0] fp_peak_lag;
  logic [MRM_ENERGY_W-1:0] fp_floor;
  logic [MRM_ENERGY_W-1:0] fp_thr;
  logic [ MRM_FP_ENERGY_W-1:0] fp_thr_full;
  logic                    fp_busy;
  logic                    fp_span_valid;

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
      .reg_fp_tpl_we   (reg_fp_tpl_we),
      .reg_fp_tpl_idx  (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata(reg_fp_tpl_wdata),
      .reg_fp_commit   (reg_fp_commit),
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
      .fp_span_ready   (1'b1),
      .fp_span_first   (),
      .fp_span_last    (),
      .fp_span_end     (),
      .fp_span_inside  (),
      .fp_span_x_i     (),
      .fp_span_x_q     (),
      .fp_span_tail    (),
      .fp_span_slope   ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CIRs of the current job: segment 1 (placement) and final
  int   seg1_i       [Wmax];
  int   seg1_q       [Wmax];
  int   final_i      [Wmax];
  int   final_q      [Wmax];
  int   shadow       [  16];
  int   active       [  16];
  int   pending      [  16];
  int   errors;
  int   cycle;
  int   worst_budget;
  int   worst_place;
  int   jobs_file;
  int   rd_latency;
  bit   serving;
  job_t cur;

  function automatic logic [MRM_DESC_W-1:0] make_desc(job_t j);
    logic [MRM_DESC_W-1:0] d;
    d = '0;
    d[MRM_D_PLACE_LSB] = j.place;
    d[MRM_D_NSEG_LSB+:MRM_D_NSEG_W] = j.place ? 2'd1 : 2'd0;
    d[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W] = j.window[MRM_D_WINDOW_W-1:0];
    d[MRM_D_FP_SHIFT_LSB+:MRM_D_FP_SHIFT_W] = j.fp_shift[3:0];
    d[MRM_D_NF_LOG2_LSB+:MRM_D_NF_LOG2_W] = j.nf_log2[3:0];
    d[MRM_D_THR_FACTOR_LSB+:MRM_D_THR_FACTOR_W] = j.thr_factor[7:0];
    d[MRM_D_SB_SPAN_LSB+:MRM_D_SB_SPAN_W] = j.sb_span[9:0];
    d[MRM_D_THR_MIN_LSB+:32] = j.thr_min[31:0];
    d[MRM_D_PK_LOG2_LSB+:MRM_D_PK_LOG2_W] = j.pk_log2[3:0];
    // Unused fields carry noise so that decoding mistakes show
    d[MRM_D_MF_SHIFT_LSB+:MRM_D_MF_SHIFT_W] = 4'($urandom);
    d[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W] = 16'($urandom);
    d[MRM_D_PK_LOG2_LSB+MRM_D_PK_LOG2_W+:10] = 10'($urandom);
    d[MRM_D_PLACE_LAG_LSB+:11] = 11'($urandom);
    return d;
  endfunction

  function automatic logic [RowBits-1:0] pack_row(ref int values[Wmax], input int row);
    logic [RowBits-1:0] r;
    for (int k = 0; k < Lanes; k++) r[k*MRM_CIR_W+:MRM_CIR_W] = values[row*Lanes+k][MRM_CIR_W-1:0];
    return r;
  endfunction

  // Correlator read port: fixed latency, with DMA answers in between
  logic [RowW-1:0] pending_row[$];
  int              pending_due[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    cor_rd_valid <= 1'b0;
    cor_rd_tag <= 1'b0;
    if (fp_rd_req) begin
      if (!serving) begin
        errors++;
        $display("  %s: read request before cor_done", cur.name);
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

  // Hold fp_busy over the final pass's reads. The sequencer admits the next
  // job when fp_busy falls, so fp_busy must stay high from the first row
  // request until the last row of the window has been returned.
  int rows_requested;
  int rows_returned;
  int busy_errors;

  always @(posedge clk) begin
    if (!serving) begin
      rows_requested <= 0;
      rows_returned  <= 0;
    end else begin
      if (fp_rd_req) rows_requested <= rows_requested + 1;
      if (cor_rd_valid && !cor_rd_tag) rows_returned <= rows_returned + 1;
      if (rows_requested > 0 && rows_returned < cur.window / Lanes && !fp_busy) begin
        errors++;
        busy_errors++;
        if (busy_errors <= 5) begin
          $display("  %s: fp_busy low with %0d of %0d rows returned", cur.name, rows_returned,
                   cur.window / Lanes);
        end
      end
    end
  end

  // Every job here leaves SPAN_EN clear, so no span beat may appear
  always @(posedge clk) begin
    if (rst_n && fp_span_valid) begin
      errors++;
      $display("  %s: span beat with SPAN_EN clear", cur.name);
    end
  end

  // CIR generators
  task automatic fill_noise(ref int ci[Wmax], ref int cq[Wmax], input int amplitude);
    for (int l = 0; l < Wmax; l++) begin
      ci[l] = (amplitude == 0) ? 0 : int'($urandom % (2 * amplitude + 1)) - amplitude;
      cq[l] = (amplitude == 0) ? 0 : int'($urandom % (2 * amplitude + 1)) - amplitude;
    end
  endtask

  task automatic add_path(ref int ci[Wmax], ref int cq[Wmax], input int lag, input int amplitude);
    int shape[5] = '{1, 6, 16, 6, 1};
    for (int d = -2; d <= 2; d++) begin
      int l;
      l = lag + d;
      if (l >= 0 && l < Wmax) begin
        ci[l] += amplitude * shape[d+2] / 16;
        cq[l] -= amplitude * shape[d+2] / 32;
      end
    end
  endtask

  task automatic add_shaped(ref int ci[Wmax], ref int cq[Wmax], input int lag, input int amplitude);
    for (int d = -3; d <= 3; d++) begin
      int l;
      int weight;
      l = lag + d;
      weight = 1 + $urandom % 16;
      if (l >= 0 && l < Wmax) begin
        ci[l] += amplitude / 16 * weight;
        cq[l] += amplitude / 64 * (int'($urandom % 5) - 2);
      end
    end
  endtask

  // Template writes and commit, as the register block drives them
  task automatic write_templates(int values[16]);
    for (int i = 0; i < 16; i++) begin
      reg_fp_tpl_we    <= 1'b1;
      reg_fp_tpl_idx   <= i[3:0];
      reg_fp_tpl_wdata <= values[i][7:0];
      @(posedge clk);
      if (!fp_pending) shadow[i] = values[i];
    end
    reg_fp_tpl_we <= 1'b0;
    @(posedge clk);
  endtask

  task automatic commit_templates();
    reg_fp_commit <= 1'b1;
    @(posedge clk);
    reg_fp_commit <= 1'b0;
    pending = shadow;
    @(posedge clk);
    if (!fp_building || !fp_pending) begin
      errors++;
      $display("  commit: BUILDING %0d PENDING %0d after commit", fp_building, fp_pending);
    end
    while (fp_building) @(posedge clk);
  endtask

  task automatic check_shadow(string where);
    for (int i = 0; i < 16; i++) begin
      if (int'($signed(fp_tpl[8*i+:8])) != shadow[i]) begin
        errors++;
        $display("  %s: fp_tpl[%0d] = %0d, expected %0d", where, i, $signed(fp_tpl[8*i+:8]),
                 shadow[i]);
      end
    end
  endtask

  // Write one CIR to the job file
  task automatic dump_cir(string label, ref int values[Wmax], input int window);
    $fwrite(jobs_file, "%s", label);
    for (int l = 0; l < window; l++) $fwrite(jobs_file, " %0d", values[l]);
    $fwrite(jobs_file, "\n");
  endtask

  // Run one job: optional placement rows, then the final pass. The job's
  // inputs and the unit's results go to the job file, where the model
  // supplies the expected values.
  task automatic run_job(job_t j);
    int waited;
    int start_cycle;
    int budget;
    bit swap_expected;
    bit place_seen;
    bit place_found;
    int place_lag;
    int fit_age;
    cur = j;
    rd_latency = j.rd_latency;
    swap_expected = fp_pending && (j.gen != int'(fp_gen_active));
    place_seen = 1'b0;
    place_found = 1'b0;
    place_lag = 0;
    seq_desc   <= make_desc(j);
    seq_fp_gen <= j.gen[3:0];
    @(posedge clk);
    seq_arm <= 1'b1;
    repeat (2) @(posedge clk);
    cor_done <= 1'b0;
    @(posedge clk);
    ing_bind <= 1'b1;
    @(posedge clk);
    ing_bind <= 1'b0;
    @(posedge clk);
    if (swap_expected) begin
      active = pending;
      if (fp_pending || int'(fp_gen_active) != j.gen) begin
        errors++;
        $display("  %s: no swap to generation %0d (active %0d, pending %0d)", j.name, j.gen,
                 fp_gen_active, fp_pending);
      end
    end

    $fwrite(jobs_file, "job %s %0d %0d %0d %0d %0d %0d %0d %0d\n", j.name, j.window, j.place,
            j.fp_shift, j.nf_log2, j.thr_factor, j.sb_span, j.thr_min, j.pk_log2);
    $fwrite(jobs_file, "tpl");
    for (int i = 0; i < 16; i++) $fwrite(jobs_file, " %0d", active[i]);
    $fwrite(jobs_file, "\n");
    if (j.place) begin
      dump_cir("seg1_i", seg1_i, j.window);
      dump_cir("seg1_q", seg1_q, j.window);
    end
    dump_cir("final_i", final_i, j.window);
    dump_cir("final_q", final_q, j.window);

    if (j.place) begin
      for (int r = 0; r < j.window / Lanes; r++) begin
        repeat (j.wb_gap >= 0 ? j.wb_gap : 63 + $urandom % 20) @(posedge clk);
        cor_wb_valid <= 1'b1;
        cor_wb_row   <= RowW'(r);
        cor_wb_i     <= pack_row(seg1_i, r);
        cor_wb_q     <= pack_row(seg1_q, r);
        @(posedge clk);
        cor_wb_valid <= 1'b0;
        cor_wb_i     <= {RowBits{1'bx}};
      end
      waited = 0;
      while (!fp_place_valid && waited < JobTimeout) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= JobTimeout) begin
        errors++;
        $display("  %s: no placement", j.name);
      end else begin
        place_seen  = 1'b1;
        place_found = fp_place_found;
        place_lag   = int'(fp_place_lag);
        if (waited > worst_place) worst_place = waited;
        $display("job %s: placement %0d at lag %0d, %0d cycles after the last row", j.name,
                 fp_place_found, fp_place_lag, waited);
      end
      repeat (20 + $urandom % 200) @(posedge clk);
    end
    $fwrite(jobs_file, "place %0d %0d %0d\n", place_seen, place_found, place_lag);

    // Final pass after cor_done
    cor_done <= 1'b1;
    serving = 1'b1;
    @(posedge clk);
    start_cycle = cycle;
    waited = 0;
    fit_age = -1;
    while (!fp_done && waited < JobTimeout) begin
      @(posedge clk);
      waited++;
      if (fit_age >= 0) fit_age++;
      if (dut.fit_start_q) fit_age = 0;
      if (j.abort_in_fit >= 0 && fit_age == j.abort_in_fit) begin
        // End the job while the fit runs, then expect silence
        seq_end <= 1'b1;
        @(posedge clk);
        seq_end  <= 1'b0;
        seq_arm  <= 1'b0;
        cor_done <= 1'b0;
        serving = 1'b0;
        repeat (100) begin
          @(posedge clk);
          if (fp_done || fp_busy || fp_rd_req || fp_place_valid) begin
            errors++;
            $display("  %s: output strobe after the job end", j.name);
          end
        end
        $fwrite(jobs_file, "abort %0d\n", fit_age);
        $display("job %s: ended %0d cycles into the fit", j.name, fit_age);
        return;
      end
      if (waited == j.reset_after) begin
        // Reset in the middle of the final pass
        rst_n <= 1'b0;
        seq_arm <= 1'b0;
        cor_done <= 1'b0;
        serving = 1'b0;
        @(posedge clk);
        pending_row = {};
        pending_due = {};
        @(posedge clk);
        if (fp_rd_req || fp_done || fp_place_valid || fp_busy || fp_pending || fp_building ||
            fp_gen_active != 0 || fp_gen_committed != 0 || fp_tpl != 0) begin
          errors++;
          $display("  %s: outputs not cleared in reset", j.name);
        end
        for (int i = 0; i < 16; i++) begin
          shadow[i]  = 0;
          active[i]  = 0;
          pending[i] = 0;
        end
        rst_n <= 1'b1;
        $fwrite(jobs_file, "reset %0d\n", waited);
        $display("job %s: reset %0d cycles into the final pass", j.name, waited);
        return;
      end
    end
    budget = cycle - start_cycle;
    if (j.abort_in_fit >= 0) begin
      errors++;
      $display("  %s: the job finished before its end in the fit", j.name);
    end
    if (waited >= JobTimeout) begin
      errors++;
      $display("  %s: no fp_done", j.name);
    end
    @(posedge clk);
    $fwrite(jobs_file, "result %0d %0d %0d %0d %0d %0d %0d\n", fp_no_path, fp_lag, $signed(fp_q10),
            fp_peak_lag, fp_floor, fp_thr, budget);
    if (fp_busy) begin
      errors++;
      $display("  %s: still busy after fp_done", j.name);
    end
    if (j.window == Wmax && budget > worst_budget) worst_budget = budget;
    $display("job %s: W %0d, %s, lag %0d, q10 %0d, peak %0d, floor %0d, thr %0d, %0d cycles",
             j.name, j.window, fp_no_path ? "NO_PATH" : "path", fp_lag, $signed(fp_q10),
             fp_peak_lag, fp_floor, fp_thr, budget);
    seq_end <= 1'b1;
    @(posedge clk);
    seq_end <= 1'b0;
    seq_arm <= 1'b0;
    // A kept cor_done overlaps the next arm by two cycles
    if (!j.keep_done) cor_done <= 1'b0;
    serving = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  function automatic job_t default_job(string name);
    job_t j;
    j.name = name;
    j.window = 1024;
    j.place = 0;
    j.fp_shift = 2;
    j.nf_log2 = 6;
    j.thr_factor = 64;
    j.sb_span = 100;
    j.thr_min = 5000;
    j.pk_log2 = 0;
    j.gen = int'(fp_gen_committed);
    j.rd_latency = 2;
    j.reset_after = -1;
    j.abort_in_fit = -1;
    j.keep_done = 0;
    j.wb_gap = -1;
    return j;
  endfunction

  initial begin
    job_t j;
    static int tpl_a[16] = '{-3, -10, 5, 40, 100, 40, 5, -10, 1, 4, 20, 60, 0, -60, -20, -4};
    static int tpl_b[16] = '{0, 0, 10, 60, 127, 60, 10, 0, -128, -128, -64, -32, 127, 127, 64, 32};
    static int tpl_c[16] = '{7, 7, 7, 7, 7, 7, 7, 7, 1, 1, 1, 1, 1, 1, 1, 1};
    static int tpl_ship[16] = '{0, 0, 0, -62, 124, -62, 0, 0, 0, 0, 0, -31, 0, 31, 0, 0};
    static int tpl_edge[16] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    string jobs_path;
    int check_status;
    errors = 0;
    busy_errors = 0;
    cycle = 0;
    worst_budget = 0;
    worst_place = 0;
    serving = 1'b0;
    if (!$value$plusargs("jobs=%s", jobs_path)) jobs_path = "build/sim/fp_unit/jobs.txt";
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
    reg_fp_tpl_we = 1'b0;
    reg_fp_tpl_idx = '0;
    reg_fp_tpl_wdata = '0;
    reg_fp_commit = 1'b0;
    cor_wb_valid = 1'b0;
    cor_wb_row = '0;
    cor_done = 1'b0;
    rd_latency = 2;
    for (int i = 0; i < 16; i++) begin
      shadow[i]  = 0;
      active[i]  = 0;
      pending[i] = 0;
    end
    void'($urandom(32'd11));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (fp_gen_active != 0 || fp_gen_committed != 0 || fp_pending || fp_building) begin
      errors++;
      $display("  reset: generations or flags not cleared");
    end
    check_shadow("reset");

    // All-zero CIR on generation 0 templates
    fill_noise(final_i, final_q, 0);
    j = default_job("all_zero");
    run_job(j);

    // Clear peak with an earlier leading edge, zero templates give f = 0
    fill_noise(final_i, final_q, 300);
    add_path(final_i, final_q, 400, 60000);
    add_path(final_i, final_q, 370, 9000);
    j = default_job("edge_zero_templates");
    run_job(j);

    // Commit templates A; the next job needs generation 1 and swaps at its bind
    write_templates(tpl_a);
    check_shadow("after writes");
    commit_templates();
    if (fp_gen_committed != 1 || fp_gen_active != 0 || !fp_pending) begin
      errors++;
      $display("  commit: committed %0d active %0d pending %0d", fp_gen_committed, fp_gen_active,
               fp_pending);
    end

    // Writes while the committed set waits are dropped
    write_templates(tpl_c);
    check_shadow("writes while pending");

    j = default_job("edge_templates_a");
    j.gen = 1;
    run_job(j);

    // Commit B, but run a job that was pushed before it: no swap
    write_templates(tpl_b);
    commit_templates();
    fill_noise(final_i, final_q, 200);
    add_path(final_i, final_q, 700, 40000);
    add_path(final_i, final_q, 650, 15000);
    j = default_job("old_generation");
    j.gen = 1;
    j.sb_span = 60;
    run_job(j);
    if (fp_gen_active != 1 || !fp_pending) begin
      errors++;
      $display("  old_generation: swapped although the job needed generation 1");
    end

    // Now the job that needs generation 2
    j = default_job("templates_b");
    j.gen = 2;
    j.rd_latency = 4;
    run_job(j);

    // Previous-segment placement, then a final pass
    fill_noise(seg1_i, seg1_q, 200);
    add_path(seg1_i, seg1_q, 500, 30000);
    add_path(seg1_i, seg1_q, 480, 12000);
    fill_noise(final_i, final_q, 250);
    add_path(final_i, final_q, 505, 50000);
    add_path(final_i, final_q, 482, 20000);
    j = default_job("placement");
    j.place = 1;
    j.gen = 2;
    run_job(j);

    // Placement with nothing over the threshold
    fill_noise(seg1_i, seg1_q, 0);
    j = default_job("placement_no_path");
    j.place = 1;
    j.window = 512;
    j.gen = 2;
    run_job(j);

    // Leading edge near lag 0 and peak near the window end, small window
    fill_noise(final_i, final_q, 100);
    add_path(final_i, final_q, 1, 20000);
    j = default_job("edge_at_zero");
    j.window = 256;
    j.nf_log2 = 3;
    j.thr_min = 1000000;
    run_job(j);
    fill_noise(final_i, final_q, 100);
    add_path(final_i, final_q, 255, 30000);
    add_path(final_i, final_q, 600, 60000);
    j = default_job("edge_at_window_end");
    j.window = 256;
    j.sb_span = 3;
    j.rd_latency = 1;
    run_job(j);

    // Clamped amplitudes and a saturated threshold
    fill_noise(final_i, final_q, 30000000);
    j = default_job("clamp_saturate");
    j.fp_shift = 0;
    j.thr_factor = 255;
    run_job(j);

    // cor_done left high into the next arm
    j = default_job("done_kept");
    j.keep_done = 1;
    run_job(j);
    fill_noise(final_i, final_q, 300);
    add_path(final_i, final_q, 123, 50000);
    j = default_job("after_kept_done");
    run_job(j);

    // Equal peaks: the earliest wins
    fill_noise(final_i, final_q, 10);
    final_i[300] = 40000;
    final_i[800] = -40000;
    j = default_job("equal_peaks");
    j.sb_span = 0;
    run_job(j);

    // Random CIRs and parameters on fixed seeds
    for (int n = 0; n < 12; n++) begin
      fill_noise(final_i, final_q, 50 + $urandom % 3000);
      for (int p = 0; p < 1 + $urandom % 4; p++)
      add_path(final_i, final_q, $urandom % 1024, 1000 + $urandom % 300000);
      fill_noise(seg1_i, seg1_q, 50 + $urandom % 3000);
      add_path(seg1_i, seg1_q, $urandom % 1024, 1000 + $urandom % 300000);
      j = default_job($sformatf("random_%0d", n));
      j.window = 256 + 128 * ($urandom % 7);
      j.place = 1'($urandom % 2);
      j.fp_shift = $urandom % 11;
      j.nf_log2 = 3 + $urandom % 6;
      j.thr_factor = $urandom % 256;
      j.sb_span = $urandom % 1024;
      j.thr_min = longint'($urandom % 100000);
      j.pk_log2 = ($urandom % 2) ? 0 : $urandom % 16;
      j.gen = int'(fp_gen_committed);
      j.rd_latency = 1 + $urandom % 4;
      if (n == 6) begin
        int tpl_r[16];
        for (int i = 0; i < 16; i++) tpl_r[i] = int'($urandom % 256) - 128;
        write_templates(tpl_r);
        commit_templates();
        j.gen = int'(fp_gen_committed);
      end
      run_job(j);
    end

    // Reset in mid-pass, then a job armed in the first cycle after it
    fill_noise(final_i, final_q, 500);
    add_path(final_i, final_q, 900, 80000);
    j = default_job("reset_mid_pass");
    j.reset_after = 100 + $urandom % 150;
    run_job(j);
    j = default_job("after_reset");
    j.gen = 0;
    run_job(j);

    // Reset while the tables are being built
    write_templates(tpl_b);
    reg_fp_commit <= 1'b1;
    @(posedge clk);
    reg_fp_commit <= 1'b0;
    repeat (20) @(posedge clk);
    if (!fp_building) begin
      errors++;
      $display("  reset_in_build: not building 20 cycles after the commit");
    end
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 16; i++) begin
      shadow[i]  = 0;
      active[i]  = 0;
      pending[i] = 0;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (fp_building || fp_pending || fp_gen_active != 0 || fp_gen_committed != 0 || fp_tpl != 0)
    begin
      errors++;
      $display("  reset_in_build: template state not cleared");
    end
    fill_noise(final_i, final_q, 300);
    add_shaped(final_i, final_q, 444, 90000);
    j = default_job("after_build_reset");
    j.gen = 0;
    run_job(j);

    // Fractional fits with a shaped template pair
    write_templates(tpl_a);
    commit_templates();
    for (int n = 0; n < 10; n++) begin
      fill_noise(final_i, final_q, 100 + $urandom % 400);
      add_shaped(final_i, final_q, 20 + $urandom % 980, 20000 + $urandom % 200000);
      j = default_job($sformatf("fraction_%0d", n));
      j.sb_span = 2 + $urandom % 6;
      j.thr_factor = 16 + $urandom % 200;
      j.gen = int'(fp_gen_committed);
      run_job(j);
    end

    // Job ends in the fit's products and in its divider, then a clean job
    fill_noise(final_i, final_q, 300);
    add_shaped(final_i, final_q, 333, 70000);
    j = default_job("end_in_products");
    j.gen = int'(fp_gen_committed);
    j.abort_in_fit = 20;
    run_job(j);
    j = default_job("end_in_divider");
    j.gen = int'(fp_gen_committed);
    j.abort_in_fit = 40;
    run_job(j);
    j = default_job("after_end_in_fit");
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Shipped parabola templates: the peak term, edges near the window ends
    // and leading edges in a later block than the search-back start
    write_templates(tpl_ship);
    commit_templates();
    fill_noise(final_i, final_q, 200);
    add_path(final_i, final_q, 600, 120000);
    add_path(final_i, final_q, 560, 30000);
    j = default_job("peak_term");
    j.pk_log2 = 3;
    j.sb_span = 200;
    j.gen = int'(fp_gen_committed);
    run_job(j);
    j = default_job("peak_term_off");
    j.sb_span = 200;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // A strong path just below the search-back start, in the start's block
    fill_noise(final_i, final_q, 150);
    add_path(final_i, final_q, 290, 90000);
    add_path(final_i, final_q, 400, 150000);
    j = default_job("edge_below_start");
    j.sb_span = 107;
    j.thr_min = 2000000;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // A weak path several blocks ahead of the peak
    fill_noise(final_i, final_q, 150);
    add_path(final_i, final_q, 700, 200000);
    add_path(final_i, final_q, 450, 40000);
    add_path(final_i, final_q, 300, 8000);
    j = default_job("edge_blocks_ahead");
    j.sb_span = 900;
    j.pk_log2 = 6;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Leading edge at lag 0 and at the last lag, with every tap in use
    for (int i = 0; i < 16; i++) tpl_edge[i] = (i < 8) ? 20 + 3 * i : 50 - 11 * (i - 8);
    write_templates(tpl_edge);
    commit_templates();
    fill_noise(final_i, final_q, 50);
    add_path(final_i, final_q, 0, 80000);
    j = default_job("edge_first_lag");
    j.window = 256;
    j.nf_log2 = 3;
    j.thr_min = 300000;
    j.gen = int'(fp_gen_committed);
    run_job(j);
    fill_noise(final_i, final_q, 50);
    final_i[511] = 60000;
    final_q[511] = -45000;
    j = default_job("edge_last_lag");
    j.window = 512;
    j.sb_span = 0;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Templates that do not sum to zero, where the sign of Q(0) shows: with
    // e[A] = THR + 1 and e[A - 1] = THR - 1 the fraction is -512, not -1024
    for (int i = 0; i < 16; i++) tpl_edge[i] = 0;
    tpl_edge[3]  = -127;
    tpl_edge[4]  = 127;
    tpl_edge[12] = -127;
    write_templates(tpl_edge);
    commit_templates();
    fill_noise(final_i, final_q, 0);
    final_i[499] = 2;
    final_q[499] = 2;
    final_i[500] = 3;
    final_q[500] = 1;
    j = default_job("initial_term");
    j.fp_shift = 0;
    j.thr_min = 9;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Saturated fractions at both ends of the FP_Q10 range
    for (int i = 0; i < 16; i++) tpl_edge[i] = 0;
    tpl_edge[4]  = 1;
    tpl_edge[12] = -127;
    write_templates(tpl_edge);
    commit_templates();
    fill_noise(final_i, final_q, 40);
    final_i[0] = 70000;
    final_q[0] = 20000;
    j = default_job("fraction_low_end");
    j.sb_span = 0;
    j.gen = int'(fp_gen_committed);
    run_job(j);
    tpl_edge[12] = 127;
    write_templates(tpl_edge);
    commit_templates();
    fill_noise(final_i, final_q, 40);
    final_i[1023] = -70000;
    final_q[1023] = 20000;
    j = default_job("fraction_high_end");
    j.sb_span = 0;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Large energies: a 36-bit threshold and floor above 2^32
    fill_noise(final_i, final_q, 80000);
    add_path(final_i, final_q, 800, 2000000);
    j = default_job("wide_energy");
    j.fp_shift = 0;
    j.nf_log2 = 8;
    j.thr_factor = 20;
    j.pk_log2 = 1;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Random crossings over FP_SHIFT, PK_LOG2 and placement
    write_templates(tpl_ship);
    commit_templates();
    for (int n = 0; n < 16; n++) begin
      fill_noise(final_i, final_q, 20 + $urandom % 2000);
      for (int p = 0; p < 1 + $urandom % 3; p++)
      add_shaped(final_i, final_q, 10 + $urandom % 1000, 2000 + $urandom % 400000);
      fill_noise(seg1_i, seg1_q, 20 + $urandom % 2000);
      add_shaped(seg1_i, seg1_q, 10 + $urandom % 1000, 2000 + $urandom % 400000);
      j = default_job($sformatf("crossing_%0d", n));
      j.place = 1'($urandom % 2);
      j.fp_shift = $urandom % 11;
      j.nf_log2 = 3 + $urandom % 6;
      j.thr_factor = 16 + $urandom % 240;
      j.sb_span = $urandom % 1024;
      j.pk_log2 = $urandom % 16;
      j.thr_min = longint'($urandom % 2000);
      j.gen = int'(fp_gen_committed);
      j.rd_latency = 1 + $urandom % 4;
      run_job(j);
    end

    // Send segment 1's rows at the row buffer's full rate, so each row loads
    // in the cycle that the last group of the row before it leaves
    fill_noise(seg1_i, seg1_q, 400);
    add_shaped(seg1_i, seg1_q, 600, 150000);
    add_shaped(seg1_i, seg1_q, 570, 30000);
    fill_noise(final_i, final_q, 400);
    add_shaped(final_i, final_q, 610, 150000);
    j = default_job("placement_full_rate");
    j.place = 1;
    j.wb_gap = Lanes / 4 - 1;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    // Keep THR_MIN unsigned with its top bit set
    fill_noise(final_i, final_q, 20000);
    add_path(final_i, final_q, 640, 2000000);
    j = default_job("thr_min_top_bit");
    j.fp_shift = 0;
    j.thr_factor = 16;
    j.thr_min = 64'h9000_0000;
    j.gen = int'(fp_gen_committed);
    run_job(j);

    $display("fp busy: %0d cycles low while rows of a final pass remained", busy_errors);
    $display("fp placement: worst %0d cycles from the last row to fp_place_valid", worst_place);
    $display("fp final pass at W = 1,024: worst %0d cycles from cor_done to fp_done (target %0d)",
             worst_budget, BudgetCycles);
    if (worst_budget > BudgetCycles) begin
      errors++;
      $display("  budget missed");
    end
    // Compare the job file with the model, which prints the verdict
    $fwrite(jobs_file, "end %0d\n", errors);
    $fclose(jobs_file);
    $display("fp unit: %0d testbench errors, comparing %s with the model", errors, jobs_path);
    $fflush();
    check_status = $system($sformatf("python3 dv/units/fp/check_jobs.py %s", jobs_path));
    if (check_status != 0) $display("TEST FAILED: model check exit status %0d", check_status);
    $finish;
  end

endmodule
