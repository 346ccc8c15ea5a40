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
    output wire [     WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;

  // Keep small arrays in flops unless the instance asks for macros. A read
  // of the address being written returns the old data in both forms. Read
  // data is valid only in the cycle after a read, and a consumer must take
  // it then.
  generate
    if (FORCE_MACROS == 0 && DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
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
        read_valid_q   <= rd_en;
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
          forward_q <= pending_valid_q && (pending_addr_q == rd_addr);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          forward_data_q <= pending_data_q;
        end
      end

      assign rd_data = forward_q ? forward_data_q : tiles_rd_data;
      assign tiles_rd_en = rd_en && !(pending_valid_q && (pending_addr_q == rd_addr));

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

endmodule
