// Zeroization bound proof harness

// All eight key slots. Two AES rounds (reduced size) so that blocks are in
// flight and in the buffer early in the trace, and seeds below 2^26.
module mrm_stsgen_zeroize_formal (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_key_stage_we,
    input logic [   1:0] reg_key_stage_idx,
    input logic [  31:0] reg_key_stage_wdata,
    input logic          reg_key_cmd_we,
    input logic [  10:0] reg_key_cmd,
    input logic [1023:0] desc_in,
    input logic          seq_key_req,
    input logic          seq_end,
    input logic          sts_blk_ready
);

  `include "mrm_defs.vh"

  localparam int Slots = 8;
  localparam int Rounds = 2;
  localparam int Bound = MRM_ZEROIZE_BOUND;
  localparam logic [1:0] SeqIdle = 2'd0;
  localparam logic [1:0] SeqCheck = 2'd1;
  localparam logic [1:0] SeqJob = 2'd2;

  logic [   1:0] seq_state_q;
  logic [1023:0] desc_q;
  logic [1023:0] seq_desc;
  logic          seq_arm;
  logic [   7:0] sts_loaded;
  logic [   7:0] sts_exhausted;
  logic          sts_busy;
  logic          sts_key_ack;
  logic          sts_key_ok;
  logic          sts_zeroize_job;
  logic          sts_blk_valid;
  logic [ 127:0] sts_blk_data;

  // Sequencer model: descriptor held from the request to the job end
  assign seq_desc = (seq_state_q == SeqIdle) ? desc_in : desc_q;
  assign seq_arm  = (seq_state_q == SeqJob);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SeqIdle;
      desc_q <= '0;
    end else begin
      desc_q <= seq_desc;
      case (seq_state_q)
        SeqIdle:  if (seq_key_req) seq_state_q <= SeqCheck;
        SeqCheck: if (sts_key_ack) seq_state_q <= sts_key_ok ? SeqJob : SeqIdle;
        default:  if (seq_end || sts_zeroize_job) seq_state_q <= SeqIdle;
      endcase
    end
  end

  mrm_stsgen #(
      .SLOTS     (Slots),
      .AES_ROUNDS(Rounds)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(reg_key_stage_wdata),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .sts_loaded         (sts_loaded),
      .sts_exhausted      (sts_exhausted),
      .sts_busy           (sts_busy),
      .seq_desc           (seq_desc),
      .seq_key_req        (seq_key_req),
      .sts_key_ack        (sts_key_ack),
      .sts_key_ok         (sts_key_ok),
      .seq_arm            (seq_arm),
      .seq_end            (seq_end),
      .sts_zeroize_job    (sts_zeroize_job),
      .sts_blk_valid      (sts_blk_valid),
      .sts_blk_ready      (sts_blk_ready),
      .sts_blk_data       (sts_blk_data)
  );

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb assume (first_q ? !rst_n : rst_n);

  // Register traffic as regs passes it on
  logic [2:0] cmd_kind;
  logic [2:0] cmd_slot;
  logic [2:0] desc_slot;
  logic       zeroize_any;
  assign cmd_kind = reg_key_cmd[10:8];
  assign cmd_slot = reg_key_cmd[2:0];
  assign desc_slot = seq_desc[MRM_D_SLOT_LSB+:MRM_D_SLOT_W];
  assign zeroize_any = reg_key_cmd_we && (reg_key_cmd[9] || reg_key_cmd[10]);
  always_comb begin
    assume (!(reg_key_stage_we && reg_key_cmd_we));
    assume (!reg_key_cmd_we || cmd_kind == 3'b001 || cmd_kind == 3'b010 || cmd_kind == 3'b100);
    assume (!(reg_key_cmd_we && reg_key_cmd[8] && sts_busy));
    assume (!(reg_key_cmd_we && reg_key_cmd[8] && seq_arm && cmd_slot == desc_slot));
    assume (!(seq_key_req && seq_state_q != SeqIdle));
  end

  // Seeds are kept below 2^26. Clearing does not depend on the mark value,
  // and this keeps the solver off the 129-bit range arithmetic.
  always_comb
    assume (desc_in[MRM_D_SEED_LSB+:96] == '0 && desc_in[MRM_D_SEED_LSB+96+:32] < 32'h0400_0000);

  // Reference for the job zeroize pulse
  logic job_hit_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_hit_q <= 1'b0;
    else
      job_hit_q <= zeroize_any && (reg_key_cmd[10] || cmd_slot == desc_slot) &&
        (seq_arm || dut.job_active_q);
  end
  always_comb if (rst_n) assert (sts_zeroize_job == job_hit_q);

  // Every cleared item must be zero from the cycle after the command and
  // BUSY low from the second, well inside the 16-cycle bound. Checking from
  // the first cycle lets a shallow trace cover zeroizes late in a job.

  // Staging words and BUSY, counted from the last zeroize
  logic [4:0] stage_age_q;
  logic [4:0] busy_age_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_age_q <= '0;
      busy_age_q  <= '0;
    end else begin
      if (zeroize_any) stage_age_q <= 5'd1;
      else if (reg_key_stage_we) stage_age_q <= '0;
      else if (stage_age_q != 0 && stage_age_q < Bound) stage_age_q <= stage_age_q + 1'b1;
      if (zeroize_any) busy_age_q <= 5'd1;
      else if (busy_age_q != 0 && busy_age_q < Bound) busy_age_q <= busy_age_q + 1'b1;
    end
  end
  always_comb begin
    if (rst_n && stage_age_q != 0) assert (dut.keystore.stage_q == '0);
    if (rst_n && busy_age_q >= 2) assert (!sts_busy);
  end

  // Every covered slot, counted from its zeroize until its next commit
  genvar slot;
  for (slot = 0; slot < Slots; slot++) begin : g_slot
    logic [4:0] age_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) age_q <= '0;
      else if (zeroize_any && (reg_key_cmd[10] || cmd_slot == slot)) age_q <= 5'd1;
      else if (reg_key_cmd_we && reg_key_cmd[8] && cmd_slot == slot) age_q <= '0;
      else if (age_q != 0 && age_q < Bound) age_q <= age_q + 1'b1;
    end
    always_comb begin
      if (rst_n && age_q != 0) begin
        assert (dut.keystore.key_q[slot*128+:128] == '0);
        assert (dut.keystore.mark_q[slot*129+:129] == '0);
        assert (!dut.keystore.loaded_q[slot]);
      end
    end
  end

  // Job state, counted from a zeroize of the job's slot until a new job
  logic [4:0] job_age_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_age_q <= '0;
    else if (dut.job_hit) job_age_q <= 5'd1;
    else if (dut.job_start) job_age_q <= '0;
    else if (job_age_q != 0 && job_age_q < Bound) job_age_q <= job_age_q + 1'b1;
  end
  always_comb begin
    if (rst_n && job_age_q != 0) begin
      assert (dut.aes.state_q == '0);
      assert (dut.aes.round_key_q == '0);
      assert (dut.aes.cipher_key_q == '0);
      assert (dut.aes.key_temp_q == '0);
      assert (dut.ksbuf.entries_q == '0);
      assert (dut.ksbuf.count_q == '0);
      assert (!sts_blk_valid);
    end
  end

endmodule
