// Synchronous FIFO

module mrm_fifo #(
    parameter DEPTH       = 16,
    parameter WIDTH       = 32,
    parameter ADDR_WIDTH  = $clog2(DEPTH),
    parameter COUNT_WIDTH = $clog2(DEPTH + 1),
    parameter CLEAR_DATA  = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire [COUNT_WIDTH-1:0] count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_ram_macros.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH;
  localparam [ADDR_WIDTH-1:0] LAST_ENTRY = DEPTH[ADDR_WIDTH-1:0] - 1'b1;

  reg  [ ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] count_q;
  reg                    active_q;
  wire                   push;
  wire                   pop;
  wire [ ADDR_WIDTH-1:0] wr_ptr_next;
  wire [ ADDR_WIDTH-1:0] rd_ptr_next;

  // Open input after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Refuse a push in a flush cycle. A pop in that cycle completes normally.
  assign in_ready = active_q && (count_q != FULL_COUNT) && !flush;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count = count_q;

  // Wrap pointers at DEPTH
  assign wr_ptr_next = (wr_ptr_q == LAST_ENTRY) ? {ADDR_WIDTH{1'b0}} : wr_ptr_q + 1'b1;
  assign rd_ptr_next = (rd_ptr_q == LAST_ENTRY) ? {ADDR_WIDTH{1'b0}} : rd_ptr_q + 1'b1;

  // Update pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q <= {ADDR_WIDTH{1'b0}};
      count_q  <= {COUNT_WIDTH{1'b0}};
    end else if (flush) begin
      wr_ptr_q <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q <= {ADDR_WIDTH{1'b0}};
      count_q  <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_next;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_next;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Keep small storage in flops
  generate
    if (mrm_ram_in_flops(DEPTH, WIDTH, 0) != 0) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];

      integer entry;

      // Store pushed word. With CLEAR_DATA set, every entry is zeroed in
      // reset and on a flush, so no word outlives its data stream. Only this
      // flop form can do so.
      always @(posedge clk) begin
        if (CLEAR_DATA != 0 && (flush || !active_q)) begin
          for (entry = 0; entry < DEPTH; entry = entry + 1) begin
            memory[entry] <= {WIDTH{1'b0}};
          end
        end else if (push) begin
          memory[wr_ptr_q] <= in_data;
        end
      end

      assign out_valid = (count_q != {COUNT_WIDTH{1'b0}});
      assign out_data  = memory[rd_ptr_q];
    end else begin : g_ram
      // A pushed word reaches the RAM output two cycles after its push
      reg                   push_q;
      wire [ADDR_WIDTH-1:0] head_addr;

      // Track the latest push
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          push_q <= 1'b0;
        end else begin
          push_q <= push;
        end
      end

      // Read the next head every cycle, so out_data holds while stalled
      assign head_addr = pop ? rd_ptr_next : rd_ptr_q;
      assign out_valid = (count_q > {{(COUNT_WIDTH - 1) {1'b0}}, push_q});

      mrm_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) storage (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (push),
          .wr_addr(wr_ptr_q),
          .wr_data(in_data),
          .rd_en  (1'b1),
          .rd_addr(head_addr),
          .rd_data(out_data),
          .forward()
      );
    end
  endgenerate

endmodule
