// Matched filter tap tables

module mrm_mf_tables (
    clk,
    rst_n,
    reg_mf_tap_we,
    reg_mf_tap_idx,
    reg_mf_tap_wdata,
    reg_mf_commit,
    ing_bind,
    seq_mf_gen,
    mf_taps,
    mf_gen_active,
    mf_gen_committed,
    mf_pending,
    mf_building,
    table_words,
    table_tap_sum
);

  `include "mrm_defs.vh"

  localparam integer GROUP_TAPS = MRM_MF_GROUP_TAPS;
  localparam integer GROUPS = MRM_TAPS / GROUP_TAPS;
  localparam integer ADDR_W = GROUP_TAPS - 1;
  localparam integer WORDS = 1 << ADDR_W;
  localparam integer WORD_W = MRM_MF_WORD_W;
  localparam integer TERM_W = MRM_TAP_W + 1;
  localparam integer PAIR_W = TERM_W + 1;
  localparam integer SUM_W = MRM_MF_TAP_SUM_W;
  localparam integer INTEGER_W = 32;
  localparam integer GROUP_SUM_W = SUM_W - 1;
  localparam [ADDR_W-1:0] LAST_WORD = {ADDR_W{1'b1}};
  localparam integer LAST = WORDS - 1;
  localparam integer TAP_IDX_W = $clog2(MRM_TAPS);
  localparam integer TABLE_W = GROUPS * WORDS * WORD_W;

  input wire clk;
  input wire rst_n;
  input wire reg_mf_tap_we;
  input wire [TAP_IDX_W-1:0] reg_mf_tap_idx;
  input wire [MRM_TAP_W-1:0] reg_mf_tap_wdata;
  input wire reg_mf_commit;
  input wire ing_bind;
  input wire [MRM_GEN_W-1:0] seq_mf_gen;
  output wire [MRM_TAPS*MRM_TAP_W-1:0] mf_taps;
  output reg [MRM_GEN_W-1:0] mf_gen_active;
  output reg [MRM_GEN_W-1:0] mf_gen_committed;
  output reg mf_pending;
  output reg mf_building;
  output wire [TABLE_W-1:0] table_words;
  output wire [SUM_W-1:0] table_tap_sum;

  reg     [  MRM_TAP_W-1:0] tap_q         [    0:MRM_TAPS-1];
  reg     [     WORD_W-1:0] shadow_word_q [0:GROUPS*WORDS-1];
  reg     [     WORD_W-1:0] active_word_q [0:GROUPS*WORDS-1];
  reg     [      SUM_W-1:0] shadow_sum_q;
  reg     [      SUM_W-1:0] active_sum_q;

  reg                       run_q;
  reg     [     ADDR_W-1:0] word_q;
  reg                       valid_b1;
  reg     [     ADDR_W-1:0] word_b1;
  reg     [     TERM_W-1:0] term_b1       [    0:MRM_TAPS-1];
  reg                       valid_b2;
  reg     [     ADDR_W-1:0] word_b2;
  reg     [     PAIR_W-1:0] pair_b2       [    0:2*GROUPS-1];
  reg                       total_b3;
  reg                       total_b4;
  reg     [GROUP_SUM_W-1:0] half_sum_b4   [             0:1];
  wire                      accept_commit;
  wire                      swap;
  integer                   tap_index;
  integer                   active_index;
  integer                   word_index;
  integer                   pair;
  integer                   term;
  integer                   group;

  assign accept_commit = reg_mf_commit && !mf_pending;
  assign swap = ing_bind && (seq_mf_gen != mf_gen_active) && mf_pending && !mf_building;

  // Shadow taps. The builder reads them while it runs, so tap writes and
  // commits are ignored while a committed set waits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tap_index = 0; tap_index < MRM_TAPS; tap_index = tap_index + 1) begin
        tap_q[tap_index] <= {MRM_TAP_W{1'b0}};
      end
    end else if (reg_mf_tap_we && !mf_pending) begin
      tap_q[reg_mf_tap_idx] <= reg_mf_tap_wdata;
    end
  end

  genvar tap;
  generate
    for (tap = 0; tap < MRM_TAPS; tap = tap + 1) begin : g_tap
      assign mf_taps[tap*MRM_TAP_W+:MRM_TAP_W] = tap_q[tap];
    end
  endgenerate

  // Commit and swap generations
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_gen_active    <= {MRM_GEN_W{1'b0}};
      mf_gen_committed <= {MRM_GEN_W{1'b0}};
      mf_pending       <= 1'b0;
    end else if (accept_commit) begin
      mf_gen_committed <= mf_gen_committed + 1'b1;
      mf_pending       <= 1'b1;
    end else if (swap) begin
      mf_gen_active <= mf_gen_committed;
      mf_pending    <= 1'b0;
    end
  end

  // Step through the table words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      word_q      <= {ADDR_W{1'b0}};
      mf_building <= 1'b0;
    end else begin
      if (accept_commit) begin
        run_q       <= 1'b1;
        word_q      <= {ADDR_W{1'b0}};
        mf_building <= 1'b1;
      end else if (run_q) begin
        word_q <= word_q + 1'b1;
        if (word_q == LAST_WORD) begin
          run_q <= 1'b0;
        end
      end
      if (total_b4) begin
        mf_building <= 1'b0;
      end
    end
  end

  // Sign taps by address bit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b1 <= 1'b0;
      word_b1  <= {ADDR_W{1'b0}};
      for (term = 0; term < MRM_TAPS; term = term + 1) begin
        term_b1[term] <= {TERM_W{1'b0}};
      end
    end else begin
      valid_b1 <= run_q;
      word_b1  <= word_q;
      for (term = 0; term < MRM_TAPS; term = term + 1) begin
        if ((term % GROUP_TAPS) == 0 || word_q[(term%GROUP_TAPS)-1]) begin
          term_b1[term] <= {tap_q[term][MRM_TAP_W-1], tap_q[term]};
        end else begin
          term_b1[term] <= -{tap_q[term][MRM_TAP_W-1], tap_q[term]};
        end
      end
    end
  end

  // Add tap pairs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b2 <= 1'b0;
      word_b2  <= {ADDR_W{1'b0}};
      for (pair = 0; pair < 2 * GROUPS; pair = pair + 1) begin
        pair_b2[pair] <= {PAIR_W{1'b0}};
      end
    end else begin
      valid_b2 <= valid_b1;
      word_b2  <= word_b1;
      for (pair = 0; pair < 2 * GROUPS; pair = pair + 1) begin
        pair_b2[pair] <= {term_b1[2*pair][TERM_W-1], term_b1[2*pair]} +
            {term_b1[2*pair+1][TERM_W-1], term_b1[2*pair+1]};
      end
    end
  end

  // Write the shadow words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_b3 <= 1'b0;
      for (word_index = 0; word_index < GROUPS * WORDS; word_index = word_index + 1) begin
        shadow_word_q[word_index] <= {WORD_W{1'b0}};
      end
    end else begin
      total_b3 <= valid_b2 && (word_b2 == LAST_WORD);
      if (valid_b2) begin
        for (group = 0; group < GROUPS; group = group + 1) begin
          shadow_word_q[group*WORDS+{{(INTEGER_W-ADDR_W) {1'b0}}, word_b2}] <= pair_b2[2*group] + pair_b2[2*group+1];
        end
      end
    end
  end

  // Sum all taps for Q(0)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_b4       <= 1'b0;
      half_sum_b4[0] <= {GROUP_SUM_W{1'b0}};
      half_sum_b4[1] <= {GROUP_SUM_W{1'b0}};
      shadow_sum_q   <= {SUM_W{1'b0}};
    end else begin
      total_b4 <= total_b3;
      if (total_b3) begin
        half_sum_b4[0] <= {
          {(GROUP_SUM_W - WORD_W) {shadow_word_q[0*WORDS+LAST][WORD_W-1]}},
          shadow_word_q[0*WORDS+LAST]
        } + {
          {(GROUP_SUM_W - WORD_W) {shadow_word_q[1*WORDS+LAST][WORD_W-1]}},
          shadow_word_q[1*WORDS+LAST]
        };
        half_sum_b4[1] <= {
          {(GROUP_SUM_W - WORD_W) {shadow_word_q[2*WORDS+LAST][WORD_W-1]}},
          shadow_word_q[2*WORDS+LAST]
        } + {
          {(GROUP_SUM_W - WORD_W) {shadow_word_q[3*WORDS+LAST][WORD_W-1]}},
          shadow_word_q[3*WORDS+LAST]
        };
      end
      if (total_b4) begin
        shadow_sum_q <= {half_sum_b4[0][GROUP_SUM_W-1], half_sum_b4[0]} +
            {half_sum_b4[1][GROUP_SUM_W-1], half_sum_b4[1]};
      end
    end
  end

  // Swap in the shadow set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_sum_q <= {SUM_W{1'b0}};
      for (active_index = 0; active_index < GROUPS * WORDS; active_index = active_index + 1) begin
        active_word_q[active_index] <= {WORD_W{1'b0}};
      end
    end else if (swap) begin
      active_sum_q <= shadow_sum_q;
      for (active_index = 0; active_index < GROUPS * WORDS; active_index = active_index + 1) begin
        active_word_q[active_index] <= shadow_word_q[active_index];
      end
    end
  end

  genvar word;
  generate
    for (word = 0; word < GROUPS * WORDS; word = word + 1) begin : g_word
      assign table_words[word*WORD_W+:WORD_W] = active_word_q[word];
    end
  endgenerate

  assign table_tap_sum = active_sum_q;

endmodule
