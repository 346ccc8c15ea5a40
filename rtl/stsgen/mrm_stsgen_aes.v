// Iterative AES-128 encryption core

module mrm_stsgen_aes #(
    // AES-128 has 10 rounds. Bounded proofs of the control logic set fewer
    // to shorten a block, and the cipher is then not AES.
    parameter ROUNDS = 10
) (
    clk,
    rst_n,
    wipe,
    key_load,
    key_in,
    start,
    counter_in,
    busy,
    done,
    block_out
);

  `include "mrm_stsgen_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire wipe;
  input wire key_load;
  input wire [STS_KEY_W-1:0] key_in;
  input wire start;
  input wire [STS_BLOCK_W-1:0] counter_in;
  output wire busy;
  output wire done;
  output wire [STS_BLOCK_W-1:0] block_out;

  localparam PHASE_SUB = 1'b0;
  localparam PHASE_MIX = 1'b1;
  localparam [STS_ROUND_W-1:0] ROUND_FIRST = 4'd1;
  localparam [STS_ROUND_W-1:0] ROUND_LAST = ROUNDS;

  reg  [  STS_KEY_W-1:0] cipher_key_q;
  reg  [  STS_KEY_W-1:0] round_key_q;
  reg  [STS_BLOCK_W-1:0] state_q;
  reg  [ STS_WORD_W-1:0] key_temp_q;
  reg  [STS_ROUND_W-1:0] round_q;
  reg                    phase_q;
  reg                    busy_q;
  reg                    done_q;

  wire [STS_BLOCK_W-1:0] sub_bytes;
  wire [STS_BLOCK_W-1:0] shift_rows;
  wire [STS_BLOCK_W-1:0] mix_columns;
  wire [ STS_WORD_W-1:0] rot_word;
  wire [ STS_WORD_W-1:0] sub_word;
  wire [ STS_WORD_W-1:0] key_word0;
  wire [ STS_WORD_W-1:0] key_word1;
  wire [ STS_WORD_W-1:0] key_word2;
  wire [ STS_WORD_W-1:0] key_word3;
  wire [  STS_KEY_W-1:0] next_round_key;
  wire                   last_round;

  // Multiply by x in GF(2^8)
  function [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
  endfunction

  // Mix one column, byte 0 in bits 31:24
  function [31:0] mix_column;
    input [31:0] column;
    reg [7:0] a0, a1, a2, a3;
    begin
      a0 = column[31:24];
      a1 = column[23:16];
      a2 = column[15:8];
      a3 = column[7:0];
      mix_column[31:24] = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
      mix_column[23:16] = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
      mix_column[15:8] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
      mix_column[7:0] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
    end
  endfunction

  // Round constant
  function [7:0] rcon;
    input [3:0] round;
    begin
      case (round)
        4'd1: rcon = 8'h01;
        4'd2: rcon = 8'h02;
        4'd3: rcon = 8'h04;
        4'd4: rcon = 8'h08;
        4'd5: rcon = 8'h10;
        4'd6: rcon = 8'h20;
        4'd7: rcon = 8'h40;
        4'd8: rcon = 8'h80;
        4'd9: rcon = 8'h1b;
        4'd10: rcon = 8'h36;
        default: rcon = 8'h00;
      endcase
    end
  endfunction

  // SubBytes on the state
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin : g_state_sbox
      mrm_stsgen_sbox state_sbox (
          .in_byte (state_q[127-8*byte_index-:8]),
          .out_byte(sub_bytes[127-8*byte_index-:8])
      );
    end
  endgenerate

  // ShiftRows, byte r + 4c takes byte r + 4((c + r) mod 4)
  genvar row;
  genvar col;
  generate
    for (col = 0; col < 4; col = col + 1) begin : g_shift_col
      for (row = 0; row < 4; row = row + 1) begin : g_shift_row
        assign shift_rows[127-8*(row+4*col)-:8] = sub_bytes[127-8*(row+4*((col+row)%4))-:8];
      end
    end
  endgenerate

  // MixColumns
  generate
    for (col = 0; col < 4; col = col + 1) begin : g_mix
      assign mix_columns[127-32*col-:32] = mix_column(state_q[127-32*col-:32]);
    end
  endgenerate

  // SubWord of the rotated last key word
  assign rot_word = {round_key_q[23:0], round_key_q[31:24]};
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_key_sbox
      mrm_stsgen_sbox key_sbox (
          .in_byte (rot_word[31-8*byte_index-:8]),
          .out_byte(sub_word[31-8*byte_index-:8])
      );
    end
  endgenerate

  // Expand the next round key
  assign key_word0 = round_key_q[127:96] ^ key_temp_q;
  assign key_word1 = round_key_q[95:64] ^ key_word0;
  assign key_word2 = round_key_q[63:32] ^ key_word1;
  assign key_word3 = round_key_q[31:0] ^ key_word2;
  assign next_round_key = {key_word0, key_word1, key_word2, key_word3};
  assign last_round = (round_q == ROUND_LAST);

  // Run each round as SubBytes and ShiftRows, then MixColumns with the
  // next round key. A wipe clears the keys and state and drops the block.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cipher_key_q <= {STS_KEY_W{1'b0}};
      round_key_q <= {STS_KEY_W{1'b0}};
      state_q <= {STS_BLOCK_W{1'b0}};
      key_temp_q <= {STS_WORD_W{1'b0}};
      round_q <= {STS_ROUND_W{1'b0}};
      phase_q <= PHASE_SUB;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (wipe) begin
      cipher_key_q <= {STS_KEY_W{1'b0}};
      round_key_q <= {STS_KEY_W{1'b0}};
      state_q <= {STS_BLOCK_W{1'b0}};
      key_temp_q <= {STS_WORD_W{1'b0}};
      round_q <= {STS_ROUND_W{1'b0}};
      phase_q <= PHASE_SUB;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // Take the job key
      if (key_load) begin
        cipher_key_q <= key_in;
      end

      // Whiten the counter block
      if (start && !busy_q) begin
        state_q <= counter_in ^ cipher_key_q;
        round_key_q <= cipher_key_q;
        round_q <= ROUND_FIRST;
        phase_q <= PHASE_SUB;
        busy_q <= 1'b1;
      end else if (busy_q && phase_q == PHASE_SUB) begin
        state_q <= shift_rows;
        key_temp_q <= sub_word ^ {rcon(round_q), 24'h000000};
        phase_q <= PHASE_MIX;
      end else if (busy_q) begin
        state_q <= (last_round ? state_q : mix_columns) ^ next_round_key;
        phase_q <= PHASE_SUB;

        // Leave the last round key behind as zero
        if (last_round) begin
          round_key_q <= {STS_KEY_W{1'b0}};
          key_temp_q <= {STS_WORD_W{1'b0}};
          round_q <= {STS_ROUND_W{1'b0}};
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end else begin
          round_key_q <= next_round_key;
          round_q <= round_q + 1'b1;
        end
      end
    end
  end

  assign busy = busy_q;
  assign done = done_q;
  assign block_out = state_q;

endmodule
