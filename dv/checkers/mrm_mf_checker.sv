// Matched filter checker

module mrm_mf_checker #(
    parameter int LATENCY = 10,
    parameter int BUILD_LIMIT = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] seq_mf_gen,
    input logic         ing_bind,
    input logic         rot_valid,
    input logic         rot_sof,
    input logic         reg_mf_commit,
    input logic [127:0] mf_taps,
    input logic [  3:0] mf_gen_active,
    input logic [  3:0] mf_gen_committed,
    input logic         mf_pending,
    input logic         mf_building,
    input logic         mf_valid,
    input logic         mf_sof,
    input logic [ 19:0] mf_idx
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

  logic        started_q;
  logic [19:0] last_idx_q;
  int          build_cycles_q;
  int          in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q      <= 1'b0;
      last_idx_q     <= '0;
      build_cycles_q <= 0;
      in_flight_q    <= 0;
    end else begin
      if (mf_valid) begin
        started_q  <= 1'b1;
        last_idx_q <= mf_idx;
      end
      build_cycles_q <= mf_building ? build_cycles_q + 1 : 0;
      in_flight_q    <= in_flight_q + int'(rot_valid) - int'(mf_valid);
    end
  end

  // Generations and tables
  a_building_is_pending :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) mf_building |-> mf_pending)
  else $error("mrm_mf %m: building without pending");

  a_pending_means_new_generation :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      mf_pending == (mf_gen_committed != mf_gen_active))
  else
    $error(
        "mrm_mf %m: pending %0b with generations %0d and %0d",
        mf_pending,
        mf_gen_committed,
        mf_gen_active
    );

  a_swap_only_at_bind :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) mf_gen_active != $past(
      mf_gen_active
  ) |-> $past(
      ing_bind
  ) && !$past(
      mf_building
  ))
  else $error("mrm_mf %m: tables swapped away from a bind");

  a_swap_when_needed :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_bind && mf_pending && !mf_building && seq_mf_gen != mf_gen_active
      |=> mf_gen_active == $past(
      mf_gen_committed
  ) && !mf_pending)
  else $error("mrm_mf %m: bind did not swap in generation %0d", $past(seq_mf_gen));

  a_commit_steps_generation :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) mf_gen_committed != $past(
      mf_gen_committed
  ) |-> $past(
      reg_mf_commit
  ) && !$past(
      mf_pending
  ) && mf_gen_committed == $past(
      mf_gen_committed
  ) + 4'd1)
  else $error("mrm_mf %m: committed generation moved without a commit");

  a_taps_hold_while_pending :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $past(
      mf_pending
  ) |-> mf_taps == $past(
      mf_taps
  ))
  else $error("mrm_mf %m: taps written while pending");

  a_build_ends :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) build_cycles_q <= BUILD_LIMIT)
  else $error("mrm_mf %m: table build longer than %0d cycles", BUILD_LIMIT);

  // Input protocol from the sequencer
  a_bind_needs_built_generation :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ing_bind && seq_mf_gen != mf_gen_active |-> seq_mf_gen == mf_gen_committed && !mf_building)
  else $error("mrm_mf %m: job needs generation %0d, which is not built", seq_mf_gen);

  // Sample bus
  a_pairs_conserved :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) in_flight_q >= 0 && in_flight_q <= LATENCY + 1)
  else $error("mrm_mf %m: %0d pairs in flight", in_flight_q);

  a_sof_kept :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      rot_valid && rot_sof |-> ##(LATENCY + 1) mf_valid && mf_sof)
  else $error("mrm_mf %m: sof lost");

  a_sof_with_valid :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) mf_sof |-> mf_valid && mf_idx == '0)
  else $error("mrm_mf %m: sof without valid or at index %0d", mf_idx);

  a_idx_continues :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      mf_valid && !mf_sof && started_q |-> mf_idx == last_idx_q + 20'd2)
  else $error("mrm_mf %m: index %0d after %0d", mf_idx, last_idx_q);

endmodule
