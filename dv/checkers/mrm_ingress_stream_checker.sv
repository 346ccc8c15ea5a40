// Stream front end checker

module mrm_ingress_stream_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s_axis_tvalid,
    input logic       s_axis_tready,
    input logic       s_axis_tuser,
    input logic       s_axis_tlast,
    input logic       seq_arm,
    input logic       seq_end,
    input logic       ing_bind,
    input logic       ing_gap,
    input logic       bound_q,
    input logic       stop_q,
    input logic       drain_q,
    input logic       push_s2,
    input logic [2:0] push_count_s2,
    input logic [3:0] buf_count_q,
    input logic [3:0] buf_base
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  localparam int BufDepth = 8;

  logic take;
  assign take = s_axis_tvalid && s_axis_tready;

  // Port handshake
  a_ready_needs_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) s_axis_tready |-> seq_arm || drain_q)
  else $error("mrm_ingress_stream %m: ready with no armed job and no capture to drop");

  a_one_beat_per_two_cycles :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) take |=> !s_axis_tready)
  else $error("mrm_ingress_stream %m: two beats in consecutive cycles");

  a_ready_in_span :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_arm && bound_q && !stop_q && !seq_end && $past(seq_arm) && !$past(take) |-> s_axis_tready)
  else $error("mrm_ingress_stream %m: ready low inside an armed span");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("mrm_ingress_stream %m: TVALID dropped before its handshake");

  // Elastic buffer
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      push_s2 |-> 32'(buf_base) + 32'(push_count_s2) <= BufDepth)
  else $error("mrm_ingress_stream %m: buffer overflow, %0d + %0d", buf_base, push_count_s2);

  a_buffer_count :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) buf_count_q <= 4'(BufDepth))
  else $error("mrm_ingress_stream %m: buffer count %0d", buf_count_q);

  // Job events
  a_bind_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_bind |-> $past(!bound_q))
  else $error("mrm_ingress_stream %m: second bind");

  a_gap_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_gap |=> !ing_gap)
  else $error("mrm_ingress_stream %m: gap held for two cycles");

endmodule
