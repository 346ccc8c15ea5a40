// Polarity sums checker

module mrm_chk_pairs_checker #(
    parameter int REACH      = 16,
    parameter int PAIRS      = 136,
    parameter int CORRS      = 33,
    parameter int SUM_W      = 16,
    parameter int PULSES_MAX = 16384,
    parameter int DEPTH_MAX  = 8,
    parameter int DEPTH_W    = 4,
    parameter int PHASES     = 4,
    // Done is high at the latest in the DONE_BOUND-th cycle after the cycle
    // of the last event: two input stages, the history entry, REACH drain
    // steps of PHASES cycles, the term load and the PHASES counter updates
    parameter int DONE_BOUND = 4 + PHASES * (REACH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_start,
    input logic                   job_end,
    input logic [    DEPTH_W-1:0] alias_depth,
    input logic                   in_valid,
    input logic                   in_last,
    input logic                   in_checked,
    input logic                   running_q,
    input logic                   take,
    input logic                   shift,
    input logic                   load,
    input logic                   busy_q,
    input logic                   last_phase,
    input logic                   hist_entry_valid,
    input logic                   hist_older_valid,
    input logic                   draining,
    input logic                   done,
    input logic [PAIRS*SUM_W-1:0] pair_sum,
    input logic [CORRS*SUM_W-1:0] corr_sum
);

  // Check nothing before the first clock edge that sees reset, because from
  // random initial state the design runs one cycle before it is reset
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  localparam int COUNT_W = $clog2(PULSES_MAX + 1) + 2;
  localparam int WAIT_W = $clog2(DONE_BOUND + 2);

  // Count pulses in and anchors out
  logic [COUNT_W-1:0] taken_q;
  logic [COUNT_W-1:0] anchored_q;
  logic               last_taken_q;
  logic [COUNT_W-1:0] checked_q;
  logic [ WAIT_W-1:0] wait_q;
  int                 since_checked_q;
  logic [COUNT_W-1:0] pending;

  assign pending = taken_q - anchored_q;

  // Count the cycles since the last checked event of the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_checked_q <= PHASES;
    end else if (job_start || job_end) begin
      since_checked_q <= PHASES;
    end else if (take && in_checked) begin
      since_checked_q <= 1;
    end else if (since_checked_q < PHASES) begin
      since_checked_q <= since_checked_q + 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q      <= '0;
      anchored_q   <= '0;
      last_taken_q <= 1'b0;
      checked_q    <= '0;
      wait_q       <= '0;
    end else if (job_start || job_end) begin
      taken_q      <= '0;
      anchored_q   <= '0;
      last_taken_q <= 1'b0;
      wait_q       <= '0;
      if (job_start) checked_q <= '0;
    end else begin
      if (take) taken_q <= taken_q + 1'b1;
      if (take && in_checked) checked_q <= checked_q + 1'b1;
      if (shift && hist_older_valid) anchored_q <= anchored_q + 1'b1;
      if (take && in_last) begin
        last_taken_q <= 1'b1;
        wait_q       <= WAIT_W'(1);
      end else if (wait_q != '0 && !done && wait_q <= WAIT_W'(DONE_BOUND)) begin
        wait_q <= wait_q + WAIT_W'(1);
      end
    end
  end

  // Reset quiets the outputs
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !done)
  else $error("mrm_chk_pairs %m: output active in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !$isunknown(done))
  else $error("mrm_chk_pairs %m: unknown control output");

  // Job inputs
  a_depth_legal :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) job_start |-> alias_depth <= DEPTH_W'(DEPTH_MAX))
  else
    $error("mrm_chk_pairs %m: alias depth %0d above %0d at the job start", alias_depth, DEPTH_MAX);

  a_event_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) in_valid |-> running_q && !job_start)
  else $error("mrm_chk_pairs %m: event outside a job");

  a_event_after_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) take |-> !last_taken_q)
  else $error("mrm_chk_pairs %m: event after the job's last pulse");

  // The checked pulses end the frame, so every checked anchor comes with
  // the arrival of a checked event, and those arrive at most once every
  // PHASES cycles, as the checker issues them
  a_checked_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) take && checked_q != '0 |-> in_checked)
  else $error("mrm_chk_pairs %m: unchecked event after a checked one");

  a_checked_pace :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) take && in_checked |-> since_checked_q >= PHASES)
  else $error("mrm_chk_pairs %m: checked events closer than %0d cycles", PHASES);

  // The counters take an anchor's terms before the next one loads
  a_anchor_pace :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) load |-> !busy_q || last_phase)
  else $error("mrm_chk_pairs %m: anchor loaded while the counters still take the last one");

  a_job_size :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) taken_q <= COUNT_W'(PULSES_MAX))
  else $error("mrm_chk_pairs %m: more than %0d pulses in a job", PULSES_MAX);

  // A pulse counts as anchored once it steps into the anchor slot. The
  // history holds at most REACH waiting pulses beside the two input stages,
  // and loses none.
  a_history_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pending <= COUNT_W'(REACH + 2))
  else $error("mrm_chk_pairs %m: %0d pulses wait in the history", pending);

  a_anchored_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) anchored_q <= taken_q)
  else $error("mrm_chk_pairs %m: more anchors than pulses");

  a_no_shift_idle :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) draining |-> last_taken_q)
  else $error("mrm_chk_pairs %m: history drained before the last pulse");

  a_entry_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) hist_entry_valid |-> running_q)
  else $error("mrm_chk_pairs %m: history holds a pulse outside a job");

  // Done comes within the bound, after every pulse has been anchored, and
  // holds to the next job
  a_done_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) wait_q >= WAIT_W'(DONE_BOUND) |-> done)
  else $error("mrm_chk_pairs %m: done not within %0d cycles of the last pulse", DONE_BOUND);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |-> last_taken_q && pending == 0 && !busy_q)
  else
    $error("mrm_chk_pairs %m: done with %0d pulses not anchored or an update in flight", pending);

  a_done_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done && !job_start && !job_end |=> done)
  else $error("mrm_chk_pairs %m: done dropped within the job");

  // Every sum is bounded by the checked pulses taken since the job start,
  // which the job size bounds, so none can wrap. C(0) equals their count at
  // done. The sums and this count stay after a job end until the next start.
  logic signed [SUM_W:0] count;
  logic        [SUM_W:0] n_sum;

  assign count = $signed(checked_q[SUM_W:0]);
  assign n_sum = {1'b0, corr_sum[(CORRS/2)*SUM_W+:SUM_W]};

  a_count_final :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) done |-> n_sum == checked_q[SUM_W:0])
  else $error("mrm_chk_pairs %m: C(0) of %0d at done, %0d checked pulses taken", n_sum, checked_q);

  a_start_clears :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) job_start |=> pair_sum == '0 && corr_sum == '0 && !done)
  else $error("mrm_chk_pairs %m: sums not cleared at the job start");

  for (genvar i = 0; i < PAIRS; i++) begin : g_pair_range
    logic signed [SUM_W:0] value;
    assign value = $signed({pair_sum[i*SUM_W+SUM_W-1], pair_sum[i*SUM_W+:SUM_W]});

    a_pair_range :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) value <= count && value >= -count)
    else $error("mrm_chk_pairs %m: pair sum %0d is %0d with %0d checked", i, value, count);
  end

  for (genvar i = 0; i < CORRS; i++) begin : g_corr_range
    logic signed [SUM_W:0] value;
    assign value = $signed({corr_sum[i*SUM_W+SUM_W-1], corr_sum[i*SUM_W+:SUM_W]});

    a_corr_range :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) value <= count && value >= -count)
    else $error("mrm_chk_pairs %m: correlation sum %0d is %0d with %0d checked", i, value, count);
  end

endmodule
