// MF table swap proof harness

module mrm_mf_swap_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_mf_tap_we,
    input logic [3:0] reg_mf_tap_idx,
    input logic [7:0] reg_mf_tap_wdata,
    input logic       reg_mf_commit,
    input logic       ing_bind,
    input logic [3:0] seq_mf_gen
);

  localparam int BuildLimit = 16;

  logic [127:0] mf_taps;
  logic [  3:0] mf_gen_active;
  logic [  3:0] mf_gen_committed;
  logic         mf_pending;
  logic         mf_building;
  logic [319:0] table_words;
  logic [ 12:0] table_tap_sum;

  mrm_mf_tables dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_mf_tap_we   (reg_mf_tap_we),
      .reg_mf_tap_idx  (reg_mf_tap_idx),
      .reg_mf_tap_wdata(reg_mf_tap_wdata),
      .reg_mf_commit   (reg_mf_commit),
      .ing_bind        (ing_bind),
      .seq_mf_gen      (seq_mf_gen),
      .mf_taps         (mf_taps),
      .mf_gen_active   (mf_gen_active),
      .mf_gen_committed(mf_gen_committed),
      .mf_pending      (mf_pending),
      .mf_building     (mf_building),
      .table_words     (table_words),
      .table_tap_sum   (table_tap_sum)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Keep last-cycle values for the one-expression properties
  logic         past_valid_q = 1'b0;
  logic         past_bind_q;
  logic         past_building_q;
  logic         past_pending_q;
  logic [  3:0] past_active_q;
  logic [319:0] past_words_q;
  logic [ 12:0] past_sum_q;
  logic [127:0] past_taps_q;
  logic [  4:0] build_cycles_q = 5'd0;
  always_ff @(posedge clk) begin
    past_valid_q    <= rst_n;
    past_bind_q     <= ing_bind;
    past_building_q <= mf_building;
    past_pending_q  <= mf_pending;
    past_active_q   <= mf_gen_active;
    past_words_q    <= table_words;
    past_sum_q      <= table_tap_sum;
    past_taps_q     <= mf_taps;
    if (!rst_n || !mf_building) build_cycles_q <= 5'd0;
    else if (build_cycles_q != 5'h1F) build_cycles_q <= build_cycles_q + 5'd1;
  end

  logic active_changed;
  assign active_changed = mf_gen_active != past_active_q || table_words != past_words_q ||
      table_tap_sum != past_sum_q;

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      // The active set changes only at a bind, and never mid-build
      a_swap_at_bind : assert (!active_changed || (past_bind_q && !past_building_q));
      // Taps hold while a committed set waits
      a_taps_hold : assert (!past_pending_q || mf_taps == past_taps_q);
    end
    if (rst_n) begin
      a_building_pending : assert (!mf_building || mf_pending);
      a_pending_generation : assert (mf_pending == (mf_gen_committed != mf_gen_active));
      a_build_bound : assert (build_cycles_q <= BuildLimit);
    end
  end

  // Keep the build pipeline in step with the cycle count for the induction
  logic [4:0] build_step;
  assign build_step = build_cycles_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_run_count : assert (!dut.run_q || (mf_building && build_step == {2'd0, dut.word_q}));
      a_drain_count : assert (!mf_building || dut.run_q || (build_step >= 5'd8 && build_step <= 5'd11));
      a_stage1 : assert (dut.valid_b1 == (mf_building && build_step >= 5'd1 && build_step <= 5'd8));
      a_stage1_word : assert (!dut.valid_b1 || {2'd0, dut.word_b1} == build_step - 5'd1);
      a_stage2 : assert (dut.valid_b2 == (mf_building && build_step >= 5'd2 && build_step <= 5'd9));
      a_stage2_word : assert (!dut.valid_b2 || {2'd0, dut.word_b2} == build_step - 5'd2);
      a_stage3 : assert (dut.total_b3 == (mf_building && build_step == 5'd10));
      a_stage4 : assert (dut.total_b4 == (mf_building && build_step == 5'd11));
    end
  end

  // Reach a swap
  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q) c_swap : cover (mf_gen_active != past_active_q);
  end

endmodule
