// First-path span pass checker

module mrm_fp_span_checker #(
    parameter int BEAT_W = 122,
    parameter int COUNT_W = 5,
    parameter int BEAT_COUNT_W = 5,
    parameter int READ_COUNT_W = 3,
    parameter int LAG_COUNT_W = 4,
    parameter int BEATS = 16,
    parameter int LAGS = 8,
    parameter int READS = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    abort,
    input logic                    scan_start,
    input logic                    scanning,
    input logic                    stream,
    input logic                    lag_seen,
    input logic                    rd_req,
    input logic                    issue,
    input logic                    push,
    input logic                    side_ready,
    input logic                    beat_ready,
    input logic                    lag_push,
    input logic                    lag_ready,
    input logic                    lag_valid,
    input logic [ LAG_COUNT_W-1:0] lags_reserved,
    input logic [ LAG_COUNT_W-1:0] lags_held,
    input logic [READ_COUNT_W-1:0] reads_out,
    input logic [BEAT_COUNT_W-1:0] reserved,
    input logic [BEAT_COUNT_W-1:0] beats_held,
    input logic [     COUNT_W-1:0] beats_last,
    input logic [     COUNT_W-1:0] lags_last,
    input logic                    span_valid,
    input logic                    span_ready,
    input logic                    span_first,
    input logic                    span_last,
    input logic                    span_end,
    input logic [      BEAT_W-1:0] span_word
);

  // Check nothing before the first clock edge that sees reset, because from
  // random initial state the flops hold random values until then
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  logic pop;
  int   beat_q;
  int   lag_q;
  int   ends_q;
  int   beats_seen_q;

  assign pop = span_valid && span_ready;

  // Count beats within the lag, lags and ends within the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= 0;
      lag_q        <= 0;
      ends_q       <= 0;
      beats_seen_q <= 0;
    end else if (abort || scan_start) begin
      beat_q       <= 0;
      lag_q        <= 0;
      ends_q       <= 0;
      beats_seen_q <= 0;
    end else if (pop) begin
      beats_seen_q <= beats_seen_q + 1;
      beat_q       <= span_last ? 0 : beat_q + 1;
      lag_q        <= span_last ? lag_q + 1 : lag_q;
      ends_q       <= ends_q + int'(span_end);
    end
  end

  // Reset closes the stream and the read port
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !span_valid && !rd_req)
  else $error("mrm_fp_span %m: stream or read open in reset");

  // Handshake: a beat waits for ready and does not change while it waits
  a_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || abort)
      span_valid && !span_ready |=> span_valid || $past(
      abort
  ))
  else $error("mrm_fp_span %m: beat withdrawn before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n || abort)
      span_valid && !span_ready |=> $past(
      abort
  ) || span_word == $past(
      span_word
  ))
  else $error("mrm_fp_span %m: beat changed while stalled");

  // Beats per lag: first opens the lag, last closes it after 2 D + 1 beats
  a_first_opens :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      pop |-> span_first == (beat_q == 0))
  else $error("mrm_fp_span %m: first flag at beat %0d of the lag", beat_q);

  a_last_closes :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      pop |-> span_last == (beat_q == int'(beats_last)))
  else $error("mrm_fp_span %m: last flag at beat %0d, expected at %0d", beat_q, beats_last);

  a_end_with_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      pop && span_end |-> span_last && lag_q == int'(lags_last))
  else $error("mrm_fp_span %m: end away from the last beat of the last lag");

  a_end_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(pop && ends_q != 0))
  else $error("mrm_fp_span %m: beat after the stream's end");

  // Beats follow the first path and the finished class sums
  a_beats_after_lag :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) issue |-> stream && lag_seen)
  else $error("mrm_fp_span %m: slot issued before the lag or the sums");

  a_no_read_in_scan :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(issue && scanning))
  else $error("mrm_fp_span %m: span slot during the scan");

  // Credits keep both FIFOs from overflowing
  a_side_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) issue |-> side_ready)
  else $error("mrm_fp_span %m: slot issued with the tag FIFO full");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) push |-> beat_ready)
  else $error("mrm_fp_span %m: beat pushed with the beat FIFO full");

  a_lag_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) lag_push |-> lag_ready)
  else $error("mrm_fp_span %m: lag word pushed with the lag FIFO full");

  // The lag word of a last beat waits at the head with it
  a_lag_with_last :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) span_valid && span_last |-> lag_valid)
  else $error("mrm_fp_span %m: last beat without its lag word");

  a_lags_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      int'(lags_reserved) <= LAGS && int'(lags_held) <= int'(lags_reserved))
  else $error("mrm_fp_span %m: %0d lags reserved, %0d held", lags_reserved, lags_held);

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      int'(reserved) <= BEATS && int'(beats_held) <= int'(reserved))
  else $error("mrm_fp_span %m: %0d beats reserved, %0d held", reserved, beats_held);

  a_reads_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) int'(reads_out) <= READS)
  else $error("mrm_fp_span %m: %0d reads in flight", reads_out);

  c_stall :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) span_valid && !span_ready);

  c_full :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) int'(beats_held) == BEATS);

  c_end :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) pop && span_end);

endmodule
