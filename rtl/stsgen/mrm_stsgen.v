// Keystream generator

module mrm_stsgen #(
    parameter SLOTS = 8,
    parameter BUFFER_DEPTH = 2,
    parameter AES_ROUNDS = 10
) (
    clk,
    rst_n,
    reg_key_stage_we,
    reg_key_stage_idx,
    reg_key_stage_wdata,
    reg_key_cmd_we,
    reg_key_cmd,
    sts_loaded,
    sts_exhausted,
    sts_busy,
    seq_desc,
    seq_key_req,
    sts_key_ack,
    sts_key_ok,
    seq_arm,
    seq_end,
    sts_zeroize_job,
    sts_blk_valid,
    sts_blk_ready,
    sts_blk_data
);

  `include "mrm_defs.vh"
  `include "mrm_stsgen_defs.vh"

  input wire clk;
  input wire rst_n;

  // Key staging and commands
  input wire reg_key_stage_we;
  input wire [MRM_KEY_STAGE_IDX_W-1:0] reg_key_stage_idx;
  input wire [STS_WORD_W-1:0] reg_key_stage_wdata;
  input wire reg_key_cmd_we;
  input wire [MRM_KEY_CMD_W-1:0] reg_key_cmd;
  output wire [MRM_KEY_SLOTS-1:0] sts_loaded;
  output wire [MRM_KEY_SLOTS-1:0] sts_exhausted;
  output wire sts_busy;

  // Job
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot, segment and seed fields are read here
  input wire [MRM_DESC_W-1:0] seq_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_key_req;
  output wire sts_key_ack;
  output wire sts_key_ok;
  input wire seq_arm;
  input wire seq_end;
  output wire sts_zeroize_job;

  // Keystream blocks
  output wire sts_blk_valid;
  input wire sts_blk_ready;
  output wire [STS_BLOCK_W-1:0] sts_blk_data;

  localparam integer BUFFER_PTR_W = (BUFFER_DEPTH > 1) ? $clog2(BUFFER_DEPTH) : 1;
  localparam integer BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam [BUFFER_COUNT_W:0] BUFFER_FULL = BUFFER_DEPTH;
  localparam [STS_SLICE_IDX_W-1:0] INC_FIRST_STEP = 3'd1;
  localparam [STS_SLICE_IDX_W-1:0] INC_LAST_STEP = 3'd5;

  // Descriptor fields
  wire [   MRM_D_NSEG_W-1:0] desc_segments_minus_one;
  wire [   MRM_D_SLOT_W-1:0] desc_slot;
  wire [MRM_D_SEG_LEN_W-1:0] desc_seg_len0;
  wire [MRM_D_SEG_LEN_W-1:0] desc_seg_len1;
  wire [MRM_D_SEG_LEN_W-1:0] desc_seg_len2;
  wire [MRM_D_SEG_LEN_W-1:0] desc_seg_len3;
  wire [   MRM_D_SEED_W-1:0] desc_seed;

  // KEY_CMD
  wire [ STS_CMD_SLOT_W-1:0] cmd_slot;
  wire                       cmd_commit;
  wire                       cmd_zeroize_any;
  wire                       cmd_zeroize_all;
  wire                       check_hit;
  wire                       job_hit;

  // Key store and check
  wire [      STS_KEY_W-1:0] select_key;
  wire [     STS_MARK_W-1:0] select_mark;
  wire                       select_loaded;
  wire [          SLOTS-1:0] slot_loaded;
  wire [          SLOTS-1:0] slot_exhausted;
  wire                       check_busy;
  wire                       check_decide;
  wire                       check_pass;
  wire [     STS_MARK_W-1:0] check_end;
  wire [       STS_NB_W-1:0] check_blocks;
  wire                       reserve;
  wire                       job_start;
  reg                        key_cancel_q;
  reg                        end_cancel_q;
  reg                        key_ack_q;
  reg                        key_ok_q;
  reg                        zeroize_job_q;

  // Job and counter
  reg                        job_active_q;
  reg  [       STS_NB_W-1:0] blocks_left_q;
  reg  [STS_SLICE_IDX_W-1:0] inc_step_q;
  reg                        inc_carry_q;
  wire [    STS_BLOCK_W-1:0] counter;
  wire [     STS_SLICES-1:0] inc_carry_out;
  wire                       job_stop;
  wire                       aes_start;
  wire                       last_block;
  wire                       aes_busy;
  wire                       aes_done;
  wire [    STS_BLOCK_W-1:0] aes_block;
  wire [ BUFFER_COUNT_W-1:0] buffer_count;
  wire [   BUFFER_COUNT_W:0] buffer_occupancy;

  // Pick the descriptor fields
  assign desc_segments_minus_one = seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W];
  assign desc_slot = seq_desc[MRM_D_SLOT_LSB+:MRM_D_SLOT_W];
  assign desc_seg_len0 = seq_desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W];
  assign desc_seg_len1 = seq_desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W];
  assign desc_seg_len2 = seq_desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W];
  assign desc_seg_len3 = seq_desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W];

  // Seed word 9 carries counter bytes 0 to 3
  assign desc_seed = {
    seq_desc[MRM_D_SEED_LSB+:STS_WORD_W],
    seq_desc[MRM_D_SEED_LSB+STS_WORD_W+:STS_WORD_W],
    seq_desc[MRM_D_SEED_LSB+2*STS_WORD_W+:STS_WORD_W],
    seq_desc[MRM_D_SEED_LSB+3*STS_WORD_W+:STS_WORD_W]
  };

  // Decode KEY_CMD against the checked and running slot. A commit or
  // zeroize of the slot under check refuses the check. A zeroize hits the
  // job from its key check on, before seq_arm, because the buffer fills
  // from then.
  assign cmd_slot = reg_key_cmd[STS_CMD_SLOT_LSB+:STS_CMD_SLOT_W];
  assign cmd_commit = reg_key_cmd_we && reg_key_cmd[STS_CMD_COMMIT];
  assign cmd_zeroize_all = reg_key_cmd_we && reg_key_cmd[STS_CMD_ZEROIZE_ALL];
  assign cmd_zeroize_any = cmd_zeroize_all || (reg_key_cmd_we && reg_key_cmd[STS_CMD_ZEROIZE]);
  assign check_hit = cmd_zeroize_all || ((cmd_commit || cmd_zeroize_any) && cmd_slot == desc_slot);
  assign job_hit = cmd_zeroize_any && (cmd_zeroize_all || cmd_slot == desc_slot) &&
      (job_active_q || seq_arm);
  assign job_stop = seq_end || job_hit;

  mrm_stsgen_keystore #(
      .SLOTS(SLOTS)
  ) keystore (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(reg_key_stage_wdata),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .select_slot        (desc_slot),
      .select_key         (select_key),
      .select_mark        (select_mark),
      .select_loaded      (select_loaded),
      .mark_we            (reserve),
      .mark_value         (check_end),
      .slot_loaded        (slot_loaded),
      .slot_exhausted     (slot_exhausted),
      .busy               (sts_busy)
  );

  mrm_stsgen_check check (
      .clk               (clk),
      .rst_n             (rst_n),
      .request           (seq_key_req),
      .segments_minus_one(desc_segments_minus_one),
      .seg_len0          (desc_seg_len0),
      .seg_len1          (desc_seg_len1),
      .seg_len2          (desc_seg_len2),
      .seg_len3          (desc_seg_len3),
      .seed              (desc_seed),
      .mark              (select_mark),
      .loaded            (select_loaded),
      .busy              (check_busy),
      .decide            (check_decide),
      .pass              (check_pass),
      .range_end         (check_end),
      .blocks            (check_blocks)
  );

  // Note a key change or a job end during the check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_cancel_q <= 1'b0;
      end_cancel_q <= 1'b0;
    end else if (seq_key_req && !check_busy) begin
      key_cancel_q <= 1'b0;
      end_cancel_q <= 1'b0;
    end else if (check_busy) begin
      key_cancel_q <= key_cancel_q || check_hit;
      end_cancel_q <= end_cancel_q || seq_end;
    end
  end

  // The range stays reserved when the job ends during its own check, so
  // a later job can never be given the same counters.
  assign reserve   = check_decide && check_pass && !key_cancel_q && !check_hit;
  assign job_start = reserve && !end_cancel_q && !seq_end;

  // Answer the key check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_ack_q <= 1'b0;
      key_ok_q <= 1'b0;
      zeroize_job_q <= 1'b0;
    end else begin
      key_ack_q <= check_decide;
      key_ok_q <= job_start;
      zeroize_job_q <= job_hit;
    end
  end

  // Job state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q  <= 1'b0;
      blocks_left_q <= {STS_NB_W{1'b0}};
    end else if (job_stop) begin
      job_active_q  <= 1'b0;
      blocks_left_q <= {STS_NB_W{1'b0}};
    end else if (job_start) begin
      job_active_q  <= 1'b1;
      blocks_left_q <= check_blocks;
    end else if (aes_start) begin
      blocks_left_q <= blocks_left_q - 1'b1;
    end
  end

  // Start a block while the buffer has room for it
  assign buffer_occupancy = {1'b0, buffer_count} + {{BUFFER_COUNT_W{1'b0}}, aes_done};
  assign aes_start = job_active_q && !job_stop && (blocks_left_q != {STS_NB_W{1'b0}}) &&
      !aes_busy && (inc_step_q == {STS_SLICE_IDX_W{1'b0}}) && (buffer_occupancy < BUFFER_FULL);

  // Step the counter increment, one slice per cycle after a start. The
  // last block of a job skips it, so a range that ends at 2^128 never wraps.
  assign last_block = (blocks_left_q == {{(STS_NB_W - 1) {1'b0}}, 1'b1});
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_step_q  <= {STS_SLICE_IDX_W{1'b0}};
      inc_carry_q <= 1'b0;
    end else if (job_stop || job_start) begin
      inc_step_q  <= {STS_SLICE_IDX_W{1'b0}};
      inc_carry_q <= 1'b0;
    end else if (aes_start && !last_block) begin
      inc_step_q  <= INC_FIRST_STEP;
      inc_carry_q <= 1'b1;
    end else if (inc_step_q != {STS_SLICE_IDX_W{1'b0}}) begin
      inc_step_q  <= (inc_step_q == INC_LAST_STEP) ? {STS_SLICE_IDX_W{1'b0}} : inc_step_q + 1'b1;
      inc_carry_q <= inc_carry_out[inc_step_q-1'b1];
    end
  end

  // Counter slices
  genvar slice;
  generate
    for (slice = 0; slice < STS_SLICES; slice = slice + 1) begin : g_counter
      localparam integer LSB = slice * STS_SLICE_W;
      localparam integer WIDTH = (slice == STS_SLICES - 1) ? STS_BLOCK_W - LSB : STS_SLICE_W;
      reg  [WIDTH-1:0] value_q;
      wire [  WIDTH:0] value_sum;

      assign value_sum = {1'b0, value_q} + {{WIDTH{1'b0}}, inc_carry_q};
      assign inc_carry_out[slice] = value_sum[WIDTH];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {WIDTH{1'b0}};
        end else if (job_stop) begin
          value_q <= {WIDTH{1'b0}};
        end else if (job_start) begin
          value_q <= desc_seed[LSB+:WIDTH];
        end else if (inc_step_q == slice + 1) begin
          value_q <= value_sum[WIDTH-1:0];
        end
      end

      assign counter[LSB+:WIDTH] = value_q;
    end
  endgenerate

  mrm_stsgen_aes #(
      .ROUNDS(AES_ROUNDS)
  ) aes (
      .clk       (clk),
      .rst_n     (rst_n),
      .wipe      (job_stop),
      .key_load  (job_start),
      .key_in    (select_key),
      .start     (aes_start),
      .counter_in(counter),
      .busy      (aes_busy),
      .done      (aes_done),
      .block_out (aes_block)
  );

  mrm_stsgen_ksbuf #(
      .DEPTH  (BUFFER_DEPTH),
      .WIDTH  (STS_BLOCK_W),
      .PTR_W  (BUFFER_PTR_W),
      .COUNT_W(BUFFER_COUNT_W)
  ) ksbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (job_stop),
      .push     (aes_done),
      .push_data(aes_block),
      .out_valid(sts_blk_valid),
      .out_ready(sts_blk_ready),
      .out_data (sts_blk_data),
      .count    (buffer_count)
  );

  // Outputs
  assign sts_loaded = {{(MRM_KEY_SLOTS - SLOTS) {1'b0}}, slot_loaded};
  assign sts_exhausted = {{(MRM_KEY_SLOTS - SLOTS) {1'b0}}, slot_exhausted};
  assign sts_key_ack = key_ack_q;
  assign sts_key_ok = key_ok_q;
  assign sts_zeroize_job = zeroize_job_q;

endmodule
