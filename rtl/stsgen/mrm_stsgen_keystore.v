// Key slots and staging words

module mrm_stsgen_keystore #(
    parameter SLOTS = 8
) (
    clk,
    rst_n,
    reg_key_stage_we,
    reg_key_stage_idx,
    reg_key_stage_wdata,
    reg_key_cmd_we,
    reg_key_cmd,
    select_slot,
    select_key,
    select_mark,
    select_loaded,
    mark_we,
    mark_value,
    slot_loaded,
    slot_exhausted,
    busy
);

  `include "mrm_defs.vh"
  `include "mrm_stsgen_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire reg_key_stage_we;
  input wire [STS_STAGE_IDX_W-1:0] reg_key_stage_idx;
  input wire [STS_WORD_W-1:0] reg_key_stage_wdata;
  input wire reg_key_cmd_we;
  input wire [STS_CMD_W-1:0] reg_key_cmd;
  input wire [STS_CMD_SLOT_W-1:0] select_slot;
  output wire [STS_KEY_W-1:0] select_key;
  output wire [STS_MARK_W-1:0] select_mark;
  output wire select_loaded;
  input wire mark_we;
  input wire [STS_MARK_W-1:0] mark_value;
  output wire [SLOTS-1:0] slot_loaded;
  output wire [SLOTS-1:0] slot_exhausted;
  output wire busy;

  reg     [       STS_KEY_W-1:0] stage_q;
  reg                            busy_q;
  reg     [ SLOTS*STS_KEY_W-1:0] key_q;
  reg     [SLOTS*STS_MARK_W-1:0] mark_q;
  reg     [           SLOTS-1:0] loaded_q;

  wire    [  STS_CMD_SLOT_W-1:0] cmd_slot;
  wire                           cmd_commit;
  wire                           cmd_zeroize;
  wire                           cmd_zeroize_all;
  wire                           zeroize_any;
  reg     [       STS_KEY_W-1:0] select_key_r;
  reg     [      STS_MARK_W-1:0] select_mark_r;
  reg                            select_loaded_r;
  integer                        index;

  // Decode KEY_CMD
  assign cmd_slot = reg_key_cmd[STS_CMD_SLOT_LSB+:STS_CMD_SLOT_W];
  assign cmd_commit = reg_key_cmd_we && reg_key_cmd[STS_CMD_COMMIT];
  assign cmd_zeroize = reg_key_cmd_we && reg_key_cmd[STS_CMD_ZEROIZE];
  assign cmd_zeroize_all = reg_key_cmd_we && reg_key_cmd[STS_CMD_ZEROIZE_ALL];
  assign zeroize_any = cmd_zeroize || cmd_zeroize_all;

  // Staging words, word 0 is key bytes 0 to 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STS_KEY_W{1'b0}};
    end else if (cmd_commit || zeroize_any) begin
      stage_q <= {STS_KEY_W{1'b0}};
    end else if (reg_key_stage_we) begin
      case (reg_key_stage_idx)
        2'd0: stage_q[3*STS_WORD_W+:STS_WORD_W] <= reg_key_stage_wdata;
        2'd1: stage_q[2*STS_WORD_W+:STS_WORD_W] <= reg_key_stage_wdata;
        2'd2: stage_q[STS_WORD_W+:STS_WORD_W] <= reg_key_stage_wdata;
        default: stage_q[0+:STS_WORD_W] <= reg_key_stage_wdata;
      endcase
    end
  end

  // A zeroize clears at the command edge. Hold BUSY for the cycle after
  // it, so a commit that regs passes on in that cycle is refused.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= zeroize_any;
    end
  end

  // Slots
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire hit_slot;
      wire clear_slot;
      wire commit_slot;
      wire mark_slot;

      assign hit_slot = (cmd_slot == slot);
      assign clear_slot = cmd_zeroize_all || (cmd_zeroize && hit_slot);
      assign commit_slot = cmd_commit && hit_slot;
      assign mark_slot = mark_we && (select_slot == slot);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          key_q[slot*STS_KEY_W+:STS_KEY_W] <= {STS_KEY_W{1'b0}};
          mark_q[slot*STS_MARK_W+:STS_MARK_W] <= {STS_MARK_W{1'b0}};
          loaded_q[slot] <= 1'b0;
        end else if (clear_slot) begin
          key_q[slot*STS_KEY_W+:STS_KEY_W] <= {STS_KEY_W{1'b0}};
          mark_q[slot*STS_MARK_W+:STS_MARK_W] <= {STS_MARK_W{1'b0}};
          loaded_q[slot] <= 1'b0;
        end else if (commit_slot) begin
          key_q[slot*STS_KEY_W+:STS_KEY_W] <= stage_q;
          mark_q[slot*STS_MARK_W+:STS_MARK_W] <= {STS_MARK_W{1'b0}};
          loaded_q[slot] <= 1'b1;
        end else if (mark_slot) begin
          mark_q[slot*STS_MARK_W+:STS_MARK_W] <= mark_value;
        end
      end

      assign slot_loaded[slot] = loaded_q[slot];
      assign slot_exhausted[slot] = mark_q[slot*STS_MARK_W+STS_MARK_W-1];
    end
  endgenerate

  // Selected slot for the key check and the job key
  always @(*) begin
    select_key_r = {STS_KEY_W{1'b0}};
    select_mark_r = {STS_MARK_W{1'b0}};
    select_loaded_r = 1'b0;
    for (index = 0; index < SLOTS; index = index + 1) begin
      if (select_slot == index[STS_CMD_SLOT_W-1:0]) begin
        select_key_r = key_q[index*STS_KEY_W+:STS_KEY_W];
        select_mark_r = mark_q[index*STS_MARK_W+:STS_MARK_W];
        select_loaded_r = loaded_q[index];
      end
    end
  end

  assign select_key = select_key_r;
  assign select_mark = select_mark_r;
  assign select_loaded = select_loaded_r;
  assign busy = busy_q;

endmodule
