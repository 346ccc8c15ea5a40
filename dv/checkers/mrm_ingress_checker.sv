// Ingress checker

module mrm_ingress_checker #(
    parameter int STREAM = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_arm,
    input logic        seq_end,
    input logic        ing_edge,
    input logic        ing_bind,
    input logic        ing_gap,
    input logic        ing_span_done,
    input logic [15:0] ing_sat_count,
    input logic [ 1:0] ing_sat_inc,
    input logic        ing_valid,
    input logic        ing_sof,
    input logic [19:0] ing_idx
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

  logic        bound_q;
  logic        gap_q;
  logic        started_q;
  logic [19:0] last_idx_q;
  logic        sat_quiet_q;

  // Track the job as seen at the ports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q    <= 1'b0;
      gap_q      <= 1'b0;
      started_q  <= 1'b0;
      last_idx_q <= '0;
      sat_quiet_q <= 1'b1;
    end else begin
      if (seq_end) sat_quiet_q <= 1'b1;
      else if (ing_bind) sat_quiet_q <= 1'b0;
      if (seq_end) begin
        bound_q   <= 1'b0;
        gap_q     <= 1'b0;
        started_q <= 1'b0;
      end else begin
        if (ing_bind) bound_q <= 1'b1;
        if (ing_gap) gap_q <= 1'b1;
        if (ing_valid) started_q <= 1'b1;
      end
      if (ing_valid) last_idx_q <= ing_idx;
    end
  end

  // Binding
  a_bind_on_edge :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_bind && STREAM == 0 |-> ing_edge)
  else $error("mrm_ingress %m: bind without an edge");

  a_bind_when_armed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_bind |-> $past(seq_arm))
  else $error("mrm_ingress %m: bind with no armed job");

  a_one_bind_per_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_bind |-> !bound_q)
  else $error("mrm_ingress %m: second bind in one job");

  // Gap and span
  a_gap_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_gap |-> (bound_q || (STREAM != 0 && $past(seq_arm))) && !gap_q)
  else $error("mrm_ingress %m: gap outside a job or twice");

  a_done_not_after_gap :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_span_done |-> !gap_q && !ing_gap)
  else $error("mrm_ingress %m: span done after a gap");

  a_sat_inc_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_sat_inc <= 2'd2)
  else $error("mrm_ingress %m: more than two saturated samples in a pair");

  // Saturation counts move together. ing_sat_count holds every ing_sat_inc
  // from the binding on, including that of the current cycle, so the copy
  // that the sequencer takes in the seq_end cycle matches the rise of
  // CNT_SAT. Nothing is added after the seq_end cycle until the next binding.
  logic [15:0] sat_count_q;
  logic [16:0] sat_sum;
  always_ff @(posedge clk) sat_count_q <= ing_sat_count;
  assign sat_sum = {1'b0, sat_count_q} + {15'd0, ing_sat_inc};

  a_sat_count_at_bind :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_bind |-> ing_sat_count == {14'd0, ing_sat_inc})
  else $error("mrm_ingress %m: saturation count %0d at the binding", ing_sat_count);

  a_sat_count_follows_inc :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !sat_quiet_q && !ing_bind |-> ing_sat_count == (sat_sum[16] ? 16'hFFFF : sat_sum[15:0]))
  else $error("mrm_ingress %m: saturation count %0d after %0d and %0d more", ing_sat_count,
              sat_count_q, ing_sat_inc);

  a_sat_quiet_after_end :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) sat_quiet_q |-> ing_sat_inc == 2'd0)
  else $error("mrm_ingress %m: %0d saturated samples counted after the job end", ing_sat_inc);

  a_sat_count_held_after_end :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      sat_quiet_q && !ing_bind |-> $stable(ing_sat_count))
  else $error("mrm_ingress %m: saturation count moved after the job end");

  // Sample bus
  a_sof_with_valid :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_sof |-> ing_valid && ing_idx == '0)
  else $error("mrm_ingress %m: sof without valid or at index %0d", ing_idx);

  a_first_pair_is_sof :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_valid && !started_q |-> ing_sof)
  else $error("mrm_ingress %m: job starts without sof");

  a_idx_continues :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_valid && !ing_sof && started_q |-> ing_idx == last_idx_q + 20'd2)
  else $error("mrm_ingress %m: index %0d after %0d", ing_idx, last_idx_q);

  a_valid_in_job :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ing_valid |-> bound_q)
  else $error("mrm_ingress %m: sample outside a job");

endmodule
