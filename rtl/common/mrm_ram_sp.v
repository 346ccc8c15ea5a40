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
  // in both forms.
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
      reg              read_valid_q;
      reg  [     31:0] poison_state_q;
      wire [     31:0] poison_mix;
      wire [     31:0] poison_word;
      wire [WIDTH-1:0] poison_mask;

      // Poison read data outside its valid cycle. The flop register holds
      // it, so in simulation the word is XORed with a changing mask there,
      // and a consumer that samples late fails in every test. Synthesis
      // defines SYNTHESIS and keeps the plain register.
      always @(posedge clk) begin
        read_valid_q   <= en && !wr_en;
        poison_state_q <= poison_state_q + 32'h9e37_79b9;
      end

      // Mix the counter into the mask, low bit always set
      assign poison_mix  = (poison_state_q ^ (poison_state_q >> 16)) * 32'h045d_9f3b;
      assign poison_word = (poison_mix ^ (poison_mix >> 16)) | 32'd1;

      genvar bit_index;
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_poison
        assign poison_mask[bit_index] = poison_word[bit_index%32];
      end

      assign rd_data = read_valid_q ? rd_data_q : rd_data_q ^ poison_mask;
`endif
    end else begin : g_macros
      wire tiles_wr_en;
      wire tiles_rd_en;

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
          .rd_data(rd_data)
      );
    end
  endgenerate

endmodule
