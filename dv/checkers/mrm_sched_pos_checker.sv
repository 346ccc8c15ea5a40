// Pulse position checker

module mrm_sched_pos_checker #(
    parameter int DESC_W = 1024,
    parameter int EV_W = 52
) (
    input logic              clk,
    input logic              rst_n,
    input logic [DESC_W-1:0] seq_desc,
    input logic              seq_arm,
    input logic              seq_end,
    input logic              valid_s2,
    input logic [  EV_W-1:0] event_s2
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

  `include "mrm_defs.vh"

  localparam longint Unity = 64'sd1 << MRM_FRAC_W;
  localparam longint Half = 64'sd1 << (MRM_FRAC_W - 1);
  localparam int IdxMask = (1 << MRM_IDX_W) - 1;

  logic          write;
  longint        drift_ratio;
  longint        spacing_samples;
  int            nseg;
  int            seg_len           [4];
  longint        gap               [3];
  logic          seg_end;
  longint        step_samples;
  longint        acc_q;
  int            pulse_q;
  int            seg_q;
  int            in_seg_q;
  int            prev_pos_q;
  longint        prev_step_q;
  logic          have_prev_q;
  int            ev_pos;
  int            ref_pos;
  int            pos_diff;
  longint        pos_step;

  assign write = valid_s2 && !seq_end;
  assign drift_ratio = Unity + longint'($signed(seq_desc[MRM_D_DRIFT_LSB+:MRM_D_DRIFT_W]));
  assign spacing_samples = (seq_desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W] == MRM_SPACING_4) ? 8 :
      (seq_desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W] == MRM_SPACING_8) ? 16 : 32;
  assign nseg = int'(seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W]);
  assign seg_len[0] = int'(seq_desc[MRM_D_SEG_LEN0_LSB+:MRM_D_SEG_LEN_W]);
  assign seg_len[1] = int'(seq_desc[MRM_D_SEG_LEN1_LSB+:MRM_D_SEG_LEN_W]);
  assign seg_len[2] = int'(seq_desc[MRM_D_SEG_LEN2_LSB+:MRM_D_SEG_LEN_W]);
  assign seg_len[3] = int'(seq_desc[MRM_D_SEG_LEN3_LSB+:MRM_D_SEG_LEN_W]);
  assign gap[0] = longint'(seq_desc[MRM_D_GAP0_LSB+:MRM_D_GAP_W]);
  assign gap[1] = longint'(seq_desc[MRM_D_GAP1_LSB+:MRM_D_GAP_W]);
  assign gap[2] = longint'(seq_desc[MRM_D_GAP2_LSB+:MRM_D_GAP_W]);
  assign seg_end = in_seg_q == seg_len[seg_q] - 1;
  assign step_samples = spacing_samples + ((seg_end && seg_q < nseg) ? 2 * gap[seg_q] : 0);
  assign ev_pos = int'(event_s2[MRM_EV_POS_LSB+:MRM_IDX_W]);
  assign ref_pos = int'(((acc_q + Half) >>> MRM_FRAC_W) & longint'(IdxMask));
  assign pos_diff = (ev_pos - prev_pos_q) & IdxMask;
  assign pos_step = longint'(pos_diff);

  // Follow the specification's accumulator over the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q       <= 0;
      pulse_q     <= 0;
      seg_q       <= 0;
      in_seg_q    <= 0;
      prev_pos_q  <= 0;
      prev_step_q <= 0;
      have_prev_q <= 1'b0;
    end else if (!seq_arm) begin
      acc_q       <= longint'(seq_desc[MRM_D_STS_OFFSET_LSB+:MRM_D_STS_OFFSET_W]) <<< MRM_FRAC_W;
      pulse_q     <= 0;
      seg_q       <= 0;
      in_seg_q    <= 0;
      have_prev_q <= 1'b0;
    end else if (write) begin
      acc_q       <= acc_q + step_samples * drift_ratio;
      pulse_q     <= pulse_q + 1;
      prev_pos_q  <= ev_pos;
      prev_step_q <= step_samples;
      have_prev_q <= 1'b1;
      if (seg_end) begin
        seg_q    <= seg_q + 1;
        in_seg_q <= 0;
      end else begin
        in_seg_q <= in_seg_q + 1;
      end
    end
  end

  // Events in order at their exact positions
  a_pulse_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_arm && write |-> int'(event_s2[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W]) == pulse_q)
  else $error("mrm_sched %m: pulse %0d written, expected %0d",
              event_s2[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W], pulse_q);

  a_in_frame :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_arm && write |-> seg_q <= nseg)
  else $error("mrm_sched %m: event written after the last pulse");

  a_position :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) seq_arm && write |-> ev_pos == ref_pos)
  else $error("mrm_sched %m: pulse %0d at sample %0d, expected %0d", pulse_q, ev_pos, ref_pos);

  // A step is the spacing plus gap, drifted, within one sample
  a_step :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_arm && write && have_prev_q |->
      pos_step * Unity - prev_step_q * drift_ratio < Unity &&
      prev_step_q * drift_ratio - pos_step * Unity < Unity)
  else $error("mrm_sched %m: pulse %0d steps %0d samples for a nominal %0d", pulse_q, pos_step,
              prev_step_q);

  c_slip :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      seq_arm && write && have_prev_q && pos_step != prev_step_q);

endmodule
