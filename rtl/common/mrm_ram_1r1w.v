// Two-port RAM wrapper

module mrm_ram_1r1w #(
    parameter DEPTH        = 64,
    parameter WIDTH        = 32,
    parameter ADDR_WIDTH   = $clog2(DEPTH),
    parameter FORCE_MACROS = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data,
    output wire                  forward
);

  `include "mrm_ram_macros.vh"

  wire [WIDTH-1:0] held_data;

  // A read of the address being written returns the old data in both forms
  generate
    if (mrm_ram_in_flops(DEPTH, WIDTH, FORCE_MACROS) != 0) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Access flop array
      always @(posedge clk) begin
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= memory[rd_addr];
        end
      end

      assign held_data = rd_data_q;
      assign forward   = 1'b0;
    end else begin : g_macros
      reg                   pending_valid_q;
      reg  [ADDR_WIDTH-1:0] pending_addr_q;
      reg  [     WIDTH-1:0] pending_data_q;
      reg                   forward_q;
      reg  [     WIDTH-1:0] forward_data_q;
      wire                  tiles_rd_en;
      wire [     WIDTH-1:0] tiles_rd_data;

      // Hold each write for one cycle before it reaches the macro. The
      // fakeregfile views give no rule for a read and a write of one address
      // at the same edge, so a colliding read takes its data from this stage
      // and leaves the macro unread.
      // A write in the last cycle before reset can be lost here, so the
      // contents are undefined after a reset.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_valid_q <= 1'b0;
        end else begin
          pending_valid_q <= wr_en;
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          pending_addr_q <= wr_addr;
          pending_data_q <= wr_data;
        end
      end

      // Forward the pending write
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          forward_q <= 1'b0;
        end else if (rd_en) begin
          forward_q <= forward;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          forward_data_q <= pending_data_q;
        end
      end

      assign forward     = pending_valid_q && (pending_addr_q == rd_addr);
      assign held_data   = forward_q ? forward_data_q : tiles_rd_data;
      assign tiles_rd_en = rd_en && !forward;

      mrm_ram_tiles #(
          .TWO_PORT  (1),
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) tiles (
          .clk    (clk),
          .wr_en  (pending_valid_q),
          .wr_addr(pending_addr_q),
          .wr_data(pending_data_q),
          .rd_en  (tiles_rd_en),
          .rd_addr(rd_addr),
          .rd_data(tiles_rd_data)
      );
    end
  endgenerate

  // Read data is valid only in the cycle after a read, in both forms. The
  // flop register and the macro output latch both hold it longer, which
  // would hide a late consumer, so simulation poisons it in every other
  // cycle, forwarded or not. Synthesis defines SYNTHESIS and keeps the plain
  // data.
`ifdef SYNTHESIS
  assign rd_data = held_data;
`else
  mrm_ram_poison #(
      .WIDTH(WIDTH)
  ) poison (
      .clk      (clk),
      .rd_en    (rd_en),
      .held_data(held_data),
      .rd_data  (rd_data)
  );
`endif

endmodule
