// Fit templates and their tables

module mrm_fp_tpl (
    clk,
    rst_n,
    seq_fp_gen,
    ing_bind,
    reg_fp_tpl_we,
    reg_fp_tpl_idx,
    reg_fp_tpl_wdata,
    reg_fp_commit,
    fp_tpl,
    fp_gen_active,
    fp_gen_committed,
    fp_pending,
    fp_building,
    lookup_en,
    lookup_addr,
    lookup_num,
    lookup_den,
    q0_num,
    q0_den
);

  `include "mrm_defs.vh"

  localparam integer TAPS = MRM_FIT_TAPS;
  localparam integer TPL_W = MRM_FP_TPL_W;
  localparam integer WORD_W = MRM_FP_TABLE_W;
  localparam integer ADDR_W = MRM_FP_TABLE_ADDR_W;
  localparam integer ENTRIES = 1 << ADDR_W;
  localparam integer RAM_ADDR_W = ADDR_W + 1;
  localparam integer SHADOW_W = 2 * TAPS * TPL_W;
  localparam integer PAIR_W = TPL_W + 2;
  localparam integer QUAD_W = TPL_W + 3;

  input wire clk;
  input wire rst_n;
  input wire [MRM_GEN_W-1:0] seq_fp_gen;
  input wire ing_bind;
  input wire reg_fp_tpl_we;
  input wire [$clog2(2 * TAPS)-1:0] reg_fp_tpl_idx;
  input wire [TPL_W-1:0] reg_fp_tpl_wdata;
  input wire reg_fp_commit;
  output wire [SHADOW_W-1:0] fp_tpl;
  output wire [MRM_GEN_W-1:0] fp_gen_active;
  output wire [MRM_GEN_W-1:0] fp_gen_committed;
  output wire fp_pending;
  output wire fp_building;
  input wire lookup_en;
  input wire [ADDR_W-1:0] lookup_addr;
  output wire [WORD_W-1:0] lookup_num;
  output wire [WORD_W-1:0] lookup_den;
  output wire [WORD_W-1:0] q0_num;
  output wire [WORD_W-1:0] q0_den;

  reg  [  SHADOW_W-1:0] shadow_q;
  reg  [ MRM_GEN_W-1:0] gen_active_q;
  reg  [ MRM_GEN_W-1:0] gen_committed_q;
  reg                   pending_q;
  reg                   building_q;
  reg                   active_bank_q;
  reg                   active_zero_q;
  reg  [    WORD_W-1:0] q0_num_q        [     0:1];
  reg  [    WORD_W-1:0] q0_den_q        [     0:1];
  reg                   lookup_zero_q;

  // Builder pipeline
  reg  [    ADDR_W-1:0] build_addr_q;
  reg                   issuing_q;
  reg                   build_valid_s1;
  reg                   build_valid_s2;
  reg  [    ADDR_W-1:0] build_addr_s1;
  reg  [    ADDR_W-1:0] build_addr_s2;
  reg  [    PAIR_W-1:0] pair_num_s1     [     0:3];
  reg  [    PAIR_W-1:0] pair_den_s1     [     0:3];
  reg  [    QUAD_W-1:0] quad_num_s2     [     0:1];
  reg  [    QUAD_W-1:0] quad_den_s2     [     0:1];
  wire [    WORD_W-1:0] sum_num_s2;
  wire [    WORD_W-1:0] sum_den_s2;
  wire [       TPL_W:0] term_num        [0:TAPS-1];
  wire [       TPL_W:0] term_den        [0:TAPS-1];
  wire                  swap;
  wire                  ram_wr_en;
  wire [RAM_ADDR_W-1:0] ram_wr_addr;
  wire [RAM_ADDR_W-1:0] ram_rd_addr;
  wire [  2*WORD_W-1:0] ram_rd_data;

  // Write the shadow templates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= {SHADOW_W{1'b0}};
    end else if (reg_fp_tpl_we && !pending_q) begin
      shadow_q[reg_fp_tpl_idx*TPL_W+:TPL_W] <= reg_fp_tpl_wdata;
    end
  end

  // Commit, build and swap. Lookups read zero until the first swap to avoid
  // relying on RAM contents after reset.
  assign swap = ing_bind && pending_q && !building_q && (seq_fp_gen != gen_active_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_active_q    <= {MRM_GEN_W{1'b0}};
      gen_committed_q <= {MRM_GEN_W{1'b0}};
      pending_q       <= 1'b0;
      building_q      <= 1'b0;
      issuing_q       <= 1'b0;
      build_addr_q    <= {ADDR_W{1'b0}};
      active_bank_q   <= 1'b0;
      active_zero_q   <= 1'b1;
    end else begin
      if (reg_fp_commit && !pending_q) begin
        gen_committed_q <= gen_committed_q + 1'b1;
        pending_q       <= 1'b1;
        building_q      <= 1'b1;
        issuing_q       <= 1'b1;
        build_addr_q    <= {ADDR_W{1'b0}};
      end else begin
        if (issuing_q) begin
          build_addr_q <= build_addr_q + 1'b1;
          if (build_addr_q == {ADDR_W{1'b1}}) begin
            issuing_q <= 1'b0;
          end
        end
        if (build_valid_s2 && build_addr_s2 == {ADDR_W{1'b1}}) begin
          building_q <= 1'b0;
        end
      end
      if (swap) begin
        gen_active_q  <= gen_committed_q;
        pending_q     <= 1'b0;
        active_bank_q <= ~active_bank_q;
        active_zero_q <= 1'b0;
      end
    end
  end

  // Form the offset-binary terms of S. A. White, "Applications of
  // Distributed Arithmetic to Digital Signal Processing: A Tutorial Review",
  // section "Technical Overview of Distributed Arithmetic", halved with tap 0
  // choosing the sign.
  genvar k;
  generate
    for (k = 0; k < TAPS; k = k + 1) begin : g_term
      wire [TPL_W:0] tpl0;
      wire [TPL_W:0] tpl1;
      wire           plus;

      assign tpl0 = {shadow_q[k*TPL_W+TPL_W-1], shadow_q[k*TPL_W+:TPL_W]};
      assign tpl1 = {shadow_q[(TAPS+k)*TPL_W+TPL_W-1], shadow_q[(TAPS+k)*TPL_W+:TPL_W]};
      if (k == 0) begin : g_first
        assign plus = 1'b1;
      end else begin : g_rest
        assign plus = build_addr_q[k-1];
      end
      assign term_num[k] = plus ? tpl1 : -tpl1;
      assign term_den[k] = plus ? tpl0 : -tpl0;
    end
  endgenerate

  // Add the terms in two stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_s1 <= 1'b0;
      build_valid_s2 <= 1'b0;
    end else begin
      build_valid_s1 <= issuing_q;
      build_valid_s2 <= build_valid_s1;
    end
  end

  always @(posedge clk) begin
    build_addr_s1 <= build_addr_q;
    build_addr_s2 <= build_addr_s1;
    pair_num_s1[0] <= {term_num[0][TPL_W], term_num[0]} + {term_num[1][TPL_W], term_num[1]};
    pair_num_s1[1] <= {term_num[2][TPL_W], term_num[2]} + {term_num[3][TPL_W], term_num[3]};
    pair_num_s1[2] <= {term_num[4][TPL_W], term_num[4]} + {term_num[5][TPL_W], term_num[5]};
    pair_num_s1[3] <= {term_num[6][TPL_W], term_num[6]} + {term_num[7][TPL_W], term_num[7]};
    pair_den_s1[0] <= {term_den[0][TPL_W], term_den[0]} + {term_den[1][TPL_W], term_den[1]};
    pair_den_s1[1] <= {term_den[2][TPL_W], term_den[2]} + {term_den[3][TPL_W], term_den[3]};
    pair_den_s1[2] <= {term_den[4][TPL_W], term_den[4]} + {term_den[5][TPL_W], term_den[5]};
    pair_den_s1[3] <= {term_den[6][TPL_W], term_den[6]} + {term_den[7][TPL_W], term_den[7]};
    quad_num_s2[0] <= {pair_num_s1[0][PAIR_W-1], pair_num_s1[0]} +
        {pair_num_s1[1][PAIR_W-1], pair_num_s1[1]};
    quad_num_s2[1] <= {pair_num_s1[2][PAIR_W-1], pair_num_s1[2]} +
        {pair_num_s1[3][PAIR_W-1], pair_num_s1[3]};
    quad_den_s2[0] <= {pair_den_s1[0][PAIR_W-1], pair_den_s1[0]} +
        {pair_den_s1[1][PAIR_W-1], pair_den_s1[1]};
    quad_den_s2[1] <= {pair_den_s1[2][PAIR_W-1], pair_den_s1[2]} +
        {pair_den_s1[3][PAIR_W-1], pair_den_s1[3]};
  end

  assign sum_num_s2 = {quad_num_s2[0][QUAD_W-1], quad_num_s2[0]} +
      {quad_num_s2[1][QUAD_W-1], quad_num_s2[1]};
  assign sum_den_s2 = {quad_den_s2[0][QUAD_W-1], quad_den_s2[0]} +
      {quad_den_s2[1][QUAD_W-1], quad_den_s2[1]};

  // Keep Q(0), the negated all-ones word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q0_num_q[0] <= {WORD_W{1'b0}};
      q0_num_q[1] <= {WORD_W{1'b0}};
      q0_den_q[0] <= {WORD_W{1'b0}};
      q0_den_q[1] <= {WORD_W{1'b0}};
    end else if (build_valid_s2 && build_addr_s2 == {ADDR_W{1'b1}}) begin
      q0_num_q[~active_bank_q] <= -sum_num_s2;
      q0_den_q[~active_bank_q] <= -sum_den_s2;
    end
  end

  assign ram_wr_en   = build_valid_s2;
  assign ram_wr_addr = {~active_bank_q, build_addr_s2};
  assign ram_rd_addr = {active_bank_q, lookup_addr};

  mrm_ram_1r1w #(
      .DEPTH(2 * ENTRIES),
      .WIDTH(2 * WORD_W)
  ) table_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data({sum_num_s2, sum_den_s2}),
      .rd_en  (lookup_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .forward()
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_zero_q <= 1'b1;
    end else if (lookup_en) begin
      lookup_zero_q <= active_zero_q;
    end
  end

  assign lookup_num       = lookup_zero_q ? {WORD_W{1'b0}} : ram_rd_data[2*WORD_W-1:WORD_W];
  assign lookup_den       = lookup_zero_q ? {WORD_W{1'b0}} : ram_rd_data[WORD_W-1:0];
  assign q0_num           = active_zero_q ? {WORD_W{1'b0}} : q0_num_q[active_bank_q];
  assign q0_den           = active_zero_q ? {WORD_W{1'b0}} : q0_den_q[active_bank_q];

  assign fp_tpl           = shadow_q;
  assign fp_gen_active    = gen_active_q;
  assign fp_gen_committed = gen_committed_q;
  assign fp_pending       = pending_q;
  assign fp_building      = building_q;

endmodule
