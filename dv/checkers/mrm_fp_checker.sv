// First-path checker

module mrm_fp_checker #(
    parameter int ROW_W = 3,
    parameter int GEN_W = 4,
    parameter int TPL_BITS = 128
) (
    input logic                clk,
    input logic                rst_n,
    input logic                seq_arm,
    input logic                seq_end,
    input logic [   GEN_W-1:0] seq_fp_gen,
    input logic                ing_bind,
    input logic                cor_done,
    input logic                cor_wb_valid,
    input logic [   ROW_W-1:0] cor_wb_row,
    input logic                fp_rd_req,
    input logic                fp_done,
    input logic                fp_place_valid,
    input logic                fp_busy,
    input logic                reader_busy,
    input logic                reader_rd_req,
    input logic                span_rd_req,
    input logic [TPL_BITS-1:0] fp_tpl,
    input logic [   GEN_W-1:0] fp_gen_active,
    input logic [   GEN_W-1:0] fp_gen_committed,
    input logic                fp_pending,
    input logic                fp_building,
    input logic [         7:0] tap_used,
    input logic                scan_read,
    input logic                fit_read,
    input logic                scanning,
    input logic                pass_clear
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  logic [ROW_W:0] wb_next_q;

  // Expect write-back rows in order from row 0 within a job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_next_q <= '0;
    end else if (seq_end || !seq_arm) begin
      wb_next_q <= '0;
    end else if (cor_wb_valid) begin
      wb_next_q <= wb_next_q + 1'b1;
    end
  end

  // Reset quiets every output strobe
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !fp_rd_req && !fp_done && !fp_place_valid)
  else $error("mrm_fp %m: strobe in reset");

  // Reads follow cor_done
  a_read_after_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_rd_req |-> cor_done)
  else $error("mrm_fp %m: row read before cor_done");

  a_wb_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      cor_wb_valid |-> cor_wb_row == wb_next_q[ROW_W-1:0])
  else $error("mrm_fp %m: write-back row %0d out of order", cor_wb_row);

  // The final result needs the whole CIR. The span pass may still read it,
  // so only the final pass's reader must be finished.
  a_done_after_read :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_done |-> cor_done && !reader_busy)
  else $error("mrm_fp %m: fp_done while the final pass still reads the CIR");

  a_busy_covers_reads :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_rd_req |-> fp_busy)
  else $error("mrm_fp %m: row read with fp_busy low");

  // The reader and the span pass take turns at the read port
  a_read_one_source :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(reader_rd_req && span_rd_req))
  else $error("mrm_fp %m: reader and span pass read together");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_done |=> !fp_done)
  else $error("mrm_fp %m: fp_done longer than one cycle");

  // Template generations move only at commit or at a binding
  a_swap_at_bind :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_gen_active != $past(
      fp_gen_active
  ) |-> $past(
      ing_bind
  ))
  else $error("mrm_fp %m: active generation changed away from a binding");

  a_pending_clears_at_bind :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $fell(
      fp_pending
  ) |-> $past(
      ing_bind
  ))
  else $error("mrm_fp %m: PENDING fell away from a binding");

  a_shadow_frozen :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $past(
      fp_pending
  ) && fp_pending |-> fp_tpl == $past(
      fp_tpl
  ))
  else $error("mrm_fp %m: shadow templates changed while a committed set waits");

  a_building_pending :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_building |-> fp_pending)
  else $error("mrm_fp %m: BUILDING without PENDING");

  a_no_bind_while_building :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_bind && fp_pending && seq_fp_gen != fp_gen_active |-> !fp_building)
  else $error("mrm_fp %m: a job bound to a generation that is still being built");

  a_build_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $rose(
      fp_building
  ) |-> ##[1:140] !fp_building)
  else $error("mrm_fp %m: table build took too long");

  // The used-tap mask follows the active templates
  a_used_at_swap :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) tap_used != $past(
      tap_used
  ) |-> $past(
      fp_pending, 2
  ) && !$past(
      fp_pending
  ))
  else $error("mrm_fp %m: used-tap mask changed away from a swap");

  // The scan and the fit share the energy RAM's read port in turn
  a_one_reader :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !(scan_read && fit_read))
  else $error("mrm_fp %m: scan and fit read the energy RAM together");

  a_scan_state :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) scan_read |-> scanning)
  else $error("mrm_fp %m: energy RAM scan outside the edge search");

  // A pass scans at most two blocks of eight words
  int scan_reads_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_reads_q <= 0;
    else if (pass_clear || seq_end) scan_reads_q <= 0;
    else if (scan_read) scan_reads_q <= scan_reads_q + 1;
  end

  a_scan_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) scan_reads_q <= 16)
  else $error("mrm_fp %m: %0d scan reads in one pass", scan_reads_q);

  c_second_block :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) scan_reads_q == 16);

  c_swap :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) $fell(fp_pending));

endmodule
