// Span checker polarity sums

module mrm_chk_pairs (
    clk,
    rst_n,
    job_start,
    job_end,
    spacing,
    alias_depth,
    in_valid,
    in_event,
    done,
    corr_sums,
    pair_sums
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REACH = MRM_SPAN_REACH;
  localparam integer SLOTS = MRM_PAIR_SLOTS;
  localparam integer HALF_SLOTS = SLOTS / 2;
  localparam integer PAIRS = MRM_PAIR_SUMS;
  localparam integer CORRS = MRM_CORR_SUMS;
  localparam integer SUMS = PAIRS + CORRS;
  localparam integer PHASES = MRM_CHK_LAGS / MRM_CHK_LANES;
  localparam integer PHASE_W = $clog2(PHASES);
  localparam integer ADDERS = (SUMS + PHASES - 1) / PHASES;
  localparam integer COUNTERS = ADDERS * PHASES;
  localparam integer SUM_W = MRM_POLSUM_W;
  localparam integer POS_W = MRM_IDX_W;
  localparam integer NEG_DEPTH = 2 * REACH + 1;
  localparam integer EXACT_W = (REACH + 1) * REACH;
  localparam integer DRAIN_W = $clog2(REACH + 1);
  localparam [DRAIN_W-1:0] DRAIN_STEPS = REACH[DRAIN_W-1:0];
  localparam [POS_W-1:0] BASE_PERIOD = 8;
  localparam [PHASE_W-1:0] LAST_PHASE = PHASES[PHASE_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;

  // Job
  input wire job_start;
  input wire job_end;
  input wire [MRM_D_SPACING_W-1:0] spacing;
  input wire [MRM_ALIAS_DEPTH_W-1:0] alias_depth;

  // Events as the checker loads or drops them
  input wire in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_EV_W-1:0] in_event;
  /* verilator lint_on UNUSEDSIGNAL */

  output reg done;

  // Every sum at once, C(d) at d + REACH
  output wire [CORRS*SUM_W-1:0] corr_sums;
  output wire [PAIRS*SUM_W-1:0] pair_sums;

  genvar m;
  genvar a;
  genvar b;

  // Track the job
  reg running_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (job_end) begin
      running_q <= 1'b0;
    end else if (job_start) begin
      running_q <= 1'b1;
    end
  end

  // Latch spacing and depth masks
  reg  [          POS_W-1:0] period_q;
  reg  [          REACH-1:0] corr_mask_q;
  reg  [     HALF_SLOTS-1:0] pair_mask_q;
  wire [MRM_ALIAS_DEPTH_W:0] corr_depth;
  wire [          REACH-1:0] corr_mask_next;
  wire [     HALF_SLOTS-1:0] pair_mask_next;

  assign corr_depth = {alias_depth, 1'b0};

  generate
    for (m = 1; m <= REACH; m = m + 1) begin : g_corr_mask
      assign corr_mask_next[m-1] = corr_depth >= m;
    end
    for (m = 1; m <= HALF_SLOTS; m = m + 1) begin : g_pair_mask
      assign pair_mask_next[m-1] = alias_depth >= m;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q    <= BASE_PERIOD;
      corr_mask_q <= {REACH{1'b0}};
      pair_mask_q <= {HALF_SLOTS{1'b0}};
    end else if (job_start) begin
      period_q    <= BASE_PERIOD << spacing;
      corr_mask_q <= corr_mask_next;
      pair_mask_q <= pair_mask_next;
    end
  end

  // Take the event
  wire             take;
  wire             clear;
  reg              valid_s1;
  reg              neg_s1;
  reg              checked_s1;
  reg              last_s1;
  reg  [POS_W-1:0] position_s1;

  assign take  = running_q && in_valid;
  assign clear = job_start || job_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1    <= 1'b0;
      neg_s1      <= 1'b0;
      checked_s1  <= 1'b0;
      last_s1     <= 1'b0;
      position_s1 <= {POS_W{1'b0}};
    end else if (clear) begin
      valid_s1 <= 1'b0;
      neg_s1   <= 1'b0;
    end else begin
      valid_s1 <= take;
      if (take) begin
        neg_s1      <= in_event[MRM_EV_NEG_LSB];
        checked_s1  <= in_event[MRM_EV_CHECKED_LSB];
        last_s1     <= in_event[MRM_EV_LAST_LSB];
        position_s1 <= in_event[MRM_EV_POS_LSB+:POS_W];
      end
    end
  end

  // Subtract the nominal position. Two pulses are exact partners when their
  // excess over p periods is equal, so one compare serves every distance.
  reg             valid_s2;
  reg             neg_s2;
  reg             checked_s2;
  reg             last_s2;
  reg [POS_W-1:0] excess_s2;
  reg [POS_W-1:0] stride_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2   <= 1'b0;
      neg_s2     <= 1'b0;
      checked_s2 <= 1'b0;
      last_s2    <= 1'b0;
      excess_s2  <= {POS_W{1'b0}};
      stride_q   <= {POS_W{1'b0}};
    end else if (clear) begin
      valid_s2 <= 1'b0;
      neg_s2   <= 1'b0;
      stride_q <= {POS_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        neg_s2     <= neg_s1;
        checked_s2 <= checked_s1;
        last_s2    <= last_s1;
        excess_s2  <= position_s1 - stride_q;
        stride_q   <= stride_q + period_q;
      end
    end
  end

  // Compare with the last pulses
  reg  [REACH*POS_W-1:0] excess_hist_q;
  reg  [      REACH-1:0] hist_valid_q;
  reg  [        REACH:0] hist_checked_q;
  reg  [    EXACT_W-1:0] hist_exact_q;
  reg  [  NEG_DEPTH-1:0] hist_neg_q;
  reg  [    DRAIN_W-1:0] drain_q;
  reg  [    PHASE_W-1:0] pace_q;
  reg                    shifted_q;
  reg                    final_q;
  wire [      REACH-1:0] new_exact;
  wire                   draining;
  wire                   shift;

  generate
    for (m = 1; m <= REACH; m = m + 1) begin : g_exact
      assign new_exact[m-1] = valid_s2 && hist_valid_q[m-1] &&
          (excess_s2 == excess_hist_q[(m-1)*POS_W+:POS_W]);
    end
  endgenerate

  // Push empty entries after the last pulse, so that the last REACH pulses
  // still reach the anchor slot. They step once every PHASES cycles, the
  // pace at which the counters take an anchor.
  assign draining = drain_q != {DRAIN_W{1'b0}};
  assign shift    = valid_s2 || (draining && pace_q == {PHASE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q   <= {REACH{1'b0}};
      hist_checked_q <= {(REACH + 1) {1'b0}};
      hist_exact_q   <= {EXACT_W{1'b0}};
      hist_neg_q     <= {NEG_DEPTH{1'b0}};
      drain_q        <= {DRAIN_W{1'b0}};
      pace_q         <= {PHASE_W{1'b0}};
      shifted_q      <= 1'b0;
      final_q        <= 1'b0;
    end else if (clear) begin
      hist_valid_q   <= {REACH{1'b0}};
      hist_checked_q <= {(REACH + 1) {1'b0}};
      hist_exact_q   <= {EXACT_W{1'b0}};
      hist_neg_q     <= {NEG_DEPTH{1'b0}};
      drain_q        <= {DRAIN_W{1'b0}};
      pace_q         <= {PHASE_W{1'b0}};
      shifted_q      <= 1'b0;
      final_q        <= 1'b0;
    end else begin
      shifted_q <= shift;
      final_q   <= shift && drain_q == {{(DRAIN_W - 1) {1'b0}}, 1'b1};
      if (shift) begin
        hist_valid_q   <= {hist_valid_q[REACH-2:0], valid_s2};
        hist_checked_q <= {hist_checked_q[REACH-1:0], valid_s2 && checked_s2};
        hist_exact_q   <= {hist_exact_q[EXACT_W-REACH-1:0], new_exact};
        hist_neg_q     <= {hist_neg_q[NEG_DEPTH-2:0], valid_s2 && neg_s2};
      end
      if (valid_s2 && last_s2) begin
        drain_q <= DRAIN_STEPS;
        pace_q  <= LAST_PHASE;
      end else if (draining && shift) begin
        drain_q <= drain_q - 1'b1;
        pace_q  <= LAST_PHASE;
      end else if (draining) begin
        pace_q <= pace_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (shift) begin
      excess_hist_q <= {excess_hist_q[(REACH-1)*POS_W-1:0], excess_s2};
    end
  end

  // Gather the anchor's partners
  wire             anchor;
  wire [REACH-1:0] anchor_exact;
  wire [REACH-1:0] older_exact;
  wire [REACH-1:0] older_neg;
  wire [REACH-1:0] newer_exact;
  wire [REACH-1:0] newer_neg;

  assign anchor       = shifted_q && hist_checked_q[REACH];
  assign anchor_exact = hist_exact_q[REACH*REACH+:REACH];

  generate
    for (m = 1; m <= REACH; m = m + 1) begin : g_partner
      assign older_exact[m-1] = anchor_exact[m-1];
      assign older_neg[m-1]   = hist_neg_q[REACH+m];
      assign newer_exact[m-1] = hist_exact_q[(REACH-m)*REACH+m-1];
      assign newer_neg[m-1]   = hist_neg_q[REACH-m];
    end
  endgenerate

  // Hold the anchor's terms while the counters take them. No queue is
  // needed, because the checked pulses end the frame and the checker loads
  // a checked event from its event register at most once every PHASES
  // cycles (one task per lag group), so a checked anchor never follows the
  // last one sooner. Its sch_k transfers can come closer.
  wire               load;
  reg                busy_q;
  reg  [PHASE_W-1:0] phase_q;
  reg                count_s3;
  reg                anchor_neg_s3;
  reg  [  REACH-1:0] older_step_s3;
  reg  [  REACH-1:0] older_neg_s3;
  reg  [  REACH-1:0] newer_step_s3;
  reg  [  REACH-1:0] newer_neg_s3;
  reg                final_s3;

  assign load = anchor || final_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      phase_q       <= {PHASE_W{1'b0}};
      count_s3      <= 1'b0;
      anchor_neg_s3 <= 1'b0;
      older_step_s3 <= {REACH{1'b0}};
      older_neg_s3  <= {REACH{1'b0}};
      newer_step_s3 <= {REACH{1'b0}};
      newer_neg_s3  <= {REACH{1'b0}};
      final_s3      <= 1'b0;
    end else if (clear) begin
      busy_q        <= 1'b0;
      phase_q       <= {PHASE_W{1'b0}};
      count_s3      <= 1'b0;
      anchor_neg_s3 <= 1'b0;
      older_step_s3 <= {REACH{1'b0}};
      older_neg_s3  <= {REACH{1'b0}};
      newer_step_s3 <= {REACH{1'b0}};
      newer_neg_s3  <= {REACH{1'b0}};
      final_s3      <= 1'b0;
    end else if (load) begin
      busy_q        <= 1'b1;
      phase_q       <= {PHASE_W{1'b0}};
      count_s3      <= anchor;
      anchor_neg_s3 <= hist_neg_q[REACH];
      older_step_s3 <= {REACH{anchor}} & older_exact & corr_mask_q;
      older_neg_s3  <= older_neg;
      newer_step_s3 <= {REACH{anchor}} & newer_exact & corr_mask_q;
      newer_neg_s3  <= newer_neg;
      final_s3      <= final_q;
    end else if (busy_q) begin
      busy_q  <= phase_q != LAST_PHASE;
      phase_q <= phase_q + 1'b1;
    end
  end

  // Map pair slots to offsets, -8 to -1 then 1 to 8
  wire [SLOTS-1:0] slot_step;
  wire [SLOTS-1:0] slot_neg;

  generate
    for (m = 1; m <= HALF_SLOTS; m = m + 1) begin : g_slot
      assign slot_step[HALF_SLOTS-m]   = newer_step_s3[m-1] && pair_mask_q[m-1];
      assign slot_neg[HALF_SLOTS-m]    = newer_neg_s3[m-1];
      assign slot_step[HALF_SLOTS+m-1] = older_step_s3[m-1] && pair_mask_q[m-1];
      assign slot_neg[HALF_SLOTS+m-1]  = older_neg_s3[m-1];
    end
  endgenerate

  // Form the step of every sum, pair sums first
  wire [COUNTERS-1:0] sum_step;
  wire [COUNTERS-1:0] sum_down;

  generate
    for (a = 0; a < SLOTS; a = a + 1) begin : g_pair_row
      for (b = a; b < SLOTS; b = b + 1) begin : g_pair
        localparam integer INDEX = a * SLOTS - (a * (a - 1)) / 2 + b - a;
        assign sum_step[INDEX] = slot_step[a] && slot_step[b];
        assign sum_down[INDEX] = slot_neg[a] ^ slot_neg[b];
      end
    end

    // C(0) counts the checked pulses
    assign sum_step[PAIRS+REACH] = count_s3;
    assign sum_down[PAIRS+REACH] = 1'b0;

    for (m = 1; m <= REACH; m = m + 1) begin : g_corr_terms
      assign sum_step[PAIRS+REACH+m] = older_step_s3[m-1];
      assign sum_down[PAIRS+REACH+m] = anchor_neg_s3 ^ older_neg_s3[m-1];
      assign sum_step[PAIRS+REACH-m] = newer_step_s3[m-1];
      assign sum_down[PAIRS+REACH-m] = anchor_neg_s3 ^ newer_neg_s3[m-1];
    end

    if (COUNTERS > SUMS) begin : g_step_pad
      assign sum_step[COUNTERS-1:SUMS] = {(COUNTERS - SUMS) {1'b0}};
      assign sum_down[COUNTERS-1:SUMS] = {(COUNTERS - SUMS) {1'b0}};
    end
  endgenerate

  // Step the sums, one in PHASES per cycle. Counter u * PHASES + k takes
  // adder u in phase k.
  wire [COUNTERS*SUM_W-1:0] sum_flat;
  genvar u;
  genvar k;

  generate
    for (u = 0; u < ADDERS; u = u + 1) begin : g_adder
      wire [PHASES*SUM_W-1:0] group_sum;
      wire [      PHASES-1:0] group_step;
      wire [      PHASES-1:0] group_down;
      wire [       SUM_W-1:0] operand;
      wire [       SUM_W-1:0] result;
      wire                    step;

      assign group_sum  = sum_flat[u*PHASES*SUM_W+:PHASES*SUM_W];
      assign group_step = sum_step[u*PHASES+:PHASES];
      assign group_down = sum_down[u*PHASES+:PHASES];
      assign operand    = group_sum[phase_q*SUM_W+:SUM_W];
      assign step       = busy_q && group_step[phase_q];
      assign result     = operand + {{(SUM_W - 1) {group_down[phase_q]}}, 1'b1};

      for (k = 0; k < PHASES; k = k + 1) begin : g_sum
        if (u * PHASES + k < SUMS) begin : g_counter
          reg [SUM_W-1:0] sum_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              sum_q <= {SUM_W{1'b0}};
            end else if (clear) begin
              sum_q <= {SUM_W{1'b0}};
            end else if (step && phase_q == k) begin
              sum_q <= result;
            end
          end

          assign sum_flat[(u*PHASES+k)*SUM_W+:SUM_W] = sum_q;
        end else begin : g_pad
          assign sum_flat[(u*PHASES+k)*SUM_W+:SUM_W] = {SUM_W{1'b0}};
        end
      end
    end
  endgenerate

  // Signal the final sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (clear) begin
      done <= 1'b0;
    end else if (busy_q && final_s3 && phase_q == LAST_PHASE) begin
      done <= 1'b1;
    end
  end

  // Publish every sum
  assign corr_sums = sum_flat[SUMS*SUM_W-1:PAIRS*SUM_W];
  assign pair_sums = sum_flat[PAIRS*SUM_W-1:0];

endmodule
