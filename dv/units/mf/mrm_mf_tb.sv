// Matched filter unit testbench

`timescale 1ns / 1ps

module mrm_mf_tb;

  `include "mrm_defs.vh"

  localparam int Seed = 4242;
  localparam int BuildLimit = 40;

  logic                          clk;
  logic                          rst_n;
  logic [        MRM_DESC_W-1:0] seq_desc;
  logic [         MRM_GEN_W-1:0] seq_mf_gen;
  logic                          ing_bind;
  logic                          rot_valid;
  logic                          rot_sof;
  logic [         MRM_IDX_W-1:0] rot_idx;
  logic [         MRM_ROT_W-1:0] rot_i0;
  logic [         MRM_ROT_W-1:0] rot_q0;
  logic [         MRM_ROT_W-1:0] rot_i1;
  logic [         MRM_ROT_W-1:0] rot_q1;
  logic                          reg_mf_tap_we;
  logic [                   3:0] reg_mf_tap_idx;
  logic [         MRM_TAP_W-1:0] reg_mf_tap_wdata;
  logic                          reg_mf_commit;
  logic [MRM_TAPS*MRM_TAP_W-1:0] mf_taps;
  logic [         MRM_GEN_W-1:0] mf_gen_active;
  logic [         MRM_GEN_W-1:0] mf_gen_committed;
  logic                          mf_pending;
  logic                          mf_building;
  logic                          mf_valid;
  logic                          mf_sof;
  logic [         MRM_IDX_W-1:0] mf_idx;
  logic [          MRM_MF_W-1:0] mf_i0;
  logic [          MRM_MF_W-1:0] mf_q0;
  logic [          MRM_MF_W-1:0] mf_i1;
  logic [          MRM_MF_W-1:0] mf_q1;

  mrm_mf dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_desc        (seq_desc),
      .seq_mf_gen      (seq_mf_gen),
      .ing_bind        (ing_bind),
      .rot_valid       (rot_valid),
      .rot_sof         (rot_sof),
      .rot_idx         (rot_idx),
      .rot_i0          (rot_i0),
      .rot_q0          (rot_q0),
      .rot_i1          (rot_i1),
      .rot_q1          (rot_q1),
      .reg_mf_tap_we   (reg_mf_tap_we),
      .reg_mf_tap_idx  (reg_mf_tap_idx),
      .reg_mf_tap_wdata(reg_mf_tap_wdata),
      .reg_mf_commit   (reg_mf_commit),
      .mf_taps         (mf_taps),
      .mf_gen_active   (mf_gen_active),
      .mf_gen_committed(mf_gen_committed),
      .mf_pending      (mf_pending),
      .mf_building     (mf_building),
      .mf_valid        (mf_valid),
      .mf_sof          (mf_sof),
      .mf_idx          (mf_idx),
      .mf_i0           (mf_i0),
      .mf_q0           (mf_q0),
      .mf_i1           (mf_i1),
      .mf_q1           (mf_q1)
  );

  // Reference state
  typedef struct {
    logic sof;
    int   idx;
    int   value[4];
  } expected_t;

  int        shadow_taps     [MRM_TAPS];
  int        gen_taps        [      16] [MRM_TAPS];
  int        model_committed;
  int        frame_taps      [MRM_TAPS];
  int        frame_shift;
  int        hist_i          [       $];
  int        hist_q          [       $];
  expected_t expected        [       $];
  int        errors;
  int        compared;
  int        frames;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int to_signed(input int value, input int width);
    int v;
    v = value & ((1 << width) - 1);
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  // Direct form with rounding and clamp
  function automatic int filter(input int samples[$], input int n);
    longint acc;
    longint rounded;
    acc = 0;
    for (int k = 0; k < MRM_TAPS; k++) begin
      if (n - k >= 0) acc += longint'(frame_taps[k]) * longint'(samples[n-k]);
    end
    if (frame_shift > 0) rounded = (acc + (longint'(1) << (frame_shift - 1))) >>> frame_shift;
    else rounded = acc;
    if (rounded > longint'(MRM_MF_MAX)) rounded = longint'(MRM_MF_MAX);
    if (rounded < -longint'(MRM_MF_MAX)) rounded = -longint'(MRM_MF_MAX);
    return int'(rounded);
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, message);
  endtask

  // Compare every output pair
  always @(posedge clk) begin
    if (rst_n && mf_valid) begin
      expected_t want;
      int got[4];
      got[0] = to_signed(int'(mf_i0), MRM_MF_W);
      got[1] = to_signed(int'(mf_q0), MRM_MF_W);
      got[2] = to_signed(int'(mf_i1), MRM_MF_W);
      got[3] = to_signed(int'(mf_q1), MRM_MF_W);
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        want = expected.pop_front();
        if (mf_sof !== want.sof || int'(mf_idx) != want.idx)
          fail($sformatf("sof/idx %0b/%0d, expected %0b/%0d", mf_sof, mf_idx, want.sof, want.idx));
        for (int lane = 0; lane < 4; lane++) begin
          if (got[lane] != want.value[lane])
            fail($sformatf(
                 "idx %0d lane %0d: got %0d expected %0d",
                 want.idx,
                 lane,
                 got[lane],
                 want.value[lane]
                 ));
        end
        compared += 4;
      end
    end
  end

  task automatic idle_inputs();
    ing_bind <= 1'b0;
    rot_valid <= 1'b0;
    rot_sof <= 1'b0;
    reg_mf_tap_we <= 1'b0;
    reg_mf_commit <= 1'b0;
  endtask

  task automatic write_tap(input int index, input int value);
    @(negedge clk);
    reg_mf_tap_we <= 1'b1;
    reg_mf_tap_idx <= 4'(index);
    reg_mf_tap_wdata <= 8'(value);
    if (!mf_pending) shadow_taps[index] = value;
    @(negedge clk);
    reg_mf_tap_we <= 1'b0;
  endtask

  task automatic commit();
    @(negedge clk);
    reg_mf_commit <= 1'b1;
    if (!mf_pending) begin
      model_committed = (model_committed + 1) % 16;
      gen_taps[model_committed] = shadow_taps;
    end
    @(negedge clk);
    reg_mf_commit <= 1'b0;
  endtask

  function automatic int random_tap(input int style);
    case (style)
      0: return $urandom_range(0, 255) - 128;
      1: return ($urandom_range(0, 1) != 0) ? 127 : -128;
      default: return $urandom_range(0, 40) - 20;
    endcase
  endfunction

  task automatic wait_build();
    int cycles;
    cycles = 0;
    while (mf_building) begin
      @(negedge clk);
      cycles++;
      if (cycles > BuildLimit) begin
        fail("table build does not end");
        break;
      end
    end
  endtask

  // Bind a job needing the given generation
  task automatic bind_job(input int generation, input int shift);
    @(negedge clk);
    seq_mf_gen <= 4'(generation);
    seq_desc <= '0;
    seq_desc[MRM_D_MF_SHIFT_LSB+:MRM_D_MF_SHIFT_W] <= 4'(shift);
    // The job's generation is known from its arm, ahead of the bind
    repeat ($urandom_range(1, 5)) @(negedge clk);
    ing_bind <= 1'b1;
    frame_taps  = gen_taps[generation];
    frame_shift = shift;
    @(negedge clk);
    ing_bind <= 1'b0;
  endtask

  // Send one frame, with random stalls
  task automatic run_frame(input int pairs, input int sample_style, input int stall_percent);
    hist_i.delete();
    hist_q.delete();
    repeat ($urandom_range(2, 6)) @(negedge clk);
    for (int pair = 0; pair < pairs; pair++) begin
      int x[4];
      expected_t want;
      while ($urandom_range(
          0, 99
      ) < stall_percent) begin
        rot_valid <= 1'b0;
        @(negedge clk);
      end
      for (int lane = 0; lane < 4; lane++) begin
        case (sample_style)
          0: x[lane] = $urandom_range(0, 1023) - 512;
          1: x[lane] = ($urandom_range(0, 1) != 0) ? 511 : -512;
          default: x[lane] = $urandom_range(0, 1016) - 508;
        endcase
      end
      rot_valid <= 1'b1;
      rot_sof <= (pair == 0);
      rot_idx <= 20'(2 * pair);
      rot_i0 <= 10'(x[0]);
      rot_q0 <= 10'(x[1]);
      rot_i1 <= 10'(x[2]);
      rot_q1 <= 10'(x[3]);
      hist_i.push_back(x[0]);
      hist_q.push_back(x[1]);
      hist_i.push_back(x[2]);
      hist_q.push_back(x[3]);
      want.sof = (pair == 0);
      want.idx = 2 * pair;
      want.value[0] = filter(hist_i, 2 * pair);
      want.value[1] = filter(hist_q, 2 * pair);
      want.value[2] = filter(hist_i, 2 * pair + 1);
      want.value[3] = filter(hist_q, 2 * pair + 1);
      expected.push_back(want);
      @(negedge clk);
    end
    rot_valid <= 1'b0;
    rot_sof   <= 1'b0;
    frames++;
  endtask

  task automatic drain();
    int cycles;
    cycles = 0;
    while (expected.size() != 0 && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    if (expected.size() != 0) fail($sformatf("%0d outputs missing", expected.size()));
    expected.delete();
  endtask

  task automatic check_state(input string where, input int active, input bit pending);
    if (int'(mf_gen_active) != active || mf_pending !== pending ||
        int'(mf_gen_committed) != model_committed)
      fail($sformatf(
           "%s: active %0d pending %0b committed %0d, expected %0d %0b %0d",
           where,
           mf_gen_active,
           mf_pending,
           mf_gen_committed,
           active,
           pending,
           model_committed
           ));
    for (int k = 0; k < MRM_TAPS; k++) begin
      if (to_signed(int'(mf_taps[k*MRM_TAP_W+:MRM_TAP_W]), MRM_TAP_W) != shadow_taps[k])
        fail($sformatf(
             "%s: tap %0d read back %0d, expected %0d",
             where,
             k,
             to_signed(
                 int'(mf_taps[k*MRM_TAP_W+:MRM_TAP_W]), MRM_TAP_W
             ),
             shadow_taps[k]
             ));
    end
  endtask

  task automatic load_taps(input int style);
    for (int k = 0; k < MRM_TAPS; k++) write_tap(k, random_tap(style));
  endtask

  initial begin
    int active;
    void'($urandom(Seed));
    errors = 0;
    compared = 0;
    frames = 0;
    model_committed = 0;
    for (int k = 0; k < MRM_TAPS; k++) begin
      shadow_taps[k] = 0;
      gen_taps[0][k] = 0;
    end
    rst_n = 1'b0;
    seq_desc = '0;
    seq_mf_gen = '0;
    rot_idx = '0;
    rot_i0 = '0;
    rot_q0 = '0;
    rot_i1 = '0;
    rot_q1 = '0;
    reg_mf_tap_idx = '0;
    reg_mf_tap_wdata = '0;
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    active = 0;

    $display("mf: reset taps give zero output");
    check_state("after reset", 0, 0);
    bind_job(0, 0);
    run_frame(40, 0, 0);
    drain();

    $display("mf: random taps, shifts and stalls");
    for (int round = 0; round < 8; round++) begin
      load_taps(round % 3);
      commit();
      if (!mf_pending) fail("commit did not raise pending");
      wait_build();
      check_state("built", active, 1);
      bind_job(model_committed, (round == 0) ? 0 : $urandom_range(0, 12));
      active = model_committed;
      @(negedge clk);
      check_state("swapped", active, 0);
      run_frame($urandom_range(300, 1200), round % 3, (round % 2) * 20);
      drain();
    end

    $display("mf: full-scale samples and clamp");
    for (int k = 0; k < MRM_TAPS; k++) write_tap(k, (k % 2 == 0) ? 127 : -128);
    commit();
    wait_build();
    bind_job(model_committed, 0);
    active = model_committed;
    run_frame(400, 1, 0);
    drain();
    bind_job(model_committed, 12);
    run_frame(400, 1, 10);
    drain();

    $display("mf: commit just before the binding of a job on the old taps");
    load_taps(0);
    commit();
    bind_job(active, $urandom_range(0, 8));
    @(negedge clk);
    check_state("race bind", active, 1);
    run_frame(500, 0, 0);
    drain();

    $display("mf: tap writes and commits while pending are ignored");
    wait_build();
    for (int k = 0; k < MRM_TAPS; k += 3) write_tap(k, random_tap(0));
    commit();
    check_state("writes while pending", active, 1);
    bind_job(model_committed, $urandom_range(0, 8));
    active = model_committed;
    @(negedge clk);
    check_state("swap after ignored writes", active, 0);
    run_frame(500, 0, 5);
    drain();

    $display("mf: a job on the active generation binds without a swap");
    bind_job(active, 4);
    @(negedge clk);
    check_state("no swap", active, 0);
    run_frame(300, 2, 0);
    drain();

    $display("mf: sixteen commits wrap the generation");
    for (int round = 0; round < 17; round++) begin
      write_tap($urandom_range(0, 15), random_tap(0));
      commit();
      wait_build();
      bind_job(model_committed, $urandom_range(0, 10));
      active = model_committed;
      run_frame(60, 0, 0);
      drain();
    end
    check_state("after wrap", active, 0);

    $display("mf: reset in mid-frame and mid-build");
    bind_job(active, 3);
    run_frame(200, 0, 0);
    load_taps(0);
    commit();
    @(negedge clk);
    if (!mf_building) fail("build not running when reset is applied");
    rst_n = 1'b0;
    #0.2;
    if (mf_valid || mf_pending || mf_building || mf_gen_active != 0 || mf_gen_committed != 0 ||
        mf_taps != '0)
      fail("outputs not at reset values in reset");
    expected.delete();
    idle_inputs();
    model_committed = 0;
    active = 0;
    for (int k = 0; k < MRM_TAPS; k++) begin
      shadow_taps[k] = 0;
      gen_taps[0][k] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Write a tap in the first cycle after reset
    write_tap(5, 77);
    check_state("first write after reset", 0, 0);
    load_taps(0);
    commit();
    wait_build();
    bind_job(model_committed, 5);
    active = model_committed;
    run_frame(300, 0, 0);
    drain();
    check_state("after reset", active, 0);

    repeat (20) @(negedge clk);
    $display("mf: %0d frames, %0d samples compared, %0d errors", frames, compared, errors);
    if (errors == 0 && compared > 0 && frames > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "mf unit test failed");
    end
    $finish;
  end

endmodule
