// Matched filter

module mrm_mf (
    clk,
    rst_n,
    seq_desc,
    seq_mf_gen,
    ing_bind,
    rot_valid,
    rot_sof,
    rot_idx,
    rot_i0,
    rot_q0,
    rot_i1,
    rot_q1,
    reg_mf_tap_we,
    reg_mf_tap_idx,
    reg_mf_tap_wdata,
    reg_mf_commit,
    mf_taps,
    mf_gen_active,
    mf_gen_committed,
    mf_pending,
    mf_building,
    mf_valid,
    mf_sof,
    mf_idx,
    mf_i0,
    mf_q0,
    mf_i1,
    mf_q1
);

  `include "mrm_defs.vh"

  localparam integer TAP_IDX_W = $clog2(MRM_TAPS);
  localparam integer GROUP_TAPS = MRM_MF_GROUP_TAPS;
  localparam integer TABLE_W = (MRM_TAPS / GROUP_TAPS) * (1 << (GROUP_TAPS - 1)) * MRM_MF_WORD_W;
  localparam integer TAP_SUM_W = MRM_MF_TAP_SUM_W;

  input wire clk;
  input wire rst_n;
  // Only MF_SHIFT is used from the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_DESC_W-1:0] seq_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MRM_GEN_W-1:0] seq_mf_gen;
  input wire ing_bind;
  input wire rot_valid;
  input wire rot_sof;
  input wire [MRM_IDX_W-1:0] rot_idx;
  input wire [MRM_ROT_W-1:0] rot_i0;
  input wire [MRM_ROT_W-1:0] rot_q0;
  input wire [MRM_ROT_W-1:0] rot_i1;
  input wire [MRM_ROT_W-1:0] rot_q1;
  input wire reg_mf_tap_we;
  input wire [TAP_IDX_W-1:0] reg_mf_tap_idx;
  input wire [MRM_TAP_W-1:0] reg_mf_tap_wdata;
  input wire reg_mf_commit;
  output wire [MRM_TAPS*MRM_TAP_W-1:0] mf_taps;
  output wire [MRM_GEN_W-1:0] mf_gen_active;
  output wire [MRM_GEN_W-1:0] mf_gen_committed;
  output wire mf_pending;
  output wire mf_building;
  output reg mf_valid;
  output reg mf_sof;
  output reg [MRM_IDX_W-1:0] mf_idx;
  output wire [MRM_MF_W-1:0] mf_i0;
  output wire [MRM_MF_W-1:0] mf_q0;
  output wire [MRM_MF_W-1:0] mf_i1;
  output wire [MRM_MF_W-1:0] mf_q1;

  localparam integer SPAN = MRM_TAPS + 1;
  localparam integer WINDOW_W = MRM_TAPS * MRM_ROT_W;
  localparam integer LATENCY = 10;

  wire    [         TABLE_W-1:0] table_words;
  wire    [       TAP_SUM_W-1:0] table_tap_sum;
  wire    [MRM_D_MF_SHIFT_W-1:0] shift;

  reg     [       MRM_ROT_W-1:0] window_i_q    [   0:SPAN-1];
  reg     [       MRM_ROT_W-1:0] window_q_q    [   0:SPAN-1];
  reg                            valid_q       [0:LATENCY-1];
  reg                            sof_q         [0:LATENCY-1];
  reg     [       MRM_IDX_W-1:0] idx_q         [0:LATENCY-1];
  wire    [        WINDOW_W-1:0] early_i;
  wire    [        WINDOW_W-1:0] early_q;
  wire    [        WINDOW_W-1:0] late_i;
  wire    [        WINDOW_W-1:0] late_q;
  integer                        position;
  integer                        stage;
  integer                        index_stage;

  assign shift = seq_desc[MRM_D_MF_SHIFT_LSB+:MRM_D_MF_SHIFT_W];

  mrm_mf_tables tables (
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

  // Shift pairs into the history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (position = 0; position < SPAN; position = position + 1) begin
        window_i_q[position] <= {MRM_ROT_W{1'b0}};
        window_q_q[position] <= {MRM_ROT_W{1'b0}};
      end
    end else if (rot_valid) begin
      window_i_q[0] <= rot_i1;
      window_q_q[0] <= rot_q1;
      window_i_q[1] <= rot_i0;
      window_q_q[1] <= rot_q0;
      for (position = 2; position < SPAN; position = position + 1) begin
        window_i_q[position] <= rot_sof ? {MRM_ROT_W{1'b0}} : window_i_q[position-2];
        window_q_q[position] <= rot_sof ? {MRM_ROT_W{1'b0}} : window_q_q[position-2];
      end
    end
  end

  // Tap the window per sample
  genvar tap;
  generate
    for (tap = 0; tap < MRM_TAPS; tap = tap + 1) begin : g_tap
      assign late_i[tap*MRM_ROT_W+:MRM_ROT_W]  = window_i_q[tap];
      assign late_q[tap*MRM_ROT_W+:MRM_ROT_W]  = window_q_q[tap];
      assign early_i[tap*MRM_ROT_W+:MRM_ROT_W] = window_i_q[tap+1];
      assign early_q[tap*MRM_ROT_W+:MRM_ROT_W] = window_q_q[tap+1];
    end
  endgenerate

  mrm_mf_lane lane_i0 (
      .clk          (clk),
      .window       (early_i),
      .table_words  (table_words),
      .table_tap_sum(table_tap_sum),
      .shift        (shift),
      .mf_out       (mf_i0)
  );

  mrm_mf_lane lane_q0 (
      .clk          (clk),
      .window       (early_q),
      .table_words  (table_words),
      .table_tap_sum(table_tap_sum),
      .shift        (shift),
      .mf_out       (mf_q0)
  );

  mrm_mf_lane lane_i1 (
      .clk          (clk),
      .window       (late_i),
      .table_words  (table_words),
      .table_tap_sum(table_tap_sum),
      .shift        (shift),
      .mf_out       (mf_i1)
  );

  mrm_mf_lane lane_q1 (
      .clk          (clk),
      .window       (late_q),
      .table_words  (table_words),
      .table_tap_sum(table_tap_sum),
      .shift        (shift),
      .mf_out       (mf_q1)
  );

  // Delay valid, sof and index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        valid_q[stage] <= 1'b0;
        sof_q[stage]   <= 1'b0;
      end
      mf_valid <= 1'b0;
      mf_sof   <= 1'b0;
    end else begin
      valid_q[0] <= rot_valid;
      sof_q[0]   <= rot_valid && rot_sof;
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        valid_q[stage] <= valid_q[stage-1];
        sof_q[stage]   <= sof_q[stage-1];
      end
      mf_valid <= valid_q[LATENCY-1];
      mf_sof   <= sof_q[LATENCY-1];
    end
  end

  always @(posedge clk) begin
    idx_q[0] <= rot_idx;
    for (index_stage = 1; index_stage < LATENCY; index_stage = index_stage + 1) begin
      idx_q[index_stage] <= idx_q[index_stage-1];
    end
    mf_idx <= idx_q[LATENCY-1];
  end

endmodule
