// Single-port SRAM model

// Read data holds its last value through cycles without a read, as the
// macro's output latch does. A write cycle leaves it unknown, because the
// views give no rule for the output during a write.
module mrm_sim_sram #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  ce_in,
    input  wire                  we_in,
    input  wire [ADDR_WIDTH-1:0] addr_in,
    input  wire [     WIDTH-1:0] wd_in,
    output wire [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_q;

  // Write selected word
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

  // Read selected word
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        rd_out_q <= {WIDTH{1'bx}};
      end else begin
        rd_out_q <= memory[addr_in];
      end
    end
  end

  assign rd_out = rd_out_q;

endmodule
