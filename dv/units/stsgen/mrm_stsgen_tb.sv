// Keystream unit testbench

`timescale 1ns / 1ps

module mrm_stsgen_tb;

  `include "mrm_defs.vh"

  localparam int BlockBits = 128;
  localparam int AckTimeout = 40;
  localparam int FirstBlockLimit = 32;
  localparam int BlockTimeout = 2000;
  localparam int QuietCycles = 64;
  localparam int ZeroizeBound = MRM_ZEROIZE_BOUND;

  // FIPS-197 appendix C.1, AES-128
  localparam logic [127:0] FipsKey = 128'h000102030405060708090a0b0c0d0e0f;
  localparam logic [127:0] FipsPlain = 128'h00112233445566778899aabbccddeeff;
  localparam logic [127:0] FipsCipher = 128'h69c4e0d86a7b0430d8cdb78070b4c55a;

  logic                  clk;
  logic                  rst_n;
  logic                  reg_key_stage_we;
  logic [           1:0] reg_key_stage_idx;
  logic [          31:0] reg_key_stage_wdata;
  logic                  reg_key_cmd_we;
  logic [          10:0] reg_key_cmd;
  logic [           7:0] sts_loaded;
  logic [           7:0] sts_exhausted;
  logic                  sts_busy;
  logic [MRM_DESC_W-1:0] seq_desc;
  logic                  seq_key_req;
  logic                  sts_key_ack;
  logic                  sts_key_ok;
  logic                  seq_arm;
  logic                  seq_end;
  logic                  sts_zeroize_job;
  logic                  sts_blk_valid;
  logic                  sts_blk_ready;
  logic [ BlockBits-1:0] sts_blk_data;

  mrm_stsgen dut (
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int jobs_run = 0;
  int blocks_checked = 0;
  int ready_pct = 70;
  int cycle = 0;
  bit drive_now = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic idle_inputs();
    reg_key_stage_we = 1'b0;
    reg_key_stage_idx = 2'd0;
    reg_key_stage_wdata = 32'd0;
    reg_key_cmd_we = 1'b0;
    reg_key_cmd = 11'd0;
    seq_key_req = 1'b0;
    seq_end = 1'b0;
  endtask

  // Drive one cycle of a KEY_CMD write
  task automatic key_cmd(input logic [10:0] command);
    @(negedge clk);
    reg_key_cmd_we = 1'b1;
    reg_key_cmd = command;
    @(negedge clk);
    reg_key_cmd_we = 1'b0;
    reg_key_cmd = 11'd0;
    if (command[9] || command[10]) check(sts_busy, "sts_busy low in the cycle after a zeroize");
  endtask

  // With drive_now set, the first word goes out in the current cycle
  task automatic commit_key(input int slot, input logic [127:0] key);
    for (int word = 0; word < 4; word++) begin
      if (!drive_now) @(negedge clk);
      drive_now = 1'b0;
      reg_key_stage_we = 1'b1;
      reg_key_stage_idx = word[1:0];
      reg_key_stage_wdata = key[127-32*word-:32];
    end
    @(negedge clk);
    reg_key_stage_we = 1'b0;
    reg_key_cmd_we = 1'b1;
    reg_key_cmd = {3'b001, 5'd0, slot[2:0]};
    @(negedge clk);
    reg_key_cmd_we = 1'b0;
    reg_key_cmd = 11'd0;
  endtask

  // Wait for sts_busy to fall within the bound
  task automatic wait_zeroized(input string what);
    int waited = 0;
    while (sts_busy && waited <= ZeroizeBound) begin
      @(negedge clk);
      waited++;
    end
    check(!sts_busy, $sformatf("%s: sts_busy still high after %0d cycles", what, ZeroizeBound));
  endtask

  task automatic zeroize(input int slot, input bit all);
    key_cmd(all ? 11'b100_0000_0000 : {3'b010, 5'd0, slot[2:0]});
    wait_zeroized("zeroize");
  endtask

  task automatic set_desc(input int slot, input int nseg_minus_one, input int lengths[4],
                          input logic [127:0] seed);
    seq_desc = '0;
    seq_desc[MRM_D_SLOT_LSB+:MRM_D_SLOT_W] = slot[2:0];
    seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W] = nseg_minus_one[1:0];
    seq_desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W] = lengths[0][12:0];
    seq_desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W] = lengths[1][12:0];
    seq_desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W] = lengths[2][12:0];
    seq_desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W] = lengths[3][12:0];
    for (int word = 0; word < 4; word++) begin
      seq_desc[MRM_D_SEED_LSB+32*word+:32] = seed[127-32*word-:32];
    end
  endtask

  // Key check, returns the ok bit and the cycles to the ack
  task automatic key_check(output bit ok);
    int waited = 0;
    @(negedge clk);
    seq_key_req = 1'b1;
    @(negedge clk);
    seq_key_req = 1'b0;
    while (!sts_key_ack && waited < AckTimeout) begin
      check(!sts_blk_valid, "block offered before the key check answered");
      @(negedge clk);
      waited++;
    end
    check(sts_key_ack, "no sts_key_ack");
    ok = sts_key_ok;
  endtask

  // Key check with a KEY_CMD or a job end three cycles into it
  task automatic key_check_disturbed(input string action, input int slot, output bit ok);
    int waited = 0;
    @(negedge clk);
    seq_key_req = 1'b1;
    @(negedge clk);
    seq_key_req = 1'b0;
    repeat (2) @(negedge clk);
    if (action == "check_end") begin
      seq_end = 1'b1;
    end else begin
      reg_key_cmd_we = 1'b1;
      reg_key_cmd = {(action == "check_commit") ? 3'b001 : 3'b010, 5'd0, slot[2:0]};
    end
    @(negedge clk);
    seq_end = 1'b0;
    reg_key_cmd_we = 1'b0;
    reg_key_cmd = 11'd0;
    while (!sts_key_ack && waited < AckTimeout) begin
      @(negedge clk);
      waited++;
    end
    check(sts_key_ack, "no sts_key_ack after a disturbed check");
    ok = sts_key_ok;
    wait_zeroized("zeroize during the key check");
  endtask

  task automatic end_job();
    @(negedge clk);
    seq_end = 1'b1;
    seq_arm = 1'b0;
    @(negedge clk);
    seq_end = 1'b0;
    check(!sts_blk_valid, "block offered after seq_end");
  endtask

  // Take one block with random ready and compare it. Ready stays low
  // outside this task, so no block leaves unseen.
  task automatic take_block(input logic [127:0] expected, input string what);
    int waited = 0;
    bit taken = 1'b0;
    @(negedge clk);
    while (!taken && waited < BlockTimeout) begin
      sts_blk_ready = ($urandom_range(99) < ready_pct);
      @(posedge clk);
      if (sts_blk_valid && sts_blk_ready) begin
        taken = 1'b1;
        check(sts_blk_data == expected, $sformatf(
              "%s: block %h, expected %h", what, sts_blk_data, expected));
        blocks_checked++;
      end
      @(negedge clk);
      waited++;
    end
    sts_blk_ready = 1'b0;
    check(taken, $sformatf("%s: block not delivered", what));
  endtask

  task automatic expect_quiet(input string what);
    for (int i = 0; i < QuietCycles; i++) begin
      @(posedge clk);
      check(!sts_blk_valid, $sformatf("%s: unexpected block", what));
    end
    @(negedge clk);
  endtask

  // FIPS-197 known answer through a one-block job
  task automatic fips_known_answer();
    bit ok;
    int lengths[4] = '{128, 0, 0, 0};
    $display("stsgen: FIPS-197 AES-128 known answer");
    commit_key(0, FipsKey);
    set_desc(0, 0, lengths, FipsPlain);
    key_check(ok);
    check(ok, "FIPS job refused");
    seq_arm = 1'b1;
    take_block(FipsCipher, "FIPS-197");
    expect_quiet("FIPS-197 job after its block");
    end_job();
    zeroize(0, 1'b1);
    check(sts_loaded == 8'h00, "slots loaded after zeroize all");
  endtask

  // Check the cleared job state inside the design
  task automatic check_job_state_clear(input string what);
    check(dut.aes.state_q == '0, $sformatf("%s: AES state not clear", what));
    check(dut.aes.round_key_q == '0, $sformatf("%s: round key not clear", what));
    check(dut.aes.cipher_key_q == '0, $sformatf("%s: cipher key not clear", what));
    check(dut.ksbuf.entries_q == '0, $sformatf("%s: keystream buffer not clear", what));
    check(dut.ksbuf.count_q == '0, $sformatf("%s: keystream buffer not empty", what));
  endtask

  // Play the script from the vector generator
  task automatic run_script(input string path);
    int fd;
    string op;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      errors++;
      return;
    end
    forever begin
      code = $fscanf(fd, "%s", op);
      if (code != 1 || op == "done") break;
      if (op == "commit") begin
        int slot;
        logic [127:0] key;
        code = $fscanf(fd, "%d %h", slot, key);
        commit_key(slot, key);
      end else if (op == "zeroize") begin
        int slot;
        code = $fscanf(fd, "%d", slot);
        zeroize(slot, 1'b0);
      end else if (op == "zeroize_all") begin
        zeroize(0, 1'b1);
      end else if (op == "status") begin
        logic [7:0] loaded;
        logic [7:0] exhausted;
        code = $fscanf(fd, "%h %h", loaded, exhausted);
        check(sts_loaded == loaded, $sformatf("sts_loaded %h, expected %h", sts_loaded, loaded));
        check(sts_exhausted == exhausted, $sformatf(
              "sts_exhausted %h, expected %h", sts_exhausted, exhausted));
      end else if (op == "job") begin
        run_job(fd);
      end else begin
        $display("ERROR: unknown script step %s", op);
        errors++;
        break;
      end
    end
    $fclose(fd);
  endtask

  task automatic read_block(input int fd, output logic [127:0] block);
    string op;
    int code;
    code = $fscanf(fd, "%s %h", op, block);
    if (code != 2 || op != "blk") begin
      $display("ERROR: script block line missing");
      errors++;
    end
  endtask

  task automatic run_job(input int fd);
    int slot, nseg_minus_one, blocks, consume, action_slot, code, ack_cycle, waited;
    int lengths[4];
    logic [127:0] seed;
    logic [127:0] block;
    bit expect_ok, ok, self_hit, pulse_seen;
    string action;
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %h %d %d %d %s %d",
        slot,
        nseg_minus_one,
        lengths[0],
        lengths[1],
        lengths[2],
        lengths[3],
        seed,
        expect_ok,
        blocks,
        consume,
        action,
        action_slot
    );
    jobs_run++;
    $display("stsgen: job %0d slot %0d seed %h blocks %0d, %s after %0d", jobs_run, slot, seed,
             blocks, action, consume);
    set_desc(slot, nseg_minus_one, lengths, seed);
    if (action == "check_zeroize" || action == "check_commit" || action == "check_end") begin
      key_check_disturbed(action, action_slot, ok);
    end else begin
      key_check(ok);
    end
    check(ok == expect_ok, $sformatf("job %0d: key check %0d, expected %0d", jobs_run, ok, expect_ok
          ));
    if (!ok) begin
      expect_quiet("refused job");
      end_job();
      return;
    end
    seq_arm = 1'b1;

    // The buffer fills before anyone asks
    ack_cycle = cycle;
    waited = 0;
    while (!sts_blk_valid && waited < FirstBlockLimit) begin
      @(negedge clk);
      waited++;
    end
    check(sts_blk_valid, $sformatf(
          "job %0d: no block %0d cycles after the ack", jobs_run, FirstBlockLimit));

    for (int i = 0; i < consume; i++) begin
      read_block(fd, block);
      take_block(block, $sformatf("job %0d block %0d", jobs_run, i));
    end

    if (action == "end" || action == "check_zeroize" || action == "check_commit" ||
        action == "check_end") begin
      expect_quiet("job after its last block");
      end_job();
    end else if (action == "abort") begin
      end_job();
      check_job_state_clear("abort");
      expect_quiet("after abort");
    end else if (action == "reset") begin
      @(negedge clk);
      rst_n   = 1'b0;
      seq_arm = 1'b0;
      repeat (3) @(negedge clk);
      check(!sts_blk_valid && sts_loaded == 8'h00 && !sts_key_ack, "state left in reset");
      check_job_state_clear("reset");
      rst_n = 1'b1;
      drive_now = 1'b1;
    end else begin
      self_hit   = (action == "zeroize_all") || (action_slot == slot);
      pulse_seen = 1'b0;
      @(negedge clk);
      reg_key_cmd_we = 1'b1;
      reg_key_cmd = (action == "zeroize_all") ? 11'b100_0000_0000 : {3'b010, 5'd0,
                                                                   action_slot[2:0]};
      for (int i = 0; i < ZeroizeBound; i++) begin
        @(negedge clk);
        reg_key_cmd_we = 1'b0;
        reg_key_cmd = 11'd0;
        if (i == 0) check(sts_busy, "sts_busy low in the cycle after a zeroize");
        if (sts_zeroize_job) pulse_seen = 1'b1;
      end
      check(pulse_seen == self_hit, $sformatf(
            "job %0d: sts_zeroize_job %0d, expected %0d", jobs_run, pulse_seen, self_hit));
      check(!sts_busy, "sts_busy high past the zeroize bound");
      if (action == "zeroize_all") begin
        check(sts_loaded == 8'h00, "slots loaded after zeroize all");
      end else begin
        check(!sts_loaded[action_slot], "zeroized slot still loaded");
      end
      if (self_hit) begin
        check(!sts_blk_valid, "block offered after the job's slot was zeroized");
        check_job_state_clear("zeroize");
        end_job();
        expect_quiet("after zeroize");
      end else begin
        for (int i = consume; i < blocks; i++) begin
          read_block(fd, block);
          take_block(block, $sformatf("job %0d block %0d after zeroize", jobs_run, i));
        end
        expect_quiet("job after its last block");
        end_job();
      end
    end
  endtask

  initial begin
    string path;
    idle_inputs();
    seq_desc = '0;
    seq_arm = 1'b0;
    sts_blk_ready = 1'b0;
    if (!$value$plusargs("vectors=%s", path)) path = "build/stsgen/vectors.txt";
    void'($value$plusargs("ready_pct=%d", ready_pct));

    // Assert reset with an edge, so flops leave their random start at once
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fips_known_answer();
    $display("stsgen: playing %s with ready at %0d%%", path, ready_pct);
    run_script(path);

    $display("stsgen: %0d jobs, %0d blocks compared, %0d checks, %0d errors", jobs_run,
             blocks_checked, checks, errors);
    if (errors == 0 && jobs_run > 0 && blocks_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #2000000;
    $display("ERROR: simulation time-out");
    $display("TEST FAILED");
    $finish;
  end

endmodule
