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

  `include "mrm_ram_macros.vh"

  wire             write_en;
  wire             read_en;
  wire [WIDTH-1:0] held_data;

  // Write when wr_en is high, otherwise read
  assign write_en = en && wr_en;
  assign read_en  = en && !wr_en;

  generate
    if (mrm_ram_in_flops(DEPTH, WIDTH, FORCE_MACROS) != 0) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Access flop array
      always @(posedge clk) begin
        if (write_en) begin
          memory[addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (read_en) begin
          rd_data_q <= memory[addr];
        end
      end

      assign held_data = rd_data_q;
    end else begin : g_macros
      mrm_ram_tiles #(
          .TWO_PORT  (0),
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) tiles (
          .clk    (clk),
          .wr_en  (write_en),
          .wr_addr(addr),
          .wr_data(wr_data),
          .rd_en  (read_en),
          .rd_addr(addr),
          .rd_data(held_data)
      );
    end
  endgenerate

  // Read data is valid only in the cycle after a read, in both forms. The
  // flop register and the macro output latch both hold it longer, which
  // would hide a late consumer, so simulation poisons it in every other
  // cycle. Synthesis defines SYNTHESIS and keeps the plain data.
`ifdef SYNTHESIS
  assign rd_data = held_data;
`else
  mrm_ram_poison #(
      .WIDTH(WIDTH)
  ) poison (
      .clk      (clk),
      .rd_en    (read_en),
      .held_data(held_data),
      .rd_data  (rd_data)
  );
`endif

endmodule
