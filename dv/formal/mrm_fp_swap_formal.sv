// Fit template swap proof harness

module mrm_fp_swap_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_fp_tpl_we,
    input logic [3:0] reg_fp_tpl_idx,
    input logic [7:0] reg_fp_tpl_wdata,
    input logic       reg_fp_commit,
    input logic       ing_bind,
    input logic [3:0] seq_fp_gen,
    input logic [6:0] watch_addr
);

  // A build issues 128 words and drains a two-stage adder
  localparam int BuildLimit = 130;

  logic [127:0] fp_tpl;
  logic [  3:0] fp_gen_active;
  logic [  3:0] fp_gen_committed;
  logic         fp_pending;
  logic         fp_building;
  logic [ 11:0] lookup_num;
  logic [ 11:0] lookup_den;
  logic [ 11:0] q0_num;
  logic [ 11:0] q0_den;

  mrm_fp_tpl dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_fp_gen      (seq_fp_gen),
      .ing_bind        (ing_bind),
      .reg_fp_tpl_we   (reg_fp_tpl_we),
      .reg_fp_tpl_idx  (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata(reg_fp_tpl_wdata),
      .reg_fp_commit   (reg_fp_commit),
      .fp_tpl          (fp_tpl),
      .fp_gen_active   (fp_gen_active),
      .fp_gen_committed(fp_gen_committed),
      .fp_pending      (fp_pending),
      .fp_building     (fp_building),
      .lookup_en       (1'b1),
      .lookup_addr     (watch_addr),
      .lookup_num      (lookup_num),
      .lookup_den      (lookup_den),
      .q0_num          (q0_num),
      .q0_den          (q0_den)
  );

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end

  // Watch one table word, chosen by the solver and held
  logic [6:0] watch_held_q;
  always_ff @(posedge clk) watch_held_q <= watch_addr;
  always_comb if (!first_q) assume (watch_addr == watch_held_q);

  // Keep the last two cycles for the one-expression properties
  logic         past_valid_q = 1'b0;
  logic         past2_valid_q = 1'b0;
  logic         swap_edge;
  logic         past_swap_q;
  logic         past2_swap_q;
  logic         past_pending_q;
  logic [  3:0] past_active_q;
  logic [ 11:0] past_q0_num_q;
  logic [ 11:0] past_q0_den_q;
  logic [ 11:0] past_num_q;
  logic [ 11:0] past_den_q;
  logic [127:0] past_tpl_q;
  logic [  7:0] build_cycles_q;

  // A swap is a bind while a built set waits for a job that needs it
  assign swap_edge = ing_bind && fp_pending && !fp_building && seq_fp_gen != fp_gen_active;

  always_ff @(posedge clk) begin
    past_valid_q   <= rst_n;
    past2_valid_q  <= past_valid_q && rst_n;
    past_swap_q    <= swap_edge;
    past2_swap_q   <= past_swap_q;
    past_pending_q <= fp_pending;
    past_active_q  <= fp_gen_active;
    past_q0_num_q  <= q0_num;
    past_q0_den_q  <= q0_den;
    past_num_q     <= lookup_num;
    past_den_q     <= lookup_den;
    past_tpl_q     <= fp_tpl;
    if (!rst_n || !fp_building) build_cycles_q <= 8'd0;
    else if (build_cycles_q != 8'hFF) build_cycles_q <= build_cycles_q + 8'd1;
  end

  logic active_changed;
  logic lookup_changed;
  assign active_changed = fp_gen_active != past_active_q || q0_num != past_q0_num_q ||
      q0_den != past_q0_den_q;
  assign lookup_changed = lookup_num != past_num_q || lookup_den != past_den_q;

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      // The active generation and Q(0) change only at a swap
      a_swap_at_bind : assert (!active_changed || past_swap_q);
      // Committed templates hold while the set waits
      a_shadow_frozen : assert (!past_pending_q || fp_tpl == past_tpl_q);
    end
    if (rst_n && past2_valid_q) begin
      // Read data of the active set changes only two cycles after a swap
      a_lookup_at_bind : assert (!lookup_changed || past2_swap_q);
    end
    if (rst_n) begin
      a_building_pending : assert (!fp_building || fp_pending);
      a_pending_generation : assert (fp_pending == (fp_gen_committed != fp_gen_active));
      a_build_bound : assert (!fp_building || build_cycles_q < BuildLimit);
    end
  end

  // Keep the build counters in step for the induction
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_issue_count : assert (!dut.issuing_q || build_cycles_q == {1'b0, dut.build_addr_q});
      a_issue_building : assert (!dut.issuing_q || fp_building);
      a_drain_count : assert (!fp_building || dut.issuing_q || build_cycles_q == 8'd128 ||
          build_cycles_q == 8'd129);
      a_drain_stage1 : assert (!fp_building || dut.issuing_q || build_cycles_q != 8'd128 ||
          (dut.build_valid_s1 && dut.build_addr_s1 == 7'h7F && dut.build_valid_s2 &&
          dut.build_addr_s2 == 7'h7E));
      a_drain_stage2 : assert (!fp_building || dut.issuing_q || build_cycles_q != 8'd129 ||
          (dut.build_valid_s2 && dut.build_addr_s2 == 7'h7F && !dut.build_valid_s1));
      a_stage_building : assert (fp_building || (!dut.build_valid_s1 && !dut.build_valid_s2));
      a_stage1_follows : assert (!dut.issuing_q || build_cycles_q == 8'd0 ||
          (dut.build_valid_s1 && dut.build_addr_s1 == dut.build_addr_q - 7'd1));
      a_stage2_follows : assert (!dut.issuing_q || build_cycles_q < 8'd2 ||
          (dut.build_valid_s2 && dut.build_addr_s2 == dut.build_addr_q - 7'd2));
      a_issue_start : assert (!dut.issuing_q || build_cycles_q != 8'd0 ||
          (!dut.build_valid_s1 && !dut.build_valid_s2));
      a_issue_second : assert (!dut.issuing_q || build_cycles_q != 8'd1 || !dut.build_valid_s2);
    end
  end

  // Keep the RAM read and write stages apart for the induction
  logic past_bank_q;
  always_ff @(posedge clk) past_bank_q <= dut.active_bank_q;

  always_ff @(posedge clk) begin
    if (!first_q) begin
      a_read_row : assert (dut.table_ram.g_macros.tiles.rd_row_q == {1'b0, past_bank_q});
      a_write_row : assert (!dut.table_ram.g_macros.pending_valid_q ||
          dut.table_ram.g_macros.pending_addr_q[7] != dut.active_bank_q);
      a_no_forward : assert (!dut.table_ram.g_macros.forward_q);
    end
  end

  // Reach a swap of a built set, then its read data
  always_ff @(posedge clk) begin
    if (rst_n && past2_valid_q) begin
      c_swap : cover (past2_swap_q && fp_gen_active != 4'd0 && lookup_changed);
    end
  end

endmodule
