// Polarity sums unit testbench

`timescale 1ns / 1ps

module mrm_chk_pairs_tb;

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam int Entries = 1 << MRM_POLSUM_ADDR_W;
  localparam int CorrBase = MRM_POLSUM_CORR_BASE;
  localparam int CorrCentre = CorrBase + MRM_SPAN_REACH;
  localparam int Phases = MRM_CHK_LAGS / MRM_CHK_LANES;
  localparam int DoneBound = 4 + Phases * (MRM_SPAN_REACH + 1);
  localparam int QuietCycles = 2 * DoneBound;
  localparam int CycleLimit = 2_000_000;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  job_start;
  logic                                  job_end;
  logic [           MRM_D_SPACING_W-1:0] spacing;
  logic [         MRM_ALIAS_DEPTH_W-1:0] alias_depth;
  logic                                  in_valid;
  logic [                  MRM_EV_W-1:0] in_event;
  logic                                  done;
  logic [MRM_CORR_SUMS*MRM_POLSUM_W-1:0] corr_sums;
  logic [MRM_PAIR_SUMS*MRM_POLSUM_W-1:0] pair_sums;

  mrm_chk_pairs dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (job_start),
      .job_end    (job_end),
      .spacing    (spacing),
      .alias_depth(alias_depth),
      .in_valid   (in_valid),
      .in_event   (in_event),
      .done       (done),
      .corr_sums  (corr_sums),
      .pair_sums  (pair_sums)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int jobs_run = 0;
  int jobs_checked = 0;
  int sums_checked = 0;
  int cycle = 0;
  int burst_pct = 30;
  int worst_latency = 0;
  int ends_run = 0;
  int resets_run = 0;
  logic [MRM_POLSUM_W-1:0] expected[Entries];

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

  task automatic idle_inputs();
    job_start = 1'b0;
    job_end   = 1'b0;
    in_valid  = 1'b0;
    in_event  = '0;
  endtask

  // Random event with the used fields set
  task automatic drive_pulse(input int position, input bit neg, input bit checked, input bit last);
    in_valid = 1'b1;
    in_event = MRM_EV_W'({$urandom, $urandom});
    in_event[MRM_EV_POS_LSB+:MRM_IDX_W] = position[MRM_IDX_W-1:0];
    in_event[MRM_EV_NEG_LSB] = neg;
    in_event[MRM_EV_CHECKED_LSB] = checked;
    in_event[MRM_EV_LAST_LSB] = last;
  endtask

  // Compare the flat sum that the read address names, and for a
  // correlation sum also its mirror C(-d)
  function automatic logic [MRM_POLSUM_W-1:0] flat_sum(input int address);
    if (address < MRM_PAIR_SUMS) return pair_sums[address*MRM_POLSUM_W+:MRM_POLSUM_W];
    if (address >= CorrBase && address <= CorrBase + 2 * MRM_SPAN_REACH)
      return corr_sums[(address-CorrBase)*MRM_POLSUM_W+:MRM_POLSUM_W];
    return '0;
  endfunction

  task automatic read_check(input int address, input string label, input bit all_zero);
    logic [MRM_POLSUM_W-1:0] want;
    logic [MRM_POLSUM_W-1:0] want_mirror;
    logic [MRM_POLSUM_W-1:0] got_mirror;
    @(negedge clk);
    sums_checked++;
    want = all_zero ? '0 : expected[address];
    if (all_zero || address < CorrBase || address > CorrBase + 2 * MRM_SPAN_REACH) begin
      want_mirror = '0;
      got_mirror  = '0;
    end else begin
      want_mirror = expected[2*CorrCentre-address];
      got_mirror  = flat_sum(2 * CorrCentre - address);
    end
    check(flat_sum(address) == want, $sformatf(
          "%s: sum %0d is %0d, expected %0d",
          label,
          address,
          $signed(
              flat_sum(address)
          ),
          $signed(
              want
          )
          ));
    check(got_mirror == want_mirror, $sformatf(
          "%s: mirror of %0d is %0d, expected %0d",
          label,
          address,
          $signed(
              got_mirror
          ),
          $signed(
              want_mirror
          )
          ));
  endtask

  // Start at a random address, so that the first reads after done reach
  // every counter phase
  task automatic read_all(input string label, input bit all_zero);
    int first = $urandom_range(Entries - 1);
    for (int i = 0; i < Entries; i++) begin
      if (i > 0 && $urandom_range(3) == 0) @(negedge clk);
      read_check((first + i) % Entries, label, all_zero);
    end
  endtask

  // Hold reset for a few cycles. Either read or start the next job in the
  // first cycle after it.
  task automatic reset_pulse(input string label, input bit read_first);
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) begin
      @(negedge clk);
      check(!done && corr_sums == '0 && pair_sums == '0, $sformatf(
            "%s: output active in reset", label));
    end
    rst_n = 1'b1;
    if (read_first) begin
      read_check($urandom_range(Entries - 1), label, 1'b1);
      check(!done, $sformatf("%s: done after reset", label));
      read_all(label, 1'b1);
    end
  endtask

  task automatic run_job(input int fd);
    string label;
    string stop;
    int depth, code_spacing, pulses, stop_at, code, position, neg, checked, latency, gap;
    bit sent_last;
    code = $fscanf(fd, "%s %d %d %d %s %d", label, depth, code_spacing, pulses, stop, stop_at);
    jobs_run++;
    $display("pairs: job %0d %s, D %0d, spacing code %0d, %0d pulses, %s after %0d", jobs_run,
             label, depth, code_spacing, pulses, stop, stop_at);

    // Start, then scramble the job inputs, which only the start may use
    job_start   = 1'b1;
    spacing     = code_spacing[MRM_D_SPACING_W-1:0];
    alias_depth = depth[MRM_ALIAS_DEPTH_W-1:0];
    @(negedge clk);
    job_start   = 1'b0;
    spacing     = MRM_D_SPACING_W'($urandom);
    alias_depth = MRM_ALIAS_DEPTH_W'($urandom_range(MRM_ALIAS_DEPTH_MAX));
    check(!done, $sformatf("%s: done after the start", label));

    // Send pulses with bursts and gaps
    latency   = 0;
    sent_last = 1'b0;
    for (int p = 0; p < pulses; p++) begin
      code = $fscanf(fd, " p %h %d %d", position, neg, checked);
      if (code != 3) begin
        $display("ERROR: %s: pulse line %0d missing", label, p);
        errors++;
        return;
      end
      if (p >= stop_at) continue;
      drive_pulse(position, neg[0], checked[0], p == pulses - 1);
      @(negedge clk);
      in_valid = 1'b0;
      in_event = '0;
      check(!done, $sformatf("%s: done before the last pulse", label));
      sent_last = (p == pulses - 1);
      // Checked events come at most once every Phases cycles, as the checker
      // issues them, and unchecked ones as fast as every cycle
      if (checked[0])
        gap = ($urandom_range(99) < burst_pct) ? Phases - 1 : $urandom_range(Phases, 7);
      else gap = ($urandom_range(99) < burst_pct) ? 0 : $urandom_range(1, 5);
      if (!sent_last) repeat (gap) @(negedge clk);
    end

    if (stop == "done") begin
      logic [MRM_POLSUM_W-1:0] value;
      code = $fscanf(fd, " exp");
      for (int address = 0; address < Entries; address++) begin
        code = $fscanf(fd, " %h", value);
        expected[address] = value;
      end

      // Count the cycles from the last event to done
      latency = 1;
      while (!done && latency <= DoneBound + 4) begin
        @(negedge clk);
        latency++;
      end
      check(done, $sformatf("%s: no done %0d cycles after the last pulse", label, latency));
      check(latency <= DoneBound, $sformatf(
            "%s: done %0d cycles after the last pulse, bound %0d", label, latency, DoneBound));
      if (latency > worst_latency) worst_latency = latency;
      read_all(label, 1'b0);
      check(done, $sformatf("%s: done dropped before the job end", label));
      jobs_checked++;
      repeat ($urandom_range(2)) @(negedge clk);
      job_end = 1'b1;
      @(negedge clk);
      job_end = 1'b0;
      check(corr_sums == '0 && pair_sums == '0, $sformatf("%s: sums kept past the job end", label));
      check(!done, $sformatf("%s: done held after the job end", label));
    end else if (stop == "end") begin
      // End the job in mid-stream or while the history drains
      repeat ($urandom_range(3)) @(negedge clk);
      job_end = 1'b1;
      @(negedge clk);
      job_end = 1'b0;
      check(corr_sums == '0 && pair_sums == '0, $sformatf("%s: sums kept past the job end", label));
      ends_run++;
      if (ends_run % 2 == 1) begin
        for (int i = 0; i < QuietCycles; i++) begin
          check(!done, $sformatf("%s: done after the job end", label));
          @(negedge clk);
        end
      end
    end else begin
      resets_run++;
      reset_pulse(label, resets_run % 2 == 1);
    end
  endtask

  initial begin
    string path;
    string op;
    int fd, code, jobs_expected;
    idle_inputs();
    spacing = '0;
    alias_depth = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("ERROR: +vectors=<file> is required");
      $display("TEST FAILED");
      $finish;
    end
    void'($value$plusargs("burst_pct=%d", burst_pct));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $display("TEST FAILED");
      $finish;
    end
    jobs_expected = -1;
    forever begin
      code = $fscanf(fd, " %s", op);
      if (code != 1) break;
      if (op == "job") begin
        run_job(fd);
      end else if (op == "end") begin
        code = $fscanf(fd, " %d", jobs_expected);
        break;
      end else begin
        $display("ERROR: unknown vector line %s", op);
        errors++;
        break;
      end
    end
    $fclose(fd);
    repeat (4) @(negedge clk);

    check(jobs_expected == jobs_run, $sformatf(
          "ran %0d jobs, the file lists %0d", jobs_run, jobs_expected));
    check(sums_checked > 0, "no sum read back");
    $display("pairs: %0d jobs, %0d checked against the model, %0d reads, %0d checks, %0d errors",
             jobs_run, jobs_checked, sums_checked, checks, errors);
    $display("pairs: longest time from the last pulse to done %0d cycles, bound %0d",
             worst_latency, DoneBound);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
