// Frozen job descriptor checker

module mrm_seq_desc_checker #(
    parameter int DESC_W = 1024,
    parameter int GEN_W  = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              seq_key_req,
    input logic              seq_rec_valid,
    input logic              dma_rec_ready,
    input logic [DESC_W-1:0] seq_desc,
    input logic [ GEN_W-1:0] seq_mf_gen,
    input logic [ GEN_W-1:0] seq_fp_gen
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

  logic frozen_q;

  // Open at the key request, close when the record is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frozen_q <= 1'b0;
    else if (seq_key_req) frozen_q <= 1'b1;
    else if (seq_rec_valid && dma_rec_ready) frozen_q <= 1'b0;
  end

  a_desc_frozen :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      frozen_q |-> $stable(seq_desc) && $stable(seq_mf_gen) && $stable(seq_fp_gen))
  else $error("mrm_seq %m: job descriptor or table generation changed during the job");

  a_key_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) frozen_q |-> !seq_key_req)
  else $error("mrm_seq %m: second key request within one job");

  c_frozen_handoff :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) frozen_q && seq_rec_valid && dma_rec_ready);

endmodule
