// Checker register delay line

module mrm_chk_shift #(
    parameter integer WIDTH  = 8,
    parameter integer CYCLES = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  genvar stage;
  generate
    if (CYCLES == 0) begin : g_wire
      assign out_data = in_data;
    end else begin : g_stages
      wire [WIDTH-1:0] stage_data[0:CYCLES];

      assign stage_data[0] = in_data;

      for (stage = 0; stage < CYCLES; stage = stage + 1) begin : g_stage
        reg [WIDTH-1:0] data_q;

        always @(posedge clk) begin
          data_q <= stage_data[stage];
        end

        assign stage_data[stage+1] = data_q;
      end

      assign out_data = stage_data[CYCLES];
    end
  endgenerate

endmodule
