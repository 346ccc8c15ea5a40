// RAM macro tiles checker

module mrm_ram_tiles_checker #(
    parameter int TWO_PORT   = 1,
    parameter int ROWS       = 1,
    parameter int ROW_WIDTH  = 1,
    parameter int ADDR_WIDTH = 1
) (
    input logic                  clk,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr,
    input logic [ROW_WIDTH-1:0] rd_row,
    input logic [ROW_WIDTH-1:0] rd_row_q
);

  // Skip the first two edges, which can still see the random initial state
  // of the logic around the tiles, because the tiles have no reset
  logic [1:0] edges = 2'd0;
  logic       checking;
  logic       read_q = 1'b0;

  always @(posedge clk) begin
    if (edges != 2'd2) edges <= edges + 2'd1;
    read_q <= rd_en;
  end

  assign checking = edges == 2'd2;

  // A single-port macro takes one access per cycle
  a_single_port_one_access :
  assert property (@(posedge clk) disable iff (!checking) TWO_PORT == 0 |-> !(wr_en && rd_en))
  else $error("mrm_ram_tiles %m: read and write in one cycle of a single-port macro");

  // A two-port macro never reads the word written at the same edge, for
  // which it gives no rule
  a_no_collision :
  assert property (@(posedge clk) disable iff (!checking)
      TWO_PORT != 0 |-> !(wr_en && rd_en && wr_addr == rd_addr))
  else $error("mrm_ram_tiles %m: read and write of entry %0d at one edge", rd_addr);

  // The row that answers a read exists
  a_read_row_exists :
  assert property (@(posedge clk) disable iff (!checking) rd_en |-> int'(rd_row) < ROWS)
  else $error("mrm_ram_tiles %m: read row %0d of %0d", rd_row, ROWS);

  a_held_row_exists :
  assert property (@(posedge clk) disable iff (!checking) read_q |-> int'(rd_row_q) < ROWS)
  else $error("mrm_ram_tiles %m: held read row %0d of %0d", rd_row_q, ROWS);

endmodule
