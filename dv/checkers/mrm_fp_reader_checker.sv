// First-path row reader checker

module mrm_fp_reader_checker (
    input logic clk,
    input logic rst_n,
    input logic rd_req,
    input logic row_load,
    input logic row_busy,
    input logic last_group,
    input logic outstanding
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

  // One read at a time
  a_one_read :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) rd_req |-> !outstanding)
  else $error("mrm_fp_reader %m: second row read while one is outstanding");

  // A row never lands on a row still being digested
  a_row_free :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) row_load && row_busy |-> last_group)
  else $error("mrm_fp_reader %m: row loaded over a busy row buffer");

  // No request in a load cycle
  a_no_request_at_load :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(rd_req && row_load))
  else $error("mrm_fp_reader %m: row read requested in the cycle a row was taken");

  c_read_back_to_back :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) row_load && row_busy);

endmodule
