// RAM wrapper checker

module mrm_ram_checker #(
    parameter int DEPTH      = 64,
    parameter int WIDTH      = 32,
    parameter int ADDR_WIDTH = $clog2(DEPTH),
    parameter int HAS_RESET  = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic [     WIDTH-1:0] wr_data,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic [     WIDTH-1:0] rd_data,
    input logic                  forward
);

  // Wait for a reset edge where the wrapper has one. The single-port wrapper
  // has none, so its checks start after the first two edges, which can still
  // see the random initial state of the logic around it.
  logic       reset_seen = 1'b0;
  logic [1:0] edges = 2'd0;
  logic       checking;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (edges != 2'd2) edges <= edges + 2'd1;
  end

  assign checking = (HAS_RESET != 0) ? reset_seen && rst_n : edges == 2'd2;

  final begin
    if (HAS_RESET != 0 && !reset_seen) begin
      $error("%m: reset never seen at a clock edge, so nothing was checked");
    end
  end

  // Mirror the contents. A read returns the data of earlier edges only, and
  // an entry whose write a reset can drop is unknown until written again.
  logic [     WIDTH-1:0] shadow         [DEPTH];
  bit                    known          [DEPTH];
  logic                  expect_q;
  logic [     WIDTH-1:0] expect_data_q;
  logic                  pending_q;
  logic [ADDR_WIDTH-1:0] pending_addr_q;
  logic [     WIDTH-1:0] pending_data_q;
  logic                  forward_q;
  logic [     WIDTH-1:0] forward_data_q;

  initial begin
    for (int entry = 0; entry < DEPTH; entry++) known[entry] = 1'b0;
    expect_q  = 1'b0;
    pending_q = 1'b0;
    forward_q = 1'b0;
  end

  always @(posedge clk) begin
    expect_q       <= checking && rd_en && (int'(rd_addr) < DEPTH) && known[rd_addr];
    expect_data_q  <= shadow[rd_addr];
    forward_q      <= checking && rd_en && pending_q && (pending_addr_q == rd_addr);
    forward_data_q <= pending_data_q;
    pending_q      <= checking && wr_en && (int'(wr_addr) < DEPTH);
    pending_addr_q <= wr_addr;
    pending_data_q <= wr_data;
    if (HAS_RESET != 0 && !rst_n && pending_q) known[pending_addr_q] <= 1'b0;
    if (wr_en && int'(wr_addr) < DEPTH) begin
      shadow[wr_addr] <= wr_data;
      known[wr_addr]  <= checking;
    end
  end

  // Addresses select existing entries, so every macro row select is in range
  a_write_in_range :
  assert property (@(posedge clk) disable iff (!checking) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("mrm_ram %m: write address %0d past depth %0d", wr_addr, DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!checking) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("mrm_ram %m: read address %0d past depth %0d", rd_addr, DEPTH);

  // Read data in the cycle after a read, in both forms
  a_read_data :
  assert property (@(posedge clk) disable iff (!checking) expect_q |-> rd_data == expect_data_q)
  else $error("mrm_ram %m: read data %h, expected %h", rd_data, expect_data_q);

  // A read of the entry written one edge earlier returns that write. In the
  // two-port macro form this is the forwarded pending write.
  a_forward_pending :
  assert property (@(posedge clk) disable iff (!checking) forward_q |-> rd_data == forward_data_q)
  else $error("mrm_ram %m: read after write returned %h, expected %h", rd_data, forward_data_q);

  // Only a read of the entry written one edge earlier can be flagged as
  // forwarded
  a_forward_flag :
  assert property (@(posedge clk) disable iff (!checking)
      forward |-> pending_q && pending_addr_q == rd_addr)
  else $error("mrm_ram %m: read of entry %0d flagged as forwarded", rd_addr);

endmodule
