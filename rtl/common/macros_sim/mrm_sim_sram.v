// Single-port SRAM model

// Read data is unknown after any cycle that was not a read, so a design that
// relies on the output holding shows random data in simulation.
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
    if (ce_in && !we_in) begin
      rd_out_q <= memory[addr_in];
    end else begin
      rd_out_q <= {WIDTH{1'bx}};
    end
  end

  assign rd_out = rd_out_q;

endmodule
