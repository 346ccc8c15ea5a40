// Fit template table checker

module mrm_fp_tpl_checker #(
    parameter int GEN_W = 4,
    parameter int SHADOW_W = 128,
    parameter int WORD_W = 12,
    parameter int ADDR_W = 7,
    parameter int BUILD_LIMIT = 130
) (
    input logic                clk,
    input logic                rst_n,
    input logic                swap,
    input logic                active_bank,
    input logic                ram_wr_en,
    input logic [  ADDR_W:0]   ram_wr_addr,
    input logic                lookup_en,
    input logic [ADDR_W-1:0]   lookup_addr,
    input logic [WORD_W-1:0]   lookup_num,
    input logic [WORD_W-1:0]   lookup_den,
    input logic [WORD_W-1:0]   q0_num,
    input logic [WORD_W-1:0]   q0_den,
    input logic [SHADOW_W-1:0] fp_tpl,
    input logic [   GEN_W-1:0] fp_gen_active,
    input logic [   GEN_W-1:0] fp_gen_committed,
    input logic                fp_pending,
    input logic                fp_building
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

  int build_cycles_q;

  // Count cycles of the running build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) build_cycles_q <= 0;
    else build_cycles_q <= fp_building ? build_cycles_q + 1 : 0;
  end

  // Active set moves only at a swap
  a_active_at_swap :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      fp_gen_active != $past(fp_gen_active) || q0_num != $past(q0_num) ||
      q0_den != $past(q0_den) |-> $past(swap))
  else $error("mrm_fp_tpl %m: active generation or Q(0) changed away from a swap");

  a_lookup_at_swap :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      lookup_en && $past(lookup_en) && lookup_addr == $past(lookup_addr) && !$past(swap)
      |=> lookup_num == $past(lookup_num) && lookup_den == $past(lookup_den))
  else $error("mrm_fp_tpl %m: active table word %0d changed away from a swap", $past(lookup_addr));

  a_write_inactive :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) ram_wr_en |-> ram_wr_addr[ADDR_W] != active_bank)
  else $error("mrm_fp_tpl %m: table build wrote the active bank");

  // Shadow set and generations
  a_shadow_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $past(fp_pending) |-> fp_tpl == $past(fp_tpl))
  else $error("mrm_fp_tpl %m: templates written while a committed set waits");

  a_building_pending :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) fp_building |-> fp_pending)
  else $error("mrm_fp_tpl %m: building without pending");

  a_pending_generation :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      fp_pending == (fp_gen_committed != fp_gen_active))
  else $error("mrm_fp_tpl %m: pending %0b with generations %0d and %0d", fp_pending,
              fp_gen_committed, fp_gen_active);

  a_build_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !fp_building || build_cycles_q < BUILD_LIMIT)
  else $error("mrm_fp_tpl %m: table build longer than %0d cycles", BUILD_LIMIT);

  c_swap_built :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) swap && fp_gen_active != fp_gen_committed);

endmodule
