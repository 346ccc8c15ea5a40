// Single-port RAM wrapper

module mrm_ram_sp #(
    parameter DEPTH        = 256,
    parameter WIDTH        = 32,
    parameter ADDR_WIDTH   = $clog2(DEPTH),
    parameter FORCE_MACROS = 0
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wr_data,
    output wire [     WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;

  // Keep small arrays in flops unless the instance asks for macros. An
  // access is a write when wr_en is high and a read otherwise. Read data is
  // valid only in the cycle after a read, and a consumer must take it then,
  // in both forms. Simulation poisons it in every other cycle, because the
  // flop register and the macro output latch would both hold it and hide a
  // late consumer. Synthesis defines SYNTHESIS and keeps the plain data.
  generate
    if (FORCE_MACROS == 0 && DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Access flop array
      always @(posedge clk) begin
        if (en && wr_en) begin
          memory[addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (en && !wr_en) begin
          rd_data_q <= memory[addr];
        end
      end

`ifdef SYNTHESIS
      assign rd_data = rd_data_q;
`else
      wire read_en;

      // Poison late read data
      assign read_en = en && !wr_en;

      mrm_ram_poison #(
          .WIDTH(WIDTH)
      ) poison (
          .clk      (clk),
          .rd_en    (read_en),
          .held_data(rd_data_q),
          .rd_data  (rd_data)
      );
`endif
    end else begin : g_macros
      wire             tiles_wr_en;
      wire             tiles_rd_en;
      wire [WIDTH-1:0] tiles_rd_data;

      assign tiles_wr_en = en && wr_en;
      assign tiles_rd_en = en && !wr_en;

      mrm_ram_tiles #(
          .TWO_PORT  (0),
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) tiles (
          .clk    (clk),
          .wr_en  (tiles_wr_en),
          .wr_addr(addr),
          .wr_data(wr_data),
          .rd_en  (tiles_rd_en),
          .rd_addr(addr),
          .rd_data(tiles_rd_data)
      );

      // Poison late read data
`ifdef SYNTHESIS
      assign rd_data = tiles_rd_data;
`else
      mrm_ram_poison #(
          .WIDTH(WIDTH)
      ) poison (
          .clk      (clk),
          .rd_en    (tiles_rd_en),
          .held_data(tiles_rd_data),
          .rd_data  (rd_data)
      );
`endif
    end
  endgenerate

endmodule
