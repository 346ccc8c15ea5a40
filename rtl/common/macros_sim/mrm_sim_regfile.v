// Two-port register file model

// Read data holds its last value through cycles without a read, as the
// macro's output latch does, so a stale word stays visible in simulation.
// A read of the word written at the same edge returns unknown data. The
// collision check assumes that rclk and wclk are one clock, which is how the
// RAM wrapper connects them.
module mrm_sim_regfile #(
    parameter DEPTH      = 64,
    parameter WIDTH      = 64,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  wclk,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [     WIDTH-1:0] wdata_in,
    input  wire [     WIDTH-1:0] wmask_in,
    input  wire                  rclk,
    input  wire                  ren_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    output wire [     WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_out_q;

  // Write unmasked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read selected word
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out_q <= {WIDTH{1'bx}};
      end else begin
        rdata_out_q <= memory[raddr_in];
      end
    end
  end

  assign rdata_out = rdata_out_q;

endmodule
