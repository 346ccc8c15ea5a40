// Alias engine checker

module mrm_chk_alias_checker #(
    parameter int DEPTH_W  = 4,
    parameter int COUNT_W  = 16,
    parameter int LEN_W    = 5,
    parameter int CORRS    = 33,
    parameter int PAIRS    = 136,
    parameter int SUM_W    = 16,
    parameter int RING     = 8,
    parameter int RING_W   = 3,
    parameter int HOLDS    = 3,
    parameter int HOLD_W   = 2,
    // A lag held in the engine reaches the output within this many cycles
    // while the stream waits: three lags in the passes at D = 8, 34 steps
    // each, and the two pass latencies
    parameter int PROGRESS = 400
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   abort,
    input logic                   job_q,
    input logic [    COUNT_W-1:0] count,
    input logic [      LEN_W-1:0] count_len,
    input logic [CORRS*SUM_W-1:0] corr_sums,
    input logic [PAIRS*SUM_W-1:0] pair_sums,
    input logic [    DEPTH_W-1:0] alias_depth,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic                   in_first,
    input logic                   in_last,
    input logic [       RING_W:0] lags_held,
    input logic [            1:0] x_full_q,
    input logic                   in_buffer,
    input logic [       HOLD_W:0] holds_used_q,
    input logic [      HOLDS-1:0] hold_ready_q,
    input logic                   side_go,
    input logic                   side_last,
    input logic                   form_go,
    input logic                   form_last,
    input logic                   out_valid,
    input logic                   out_last
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  wire take = in_valid && in_ready;

  // Count beats of the lag being taken, to check the framing
  logic [DEPTH_W:0] beat_q;
  logic [DEPTH_W-1:0] depth_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      depth_q <= '0;
    end else begin
      if (start) depth_q <= (alias_depth > 8) ? DEPTH_W'(8) : alias_depth;
      if (start || abort) beat_q <= '0;
      else if (take) beat_q <= in_last ? '0 : beat_q + 1'b1;
    end
  end

  // Job values: N matches its bit length, and no sum exceeds N, which the
  // engine's term widths rely on
  function automatic bit sums_within(logic [CORRS*SUM_W-1:0] corr, logic [PAIRS*SUM_W-1:0] pair,
                                     logic [COUNT_W-1:0] limit);
    int value;
    for (int e = 0; e < CORRS + PAIRS; e++) begin
      value = (e < CORRS) ? int'($signed(corr[e*SUM_W+:SUM_W])) :
          int'($signed(pair[(e-CORRS)*SUM_W+:SUM_W]));
      if (value > int'(limit) || value < -int'(limit)) return 0;
    end
    return 1;
  endfunction

  function automatic int bit_length(logic [COUNT_W-1:0] value);
    for (int b = COUNT_W - 1; b >= 0; b--) if (value[b]) return b + 1;
    return 0;
  endfunction

  mrm_chk_alias_length :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> 32'(count_len) == bit_length(
      count
  ) && count != 0)
  else $error("%m: count_len %0d is not the bit length of N %0d", count_len, count);

  mrm_chk_alias_sums_bound :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> sums_within(
      corr_sums, pair_sums, count
  ))
  else $error("%m: a polarity sum exceeds N");

  // Stream: no beat before a start, FIRST on the first beat, LAST on beat 2 D
  mrm_chk_alias_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> job_q)
  else $error("%m: ready without a job");

  mrm_chk_alias_first :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> in_first == (beat_q == 0))
  else $error("%m: FIRST on beat %0d", beat_q);

  mrm_chk_alias_last :
  assert property (@(posedge clk) disable iff (!rst_n) take |->
                   in_last == (beat_q == {depth_q, 1'b0}))
  else $error("%m: LAST on beat %0d at D %0d", beat_q, depth_q);

  mrm_chk_alias_stable :
  assert property (@(posedge clk) disable iff (!rst_n || start || abort || !job_q)
                   in_valid && !in_ready |=> in_valid)
  else $error("%m: valid withdrawn before the beat was taken");

  // Buffers: never written while full, never overfilled
  mrm_chk_alias_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !x_full_q[in_buffer])
  else $error("%m: beat taken into a full amplitude buffer");

  mrm_chk_alias_ring :
  assert property (@(posedge clk) disable iff (!rst_n) int'(lags_held) <= RING)
  else $error("%m: %0d lags held in a ring of %0d", lags_held, RING);

  mrm_chk_alias_holds :
  assert property (@(posedge clk) disable iff (!rst_n) int'(holds_used_q) <= HOLDS)
  else $error("%m: %0d holds in use of %0d", holds_used_q, HOLDS);

  mrm_chk_alias_side_start :
  assert property (@(posedge clk) disable iff (!rst_n) side_go |-> int'(holds_used_q) < HOLDS
                   || form_last)
  else $error("%m: sidelobe pass started with every hold in use");

  mrm_chk_alias_form_start :
  assert property (@(posedge clk) disable iff (!rst_n) form_go |-> hold_ready_q != '0)
  else $error("%m: form pass started on no finished hold");

  // Results: in order, one per lag taken, none after an abort
  mrm_chk_alias_held :
  assert property (@(posedge clk) disable iff (!rst_n || start || abort) out_valid |-> $past(
      lags_held
  ) != 0)
  else $error("%m: result with no lag held");

  mrm_chk_alias_flush :
  assert property (@(posedge clk) disable iff (!rst_n) start || abort |=> !out_valid)
  else $error("%m: result in the cycle after a start or abort");

  mrm_chk_alias_last_out :
  assert property (@(posedge clk) disable iff (!rst_n) out_last |-> out_valid)
  else $error("%m: out_last without out_valid");

  // Progress: a held lag leaves within the bound
  int unsigned quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet_q <= 0;
    else if (start || abort || out_valid || lags_held == 0) quiet_q <= 0;
    else quiet_q <= quiet_q + 1;
  end

  mrm_chk_alias_progress :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q < PROGRESS)
  else $error("%m: no result for %0d cycles with %0d lags held", quiet_q, lags_held);

  // Buffer and hold turnover is reached
  cover property (@(posedge clk) disable iff (!rst_n) x_full_q == 2'b11 && in_valid);
  cover property (@(posedge clk) disable iff (!rst_n) int'(holds_used_q) == HOLDS);
  cover property (@(posedge clk) disable iff (!rst_n) side_last && side_go);
  cover property (@(posedge clk) disable iff (!rst_n) form_last && form_go);

endmodule
