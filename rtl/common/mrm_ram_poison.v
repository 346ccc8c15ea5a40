// RAM read data poison

module mrm_ram_poison #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rd_en,
    input  wire [WIDTH-1:0] held_data,
    output wire [WIDTH-1:0] rd_data
);

  reg              read_valid_q;
  reg  [     31:0] poison_state_q;
  wire [     31:0] poison_mix;
  wire [     31:0] poison_word;
  wire [WIDTH-1:0] poison_mask;

  // Simulation only. Outside the cycle after a read the held word is XORed
  // with a mask that changes every cycle, so a consumer that samples late
  // fails in every test, whichever form holds the array.
  always @(posedge clk) begin
    read_valid_q   <= rd_en;
    poison_state_q <= poison_state_q + 32'h9e37_79b9;
  end

  // Mix the counter into the mask, low bit always set
  assign poison_mix  = (poison_state_q ^ (poison_state_q >> 16)) * 32'h045d_9f3b;
  assign poison_word = (poison_mix ^ (poison_mix >> 16)) | 32'd1;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_mask
      assign poison_mask[bit_index] = poison_word[bit_index%32];
    end
  endgenerate

  assign rd_data = read_valid_q ? held_data : held_data ^ poison_mask;

endmodule
