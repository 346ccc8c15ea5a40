// FIFO checker

module mrm_fifo_checker #(
    parameter DEPTH       = 16,
    parameter WIDTH       = 32,
    parameter ADDR_WIDTH  = $clog2(DEPTH),
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [COUNT_WIDTH-1:0] count,
    input logic [ ADDR_WIDTH-1:0] wr_ptr_q,
    input logic [ ADDR_WIDTH-1:0] rd_ptr_q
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

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reset closes both sides
  a_reset_closed :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !in_ready && !out_valid)
  else $error("mrm_fifo %m: handshake open in reset");

  // Occupancy
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(push && count == DEPTH))
  else $error("mrm_fifo %m: push when full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(pop && count == 0))
  else $error("mrm_fifo %m: pop when empty");

  a_count_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) count <= DEPTH)
  else $error("mrm_fifo %m: count %0d above depth", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !flush |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("mrm_fifo %m: count does not follow push and pop");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) flush |=> count == 0)
  else $error("mrm_fifo %m: count not zero after flush");

  // Pointers wrap at DEPTH, whether or not it is a power of two
  a_pointers_in_range :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      int'(wr_ptr_q) < DEPTH && int'(rd_ptr_q) < DEPTH)
  else
    $error("mrm_fifo %m: pointer past depth %0d, write %0d, read %0d", DEPTH, wr_ptr_q, rd_ptr_q);

  a_pointer_distance :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (int'(wr_ptr_q) - int'(rd_ptr_q) + DEPTH) % DEPTH == int'(count) % DEPTH)
  else
    $error("mrm_fifo %m: pointers %0d and %0d do not match count %0d", wr_ptr_q, rd_ptr_q, count);

  // Flow control
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $past(
      rst_n
  ) && !flush && count < DEPTH |-> in_ready)
  else $error("mrm_fifo %m: in_ready low with room");

  a_valid_has_data :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) out_valid |-> count != 0)
  else $error("mrm_fifo %m: out_valid with count zero");

  a_output_holds :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ))
  else $error("mrm_fifo %m: output changed while stalled");

endmodule
