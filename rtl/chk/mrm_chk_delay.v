// Checker delay line

module mrm_chk_delay #(
    parameter integer WIDTH  = 50,
    parameter integer CYCLES = 640
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data
);

  localparam integer ADDR_WIDTH = $clog2(CYCLES);
  localparam integer QUIET_WIDTH = $clog2(CYCLES + 2);
  localparam [ADDR_WIDTH-1:0] LAST_ADDR = CYCLES[ADDR_WIDTH-1:0] - 1'b1;
  // A word leaves the RAM CYCLES + 1 cycles after it enters
  localparam [QUIET_WIDTH-1:0] QUIET_CYCLES = CYCLES[QUIET_WIDTH-1:0] + 1'b1;

  reg  [ ADDR_WIDTH-1:0] pointer_q;
  reg  [QUIET_WIDTH-1:0] quiet_q;
  wire [        WIDTH:0] ram_rd_data;

  // Advance pointer every cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= {ADDR_WIDTH{1'b0}};
    end else if (pointer_q == LAST_ADDR) begin
      pointer_q <= {ADDR_WIDTH{1'b0}};
    end else begin
      pointer_q <= pointer_q + 1'b1;
    end
  end

  // Mask words written before reset ended or before a flush. The RAM holds no
  // reset, so its valid bits are only trusted once a full turn has passed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= QUIET_CYCLES;
    end else if (flush) begin
      quiet_q <= QUIET_CYCLES;
    end else if (quiet_q != {QUIET_WIDTH{1'b0}}) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  // Read and overwrite the oldest
  mrm_ram_1r1w #(
      .DEPTH(CYCLES),
      .WIDTH(WIDTH + 1)
  ) ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (1'b1),
      .wr_addr(pointer_q),
      .wr_data({in_valid, in_data}),
      .rd_en  (1'b1),
      .rd_addr(pointer_q),
      .rd_data(ram_rd_data),
      .forward()
  );

  assign out_valid = ram_rd_data[WIDTH] && (quiet_q == {QUIET_WIDTH{1'b0}});
  assign out_data  = ram_rd_data[WIDTH-1:0];

endmodule
