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
    rd_en,
    rd_addr,
    rd_valid,
    rd_data,
    rd_mirror
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REACH = MRM_SPAN_REACH;
  localparam integer SLOTS = MRM_PAIR_SLOTS;
  localparam integer HALF_SLOTS = SLOTS / 2;
  localparam integer PAIRS = MRM_PAIR_SUMS;
  localparam integer CORRS = MRM_CORR_SUMS;
  localparam integer SUM_W = MRM_POLSUM_W;
  localparam integer ADDR_W = MRM_POLSUM_ADDR_W;
  localparam integer POS_W = MRM_IDX_W;
  localparam integer ENTRIES = 1 << ADDR_W;
  localparam integer CORR_INDEX_W = 6;
  localparam integer CORR_ENTRIES = 1 << CORR_INDEX_W;
  localparam integer NEG_DEPTH = 2 * REACH + 1;
  localparam integer EXACT_W = (REACH + 1) * REACH;
  localparam integer DRAIN_W = $clog2(REACH + 1);
  localparam [DRAIN_W-1:0] DRAIN_STEPS = REACH[DRAIN_W-1:0];
  localparam integer CORR_BASE = MRM_POLSUM_CORR_BASE;
  localparam [ADDR_W-1:0] CORR_BASE_ADDR = CORR_BASE[ADDR_W-1:0];
  localparam [CORR_INDEX_W-1:0] CORR_CENTRE = REACH[CORR_INDEX_W-1:0];
  localparam [CORR_INDEX_W-1:0] CORR_MIRROR = 2 * CORR_CENTRE;
  localparam [POS_W-1:0] BASE_PERIOD = 8;

  input wire clk;
  input wire rst_n;

  // Job
  input wire job_start;
  input wire job_end;
  input wire [MRM_D_SPACING_W-1:0] spacing;
  input wire [MRM_ALIAS_DEPTH_W-1:0] alias_depth;

  // Pulse events taken by the checker
  input wire in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_EV_W-1:0] in_event;
  /* verilator lint_on UNUSEDSIGNAL */

  output reg done;

  // Sum read port
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output reg rd_valid;
  output reg [SUM_W-1:0] rd_data;
  output reg [SUM_W-1:0] rd_mirror;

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
  // still reach the anchor slot
  assign draining = drain_q != {DRAIN_W{1'b0}};
  assign shift    = valid_s2 || draining;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q   <= {REACH{1'b0}};
      hist_checked_q <= {(REACH + 1) {1'b0}};
      hist_exact_q   <= {EXACT_W{1'b0}};
      hist_neg_q     <= {NEG_DEPTH{1'b0}};
      drain_q        <= {DRAIN_W{1'b0}};
      shifted_q      <= 1'b0;
      final_q        <= 1'b0;
    end else if (clear) begin
      hist_valid_q   <= {REACH{1'b0}};
      hist_checked_q <= {(REACH + 1) {1'b0}};
      hist_exact_q   <= {EXACT_W{1'b0}};
      hist_neg_q     <= {NEG_DEPTH{1'b0}};
      drain_q        <= {DRAIN_W{1'b0}};
      shifted_q      <= 1'b0;
      final_q        <= 1'b0;
    end else begin
      shifted_q <= shift;
      final_q   <= drain_q == {{(DRAIN_W - 1) {1'b0}}, 1'b1};
      if (shift) begin
        hist_valid_q   <= {hist_valid_q[REACH-2:0], valid_s2};
        hist_checked_q <= {hist_checked_q[REACH-1:0], valid_s2 && checked_s2};
        hist_exact_q   <= {hist_exact_q[EXACT_W-REACH-1:0], new_exact};
        hist_neg_q     <= {hist_neg_q[NEG_DEPTH-2:0], valid_s2 && neg_s2};
      end
      if (valid_s2 && last_s2) begin
        drain_q <= DRAIN_STEPS;
      end else if (draining) begin
        drain_q <= drain_q - 1'b1;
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

  // Register the update terms
  reg             count_s3;
  reg             anchor_neg_s3;
  reg [REACH-1:0] older_step_s3;
  reg [REACH-1:0] older_neg_s3;
  reg [REACH-1:0] newer_step_s3;
  reg [REACH-1:0] newer_neg_s3;
  reg             final_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_s3      <= 1'b0;
      anchor_neg_s3 <= 1'b0;
      older_step_s3 <= {REACH{1'b0}};
      older_neg_s3  <= {REACH{1'b0}};
      newer_step_s3 <= {REACH{1'b0}};
      newer_neg_s3  <= {REACH{1'b0}};
      final_s3      <= 1'b0;
    end else if (clear) begin
      count_s3      <= 1'b0;
      anchor_neg_s3 <= 1'b0;
      older_step_s3 <= {REACH{1'b0}};
      older_neg_s3  <= {REACH{1'b0}};
      newer_step_s3 <= {REACH{1'b0}};
      newer_neg_s3  <= {REACH{1'b0}};
      final_s3      <= 1'b0;
    end else begin
      count_s3      <= anchor;
      anchor_neg_s3 <= hist_neg_q[REACH];
      older_step_s3 <= {REACH{anchor}} & older_exact & corr_mask_q;
      older_neg_s3  <= older_neg;
      newer_step_s3 <= {REACH{anchor}} & newer_exact & corr_mask_q;
      newer_neg_s3  <= newer_neg;
      final_s3      <= final_q;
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

  // Count the pair sums
  wire [PAIRS*SUM_W-1:0] pair_sum;

  generate
    for (a = 0; a < SLOTS; a = a + 1) begin : g_pair_row
      for (b = a; b < SLOTS; b = b + 1) begin : g_pair
        localparam integer INDEX = a * SLOTS - (a * (a - 1)) / 2 + b - a;
        reg  [SUM_W-1:0] sum_q;
        wire             step;
        wire             down;

        assign step = slot_step[a] && slot_step[b];
        assign down = slot_neg[a] ^ slot_neg[b];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            sum_q <= {SUM_W{1'b0}};
          end else if (job_start) begin
            sum_q <= {SUM_W{1'b0}};
          end else if (step) begin
            sum_q <= sum_q + {{(SUM_W - 1) {down}}, 1'b1};
          end
        end

        assign pair_sum[INDEX*SUM_W+:SUM_W] = sum_q;
      end
    end
  endgenerate

  // Count the sequence correlation, C(0) being the checked pulses
  wire [CORR_ENTRIES*SUM_W-1:0] corr_sum;
  wire [             CORRS-1:0] corr_step;
  wire [             CORRS-1:0] corr_down;

  assign corr_step[REACH] = count_s3;
  assign corr_down[REACH] = 1'b0;

  generate
    for (m = 1; m <= REACH; m = m + 1) begin : g_corr_terms
      assign corr_step[REACH+m] = older_step_s3[m-1];
      assign corr_down[REACH+m] = anchor_neg_s3 ^ older_neg_s3[m-1];
      assign corr_step[REACH-m] = newer_step_s3[m-1];
      assign corr_down[REACH-m] = anchor_neg_s3 ^ newer_neg_s3[m-1];
    end
    for (m = 0; m < CORRS; m = m + 1) begin : g_corr
      reg [SUM_W-1:0] sum_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_q <= {SUM_W{1'b0}};
        end else if (job_start) begin
          sum_q <= {SUM_W{1'b0}};
        end else if (corr_step[m]) begin
          sum_q <= sum_q + {{(SUM_W - 1) {corr_down[m]}}, 1'b1};
        end
      end

      assign corr_sum[m*SUM_W+:SUM_W] = sum_q;
    end
  endgenerate

  assign corr_sum[CORR_ENTRIES*SUM_W-1:CORRS*SUM_W] = {((CORR_ENTRIES - CORRS) * SUM_W) {1'b0}};

  // Signal the final sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (clear) begin
      done <= 1'b0;
    end else if (final_s3) begin
      done <= 1'b1;
    end
  end

  // Answer reads. A correlation address also returns C(-d) on rd_mirror,
  // and addresses that hold no sum read zero.
  wire [ENTRIES*SUM_W-1:0] sum_table;
  wire                     corr_hit;
  wire [ CORR_INDEX_W-1:0] corr_index;
  wire [ CORR_INDEX_W-1:0] mirror_index;

  assign sum_table[PAIRS*SUM_W-1:0] = pair_sum;
  assign sum_table[CORR_BASE*SUM_W-1:PAIRS*SUM_W] = {((CORR_BASE - PAIRS) * SUM_W) {1'b0}};
  assign sum_table[ENTRIES*SUM_W-1:CORR_BASE*SUM_W] = corr_sum;
  assign corr_hit = rd_addr >= CORR_BASE_ADDR;
  assign corr_index = rd_addr[CORR_INDEX_W-1:0];
  assign mirror_index = CORR_MIRROR - corr_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data   <= sum_table[rd_addr*SUM_W+:SUM_W];
      rd_mirror <= corr_hit ? corr_sum[mirror_index*SUM_W+:SUM_W] : {SUM_W{1'b0}};
    end
  end

endmodule
