// Keystream freshness and isolation proof harness

// Copies a and b see the same register and job traffic and differ only in
// the key bits written to the staging words. Reduced size: two key slots,
// and two AES rounds so that a block takes 5 cycles instead of 21.
module mrm_stsgen_keystream_formal (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_key_stage_we,
    input logic [   1:0] reg_key_stage_idx,
    input logic [  31:0] stage_wdata_a,
    input logic [  31:0] stage_wdata_b,
    input logic          reg_key_cmd_we,
    input logic [  10:0] reg_key_cmd,
    input logic [1023:0] desc_in,
    input logic          seq_key_req,
    input logic          seq_end,
    input logic          sts_blk_ready
);

  `include "mrm_defs.vh"

  localparam int Slots = 2;
  localparam int Rounds = 2;
  localparam logic [1:0] SeqIdle = 2'd0;
  localparam logic [1:0] SeqCheck = 2'd1;
  localparam logic [1:0] SeqJob = 2'd2;
  localparam logic [128:0] Top = {1'b1, 128'd0};

  logic [   1:0] seq_state_q;
  logic [1023:0] desc_q;
  logic [1023:0] seq_desc;
  logic          seq_arm;

  logic [   7:0] loaded_a;
  logic [   7:0] loaded_b;
  logic [   7:0] exhausted_a;
  logic [   7:0] exhausted_b;
  logic          busy_a;
  logic          busy_b;
  logic          ack_a;
  logic          ack_b;
  logic          ok_a;
  logic          ok_b;
  logic          zeroize_job_a;
  logic          zeroize_job_b;
  logic          valid_a;
  logic          valid_b;
  logic [ 127:0] data_a;
  logic [ 127:0] data_b;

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
        SeqCheck: if (ack_a) seq_state_q <= ok_a ? SeqJob : SeqIdle;
        default:  if (seq_end) seq_state_q <= SeqIdle;
      endcase
    end
  end

  mrm_stsgen #(
      .SLOTS     (Slots),
      .AES_ROUNDS(Rounds)
  ) copy_a (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(stage_wdata_a),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .sts_loaded         (loaded_a),
      .sts_exhausted      (exhausted_a),
      .sts_busy           (busy_a),
      .seq_desc           (seq_desc),
      .seq_key_req        (seq_key_req),
      .sts_key_ack        (ack_a),
      .sts_key_ok         (ok_a),
      .seq_arm            (seq_arm),
      .seq_end            (seq_end),
      .sts_zeroize_job    (zeroize_job_a),
      .sts_blk_valid      (valid_a),
      .sts_blk_ready      (sts_blk_ready),
      .sts_blk_data       (data_a)
  );

  mrm_stsgen #(
      .SLOTS     (Slots),
      .AES_ROUNDS(Rounds)
  ) copy_b (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(stage_wdata_b),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .sts_loaded         (loaded_b),
      .sts_exhausted      (exhausted_b),
      .sts_busy           (busy_b),
      .seq_desc           (seq_desc),
      .seq_key_req        (seq_key_req),
      .sts_key_ack        (ack_b),
      .sts_key_ok         (ok_b),
      .seq_arm            (seq_arm),
      .seq_end            (seq_end),
      .sts_zeroize_job    (zeroize_job_b),
      .sts_blk_valid      (valid_b),
      .sts_blk_ready      (sts_blk_ready),
      .sts_blk_data       (data_b)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Register traffic as regs passes it on
  logic [2:0] cmd_kind;
  logic [2:0] cmd_slot;
  logic [2:0] desc_slot;
  assign cmd_kind  = reg_key_cmd[10:8];
  assign cmd_slot  = reg_key_cmd[2:0];
  assign desc_slot = seq_desc[MRM_D_SLOT_LSB+:MRM_D_SLOT_W];
  always_comb begin
    assume (!(reg_key_stage_we && reg_key_cmd_we));
    assume (!reg_key_cmd_we || cmd_kind == 3'b001 || cmd_kind == 3'b010 || cmd_kind == 3'b100);
    assume (!(reg_key_cmd_we && reg_key_cmd[8] && busy_a));
    assume (!(reg_key_cmd_we && reg_key_cmd[8] && seq_arm && cmd_slot == desc_slot));
    assume (!(seq_key_req && (seq_state_q != SeqIdle || !rst_n)));
  end

  // Used segment lengths are in range, as seq validates them
  logic [1:0] segments_minus_one;
  logic [12:0] seg_len[4];
  assign segments_minus_one = seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W];
  assign seg_len[0] = seq_desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W];
  assign seg_len[1] = seq_desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W];
  assign seg_len[2] = seq_desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W];
  assign seg_len[3] = seq_desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W];
  always_comb begin
    for (int segment = 0; segment < 4; segment++) begin
      if (segment <= segments_minus_one) begin
        assume (seg_len[segment] >= 13'd64 && seg_len[segment] <= 13'd4096);
      end
    end
  end

  // Reference range of the request
  logic [ 14:0] ref_pulses;
  logic [  7:0] ref_blocks;
  logic [127:0] ref_seed;
  logic [128:0] ref_end;
  assign ref_pulses = 15'(seg_len[0]) + ((segments_minus_one >= 2'd1) ? 15'(seg_len[1]) : 15'd0) +
      ((segments_minus_one >= 2'd2) ? 15'(seg_len[2]) : 15'd0) +
      ((segments_minus_one == 2'd3) ? 15'(seg_len[3]) : 15'd0);
  assign ref_blocks = ref_pulses[14:7] + 8'(|ref_pulses[6:0]);
  assign ref_seed = {
    seq_desc[MRM_D_SEED_LSB+:32],
    seq_desc[MRM_D_SEED_LSB+32+:32],
    seq_desc[MRM_D_SEED_LSB+64+:32],
    seq_desc[MRM_D_SEED_LSB+96+:32]
  };
  assign ref_end = {1'b0, ref_seed} + 129'(ref_blocks);

`ifdef STSGEN_PROVE_RANGE
  // Check invariants: before slice k, the low 26k bits of SEED + NB and of
  // the SEED against mark compare are done. They hand the solver the
  // sliced arithmetic one step at a time.
  logic [129:0] seed_pad;
  logic [129:0] mark_pad;
  logic         check_clean;
  assign seed_pad = {2'b00, ref_seed};
  assign mark_pad = {1'b0, copy_a.select_mark};
  assign check_clean = rst_n && !copy_a.key_cancel_q;

  always_comb begin
    if (check_clean && copy_a.check.step_q == 4'd2) begin
      assert (copy_a.check.pulses_q == ref_pulses);
    end
    if (check_clean && copy_a.check.step_q == 4'd3) begin
      assert (!copy_a.check.carry_q && !copy_a.check.below_q && !copy_a.check.low_nonzero_q);
    end
    if (check_clean && copy_a.check.step_q >= 4'd3 && copy_a.check.step_q <= 4'd8) begin
      assert (copy_a.check.blocks_q == ref_blocks);
    end
  end

  for (genvar done_slices = 1; done_slices <= 5; done_slices++) begin : g_prefix
    localparam int Width = 26 * done_slices;
    localparam int LowWidth = (Width < 128) ? Width : 128;
    always_comb begin
      if (check_clean && copy_a.check.step_q == 4'(3 + done_slices)) begin
        assert ({copy_a.check.carry_q, copy_a.check.end_q[Width-1:0]} ==
                {1'b0, seed_pad[Width-1:0]} + (Width + 1)'(ref_blocks));
        assert (copy_a.check.below_q == (seed_pad[Width-1:0] < mark_pad[Width-1:0]));
        assert (copy_a.check.low_nonzero_q == (|copy_a.check.end_q[LowWidth-1:0]));
      end
    end
  end

  // Mark of the descriptor's slot, read here rather than through the design
  logic [128:0] slot_mark;
  assign slot_mark = (desc_slot == 3'd0) ? copy_a.keystore.mark_q[0+:129] :
      (desc_slot == 3'd1) ? copy_a.keystore.mark_q[129+:129] : 129'd0;

  // The reserved range is the request's own, at or above the old mark and
  // not past 2^128, and the new mark is its end
  always_comb begin
    if (rst_n && copy_a.job_start) begin
      assert ({1'b0, ref_seed} >= slot_mark);
      assert (copy_a.check_end == ref_end);
      assert (!ref_end[128] || ref_end[127:0] == 128'd0);
      assert (copy_a.check_blocks == ref_blocks);
    end
  end

  // A mark changes only by a reservation, a commit, a zeroize or a reset
  genvar slot;
  for (slot = 0; slot < Slots; slot++) begin : g_mark
    logic [128:0] mark_q;
    logic [128:0] end_q;
    logic         cleared_q;
    logic         reserved_q;
    logic         valid_q;
    always_ff @(posedge clk) begin
      valid_q <= rst_n;
      mark_q <= copy_a.keystore.mark_q[slot*129+:129];
      end_q <= copy_a.check_end;
      cleared_q <= reg_key_cmd_we && (reg_key_cmd[10] || (cmd_slot == slot));
      reserved_q <= copy_a.reserve && (desc_slot == slot);
    end
    always_comb begin
      if (rst_n && valid_q && !cleared_q) begin
        assert (copy_a.keystore.mark_q[slot*129+:129] == (reserved_q ? end_q : mark_q));
      end
    end
  end

`endif

`ifdef STSGEN_PROVE_COUNTER
  // Shadow of copy a: a reference counter that starts at SEED and steps
  // once per block, the block count, and the index of every block from its
  // start to its delivery.
  logic         job_start;
  logic         job_stop;
  logic         aes_start;
  logic         aes_done;
  logic [127:0] counter;
  logic         pop;
  logic [127:0] ref_counter_q;
  logic [127:0] start_counter_q;
  logic [  7:0] job_blocks_q;
  logic [  7:0] started_q;
  logic [  8:0] delivered_q;
  logic [  7:0] inflight_q;
  logic [  7:0] tag0_q;
  logic [  7:0] tag1_q;
  logic [  1:0] tags_q;

  assign job_start = copy_a.job_start;
  assign job_stop  = copy_a.job_stop;
  assign aes_start = copy_a.aes_start;
  assign aes_done  = copy_a.aes_done;
  assign counter   = copy_a.counter;
  assign pop       = valid_a && sts_blk_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_counter_q <= '0;
      start_counter_q <= '0;
      job_blocks_q <= '0;
      started_q <= '0;
      delivered_q <= '0;
      inflight_q <= '0;
      tag0_q <= '0;
      tag1_q <= '0;
      tags_q <= '0;
    end else if (job_stop) begin
      job_blocks_q <= '0;
      started_q <= '0;
      delivered_q <= '0;
      tags_q <= '0;
    end else begin
      if (job_start) begin
        ref_counter_q <= ref_seed;
        job_blocks_q <= ref_blocks;
        started_q <= '0;
        delivered_q <= '0;
      end
      if (aes_start) begin
        ref_counter_q <= ref_counter_q + 1'b1;
        start_counter_q <= counter;
        inflight_q <= started_q;
        started_q <= started_q + 1'b1;
      end
      if (pop) delivered_q <= delivered_q + 1'b1;
      case ({
        aes_done, pop
      })
        2'b10: begin
          if (tags_q == 2'd0) tag0_q <= inflight_q;
          else tag1_q <= inflight_q;
          tags_q <= tags_q + 1'b1;
        end
        2'b01: begin
          tag0_q <= tag1_q;
          tags_q <= tags_q - 1'b1;
        end
        2'b11: begin
          if (tags_q == 2'd1) tag0_q <= inflight_q;
          else begin
            tag0_q <= tag1_q;
            tag1_q <= inflight_q;
          end
        end
        default: ;
      endcase
    end
  end

  // Block i of a job encrypts SEED + i, with i below NB, and blocks leave
  // in start order, so every delivered counter is fresh and increasing
  always_comb begin
    if (rst_n && aes_start) begin
      assert (started_q < job_blocks_q);
      assert (counter == ref_counter_q);
    end
    if (rst_n && pop) begin
      assert (tags_q != 2'd0);
      assert (9'(tag0_q) == delivered_q);
    end
    if (rst_n) begin
      assert (tags_q == copy_a.buffer_count);
    end
  end

  // Increment invariants: with k slices done, the low 26k bits already
  // follow the reference and the carry is that of the low bits
  always_comb begin
    if (rst_n && copy_a.job_active_q && copy_a.inc_step_q == 3'd0 && started_q != 8'd0) begin
      assert (counter == ((started_q == job_blocks_q) ? start_counter_q : ref_counter_q));
    end
  end
  for (genvar done_slices = 0; done_slices < 5; done_slices++) begin : g_increment
    localparam int Width = 26 * done_slices;
    always_comb begin
      if (rst_n && copy_a.job_active_q && copy_a.inc_step_q == 3'(done_slices + 1)) begin
        if (done_slices == 0) begin
          assert (copy_a.inc_carry_q && counter == start_counter_q);
        end else begin
          assert (counter[Width-1:0] == ref_counter_q[Width-1:0]);
          assert (counter[127:Width] == start_counter_q[127:Width]);
          assert (copy_a.inc_carry_q == (&start_counter_q[Width-1:0]));
        end
      end
    end
  end

`endif

`ifdef STSGEN_PROVE_ISOLATION
  // Every control register of the two copies matches, so no key bit steers
  // the unit. Checked each cycle, this also hands the solver the previous
  // cycle's match.
  logic [1023:0] control_a;
  logic [1023:0] control_b;
  assign control_a = {
    copy_a.keystore.mark_q,
    copy_a.keystore.loaded_q,
    copy_a.keystore.busy_q,
    copy_a.check.step_q,
    copy_a.check.pair_sum0_q,
    copy_a.check.pair_sum1_q,
    copy_a.check.pulses_q,
    copy_a.check.blocks_q,
    copy_a.check.carry_q,
    copy_a.check.below_q,
    copy_a.check.low_nonzero_q,
    copy_a.check.end_q,
    copy_a.key_cancel_q,
    copy_a.end_cancel_q,
    copy_a.job_active_q,
    copy_a.blocks_left_q,
    copy_a.inc_step_q,
    copy_a.inc_carry_q,
    copy_a.counter,
    copy_a.aes.round_q,
    copy_a.aes.phase_q,
    copy_a.aes.busy_q,
    copy_a.aes.done_q,
    copy_a.ksbuf.write_ptr_q,
    copy_a.ksbuf.read_ptr_q,
    copy_a.ksbuf.count_q
  };
  assign control_b = {
    copy_b.keystore.mark_q,
    copy_b.keystore.loaded_q,
    copy_b.keystore.busy_q,
    copy_b.check.step_q,
    copy_b.check.pair_sum0_q,
    copy_b.check.pair_sum1_q,
    copy_b.check.pulses_q,
    copy_b.check.blocks_q,
    copy_b.check.carry_q,
    copy_b.check.below_q,
    copy_b.check.low_nonzero_q,
    copy_b.check.end_q,
    copy_b.key_cancel_q,
    copy_b.end_cancel_q,
    copy_b.job_active_q,
    copy_b.blocks_left_q,
    copy_b.inc_step_q,
    copy_b.inc_carry_q,
    copy_b.counter,
    copy_b.aes.round_q,
    copy_b.aes.phase_q,
    copy_b.aes.busy_q,
    copy_b.aes.done_q,
    copy_b.ksbuf.write_ptr_q,
    copy_b.ksbuf.read_ptr_q,
    copy_b.ksbuf.count_q
  };

  always_comb begin
    if (rst_n) begin
      assert (control_a == control_b);
    end
  end

  // No key bit reaches an output other than the block data
  always_comb begin
    if (rst_n) begin
      assert ({loaded_a, exhausted_a, busy_a, ack_a, ok_a, zeroize_job_a, valid_a} ==
              {loaded_b, exhausted_b, busy_b, ack_b, ok_b, zeroize_job_b, valid_b});
    end
  end
`endif

endmodule
