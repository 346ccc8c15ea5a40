// Derotator checker

module mrm_derot_checker #(
    parameter int LATENCY = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        ing_valid,
    input logic        ing_sof,
    input logic        rot_valid,
    input logic        rot_sof,
    input logic [19:0] rot_idx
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

  logic        started_q;
  logic [19:0] last_idx_q;
  int          in_flight_q;

  // Count pairs inside the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      last_idx_q  <= '0;
      in_flight_q <= 0;
    end else begin
      if (rot_valid) begin
        started_q  <= 1'b1;
        last_idx_q <= rot_idx;
      end
      in_flight_q <= in_flight_q + int'(ing_valid) - int'(rot_valid);
    end
  end

  a_pairs_conserved :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) in_flight_q >= 0 && in_flight_q <= LATENCY)
  else $error("mrm_derot %m: %0d pairs in flight", in_flight_q);

  a_sof_kept :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_valid && ing_sof |-> ##LATENCY rot_valid && rot_sof)
  else $error("mrm_derot %m: sof lost");

  a_sof_with_valid :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rot_sof |-> rot_valid && rot_idx == '0)
  else $error("mrm_derot %m: sof without valid or at index %0d", rot_idx);

  a_idx_continues :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      rot_valid && !rot_sof && started_q |-> rot_idx == last_idx_q + 20'd2)
  else $error("mrm_derot %m: index %0d after %0d", rot_idx, last_idx_q);

endmodule
