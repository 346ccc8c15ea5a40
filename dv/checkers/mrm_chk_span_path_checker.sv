// Span path checker

module mrm_chk_span_path_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic result_valid,
    input logic queue_ready,
    input logic alias_valid,
    input logic alias_start,
    input logic started_q,
    input logic fp_span_valid,
    input logic fp_span_ready,
    input logic sink_q
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // The queue holds a whole job's results, so it never refuses one of a
  // running job. A job start or end flushes it and refuses the push.
  a_queue_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) result_valid && !flush |-> queue_ready)
  else $error("mrm_chk_span_path %m: alias result with the queue full");

  // A result offered in the flush cycle is dropped, and none reaches the next job
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      flush |-> !(result_valid && queue_ready) ##1 (!result_valid && !alias_valid))
  else $error("mrm_chk_span_path %m: alias result kept across a job start or end");

  a_start_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) alias_start |-> !started_q)
  else $error("mrm_chk_span_path %m: alias engine started twice in a job");

  // Beats are taken only once the engine runs or while they are dropped
  a_beats_after_start :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      fp_span_valid && fp_span_ready |-> started_q || sink_q)
  else $error("mrm_chk_span_path %m: span beat taken before the alias engine started");

endmodule
