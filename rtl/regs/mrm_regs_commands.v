// Register command pulses

module mrm_regs_commands (
    clk,
    rst_n,
    wr_ok,
    wr_word,
    wr_data,
    wr_mf_tap,
    wr_fp_tpl0,
    wr_fp_tpl1,
    wr_key_stage,
    reg_push,
    reg_abort,
    reg_mf_tap_we,
    reg_mf_tap_idx,
    reg_mf_tap_wdata,
    reg_mf_commit,
    reg_fp_tpl_we,
    reg_fp_tpl_idx,
    reg_fp_tpl_wdata,
    reg_fp_commit,
    reg_key_stage_we,
    reg_key_stage_idx,
    reg_key_stage_wdata,
    reg_key_cmd_we,
    reg_key_cmd,
    reg_ring_clear
);

  `include "mrm_defs.vh"

  // Word addresses
  localparam integer DATA_W = MRM_REG_W;
  localparam integer BYTE_OFFSET_W = 2;
  localparam integer WORD_W = MRM_REG_ADDR_W - BYTE_OFFSET_W;
  localparam [WORD_W-1:0] W_CTRL = MRM_A_CTRL[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_DESC_PUSH = MRM_A_DESC_PUSH[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_RING_SIZE = MRM_A_RING_SIZE[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_MF_COMMIT = MRM_A_MF_COMMIT[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_FP_COMMIT = MRM_A_FP_COMMIT[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_KEY_CMD = MRM_A_KEY_CMD[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];

  // Table and key indices
  localparam integer TAP_IDX_W = $clog2(MRM_TAPS);
  localparam integer TPL_IDX_W = $clog2(MRM_FIT_TAPS);
  localparam integer KEY_IDX_W = MRM_KEY_STAGE_IDX_W;
  localparam integer TABLE_PAD_W = MRM_TABLE_IDX_W - KEY_IDX_W;
  localparam integer KEY_CMD_W = MRM_KEY_CMD_W;
  localparam integer KEY_CMD_PAD_W = DATA_W - KEY_CMD_W;

  input wire clk;
  input wire rst_n;

  // Accepted write
  input wire wr_ok;
  input wire [WORD_W-1:0] wr_word;
  input wire [DATA_W-1:0] wr_data;
  input wire wr_mf_tap;
  input wire wr_fp_tpl0;
  input wire wr_fp_tpl1;
  input wire wr_key_stage;

  // Command pulses
  output wire reg_push;
  output wire reg_abort;
  output wire reg_mf_tap_we;
  output wire [MRM_TABLE_IDX_W-1:0] reg_mf_tap_idx;
  output wire [MRM_TAP_W-1:0] reg_mf_tap_wdata;
  output wire reg_mf_commit;
  output wire reg_fp_tpl_we;
  output wire [MRM_TABLE_IDX_W-1:0] reg_fp_tpl_idx;
  output wire [MRM_TAP_W-1:0] reg_fp_tpl_wdata;
  output wire reg_fp_commit;
  output wire reg_key_stage_we;
  output wire [MRM_KEY_STAGE_IDX_W-1:0] reg_key_stage_idx;
  output wire [DATA_W-1:0] reg_key_stage_wdata;
  output wire reg_key_cmd_we;
  output wire [KEY_CMD_W-1:0] reg_key_cmd;
  output wire reg_ring_clear;

  reg                       push_q;
  reg                       abort_q;
  reg                       mf_tap_we_q;
  reg                       mf_commit_q;
  reg                       fp_tpl_we_q;
  reg                       fp_commit_q;
  reg [MRM_TABLE_IDX_W-1:0] table_idx_q;
  reg [      MRM_TAP_W-1:0] table_data_q;
  reg                       key_stage_we_q;
  reg                       key_cmd_we_q;
  reg [         DATA_W-1:0] key_data_q;
  reg                       ring_clear_q;

  // Issue command pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q         <= 1'b0;
      abort_q        <= 1'b0;
      mf_tap_we_q    <= 1'b0;
      mf_commit_q    <= 1'b0;
      fp_tpl_we_q    <= 1'b0;
      fp_commit_q    <= 1'b0;
      table_idx_q    <= {MRM_TABLE_IDX_W{1'b0}};
      table_data_q   <= {MRM_TAP_W{1'b0}};
      key_stage_we_q <= 1'b0;
      key_cmd_we_q   <= 1'b0;
      key_data_q     <= {DATA_W{1'b0}};
      ring_clear_q   <= 1'b0;
    end else begin
      push_q         <= wr_ok && (wr_word == W_DESC_PUSH);
      abort_q        <= wr_ok && (wr_word == W_CTRL) && wr_data[0];
      mf_tap_we_q    <= wr_ok && wr_mf_tap;
      mf_commit_q    <= wr_ok && (wr_word == W_MF_COMMIT) && wr_data[0];
      fp_tpl_we_q    <= wr_ok && (wr_fp_tpl0 || wr_fp_tpl1);
      fp_commit_q    <= wr_ok && (wr_word == W_FP_COMMIT) && wr_data[0];
      key_stage_we_q <= wr_ok && wr_key_stage;
      key_cmd_we_q   <= wr_ok && (wr_word == W_KEY_CMD);
      ring_clear_q   <= wr_ok && (wr_word == W_RING_SIZE);

      if (wr_ok && (wr_mf_tap || wr_fp_tpl0 || wr_fp_tpl1)) begin
        table_idx_q  <= wr_mf_tap ? wr_word[TAP_IDX_W-1:0] : {wr_fp_tpl1, wr_word[TPL_IDX_W-1:0]};
        table_data_q <= wr_data[MRM_TAP_W-1:0];
      end else if (wr_ok && wr_key_stage) begin
        table_idx_q <= {{TABLE_PAD_W{1'b0}}, wr_word[KEY_IDX_W-1:0]};
      end

      // Clear key words next cycle
      if (wr_ok && (wr_key_stage || (wr_word == W_KEY_CMD))) begin
        key_data_q <= wr_key_stage ? wr_data : {{KEY_CMD_PAD_W{1'b0}}, wr_data[KEY_CMD_W-1:0]};
      end else begin
        key_data_q <= {DATA_W{1'b0}};
      end
    end
  end

  assign reg_push            = push_q;
  assign reg_abort           = abort_q;
  assign reg_mf_tap_we       = mf_tap_we_q;
  assign reg_mf_tap_idx      = table_idx_q;
  assign reg_mf_tap_wdata    = table_data_q;
  assign reg_mf_commit       = mf_commit_q;
  assign reg_fp_tpl_we       = fp_tpl_we_q;
  assign reg_fp_tpl_idx      = table_idx_q;
  assign reg_fp_tpl_wdata    = table_data_q;
  assign reg_fp_commit       = fp_commit_q;
  assign reg_key_stage_we    = key_stage_we_q;
  assign reg_key_stage_idx   = table_idx_q[KEY_IDX_W-1:0];
  assign reg_key_stage_wdata = key_stage_we_q ? key_data_q : {DATA_W{1'b0}};
  assign reg_key_cmd_we      = key_cmd_we_q;
  assign reg_key_cmd         = key_cmd_we_q ? key_data_q[KEY_CMD_W-1:0] : {KEY_CMD_W{1'b0}};
  assign reg_ring_clear      = ring_clear_q;

endmodule
