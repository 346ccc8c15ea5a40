// Counter range check

module mrm_stsgen_check (
    clk,
    rst_n,
    request,
    segments_minus_one,
    seg_len0,
    seg_len1,
    seg_len2,
    seg_len3,
    seed,
    mark,
    loaded,
    busy,
    decide,
    pass,
    range_end,
    blocks
);

  `include "mrm_defs.vh"
  `include "mrm_stsgen_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire request;
  input wire [MRM_D_NSEG_W-1:0] segments_minus_one;
  input wire [MRM_D_SEG_LEN_W-1:0] seg_len0;
  input wire [MRM_D_SEG_LEN_W-1:0] seg_len1;
  input wire [MRM_D_SEG_LEN_W-1:0] seg_len2;
  input wire [MRM_D_SEG_LEN_W-1:0] seg_len3;
  input wire [STS_BLOCK_W-1:0] seed;
  input wire [STS_MARK_W-1:0] mark;
  input wire loaded;
  output wire busy;
  output wire decide;
  output wire pass;
  output wire [STS_MARK_W-1:0] range_end;
  output wire [STS_NB_W-1:0] blocks;

  localparam integer STEP_W = 4;
  localparam integer SEG_PAD_W = STS_PULSE_SUM_W - MRM_D_SEG_LEN_W;
  localparam [STEP_W-1:0] STEP_IDLE = 4'd0;
  localparam [STEP_W-1:0] STEP_PULSES = 4'd1;
  localparam [STEP_W-1:0] STEP_BLOCKS = 4'd2;
  localparam [STEP_W-1:0] STEP_SLICE0 = 4'd3;
  localparam [STEP_W-1:0] STEP_DECIDE = 4'd8;
  localparam integer PAD_W = STS_SLICE_W * STS_SLICES;
  localparam integer LOW_W = STS_MARK_W - 1;

  reg     [                STEP_W-1:0] step_q;
  reg     [       STS_PULSE_SUM_W-1:0] pair_sum0_q;
  reg     [       STS_PULSE_SUM_W-1:0] pair_sum1_q;
  reg     [       STS_PULSE_SUM_W-1:0] pulses_q;
  reg     [              STS_NB_W-1:0] blocks_q;
  reg                                  carry_q;
  reg                                  below_q;
  reg                                  low_nonzero_q;
  reg     [                 PAD_W-1:0] end_q;

  wire    [                 PAD_W-1:0] seed_pad;
  wire    [                 PAD_W-1:0] mark_pad;
  reg     [           STS_SLICE_W-1:0] seed_slice;
  reg     [           STS_SLICE_W-1:0] mark_slice;
  integer                              fold;
  integer                              store;
  wire    [           STS_SLICE_W-1:0] addend;
  wire    [             STS_SLICE_W:0] slice_sum;
  wire                                 slice_below;
  wire    [           STS_SLICE_W-1:0] slice_low_bits;
  wire    [            STS_SLICES-1:0] slice_active;
  wire    [STS_SLICES*STS_SLICE_W-1:0] seed_masked;
  wire    [STS_SLICES*STS_SLICE_W-1:0] mark_masked;
  wire                                 wraps;

  // Pad both operands to whole slices
  assign seed_pad = {{(PAD_W - STS_BLOCK_W) {1'b0}}, seed};
  assign mark_pad = {{(PAD_W - STS_MARK_W) {1'b0}}, mark};

  // Select the operands of the current slice
  genvar slice;
  generate
    for (slice = 0; slice < STS_SLICES; slice = slice + 1) begin : g_select
      assign slice_active[slice] = (step_q == STEP_SLICE0 + slice);
      assign seed_masked[slice*STS_SLICE_W+:STS_SLICE_W] =
          seed_pad[slice*STS_SLICE_W+:STS_SLICE_W] & {STS_SLICE_W{slice_active[slice]}};
      assign mark_masked[slice*STS_SLICE_W+:STS_SLICE_W] =
          mark_pad[slice*STS_SLICE_W+:STS_SLICE_W] & {STS_SLICE_W{slice_active[slice]}};
    end
  endgenerate

  // Fold the masked slices into one operand pair
  always @(*) begin
    seed_slice = {STS_SLICE_W{1'b0}};
    mark_slice = {STS_SLICE_W{1'b0}};
    for (fold = 0; fold < STS_SLICES; fold = fold + 1) begin
      seed_slice = seed_slice | seed_masked[fold*STS_SLICE_W+:STS_SLICE_W];
      mark_slice = mark_slice | mark_masked[fold*STS_SLICE_W+:STS_SLICE_W];
    end
  end

  // Add and compare one slice
  assign addend = (step_q == STEP_SLICE0) ? {{(STS_SLICE_W - STS_NB_W) {1'b0}}, blocks_q} : {STS_SLICE_W{1'b0}};
  assign slice_sum = {1'b0, seed_slice} + {1'b0, addend} + {{STS_SLICE_W{1'b0}}, carry_q};
  assign slice_below = (seed_slice < mark_slice) || ((seed_slice == mark_slice) && below_q);

  // Keep only the bits below 2^128 for the wrap test
  assign slice_low_bits = (step_q == STEP_DECIDE - 1'b1) ?
      (slice_sum[STS_SLICE_W-1:0] & {{(PAD_W - LOW_W) {1'b0}}, {(STS_SLICE_W - PAD_W + LOW_W) {1'b1}}}) :
      slice_sum[STS_SLICE_W-1:0];

  // Step through the check. SEED + NB and the SEED against mark compare
  // run one 26-bit slice per cycle from the bottom, one add per stage.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      pair_sum0_q <= {STS_PULSE_SUM_W{1'b0}};
      pair_sum1_q <= {STS_PULSE_SUM_W{1'b0}};
      pulses_q <= {STS_PULSE_SUM_W{1'b0}};
      blocks_q <= {STS_NB_W{1'b0}};
      carry_q <= 1'b0;
      below_q <= 1'b0;
      low_nonzero_q <= 1'b0;
      end_q <= {PAD_W{1'b0}};
    end else begin
      case (step_q)
        STEP_IDLE: begin
          if (request) begin
            pair_sum0_q <= {{SEG_PAD_W{1'b0}}, seg_len0} + {{SEG_PAD_W{1'b0}}, (segments_minus_one >= 2'd1) ? seg_len1 : {MRM_D_SEG_LEN_W{1'b0}}};
            pair_sum1_q <= {{SEG_PAD_W{1'b0}}, (segments_minus_one >= 2'd2) ? seg_len2 : {MRM_D_SEG_LEN_W{1'b0}}} +
                {{SEG_PAD_W{1'b0}}, (segments_minus_one == 2'd3) ? seg_len3 : {MRM_D_SEG_LEN_W{1'b0}}};
            carry_q <= 1'b0;
            below_q <= 1'b0;
            low_nonzero_q <= 1'b0;
            step_q <= STEP_PULSES;
          end
        end
        STEP_PULSES: begin
          pulses_q <= pair_sum0_q + pair_sum1_q;
          step_q   <= STEP_BLOCKS;
        end
        STEP_BLOCKS: begin
          blocks_q <= pulses_q[STS_PULSE_SUM_W-1:STS_PULSES_PER_BLOCK_LOG2] +
              {{(STS_NB_W - 1) {1'b0}}, |pulses_q[STS_PULSES_PER_BLOCK_LOG2-1:0]};
          step_q <= STEP_SLICE0;
        end
        STEP_DECIDE: begin
          step_q <= STEP_IDLE;
        end
        default: begin
          if (step_q < STEP_DECIDE) begin
            for (store = 0; store < STS_SLICES; store = store + 1) begin
              if (slice_active[store]) begin
                end_q[store*STS_SLICE_W+:STS_SLICE_W] <= slice_sum[STS_SLICE_W-1:0];
              end
            end
            carry_q <= slice_sum[STS_SLICE_W];
            below_q <= slice_below;
            low_nonzero_q <= low_nonzero_q || (|slice_low_bits);
            step_q <= step_q + 1'b1;
          end else begin
            step_q <= STEP_IDLE;
          end
        end
      endcase
    end
  end

  // Refuse below the mark or past 2^128
  assign wraps = end_q[STS_MARK_W-1] && low_nonzero_q;
  assign busy = (step_q != STEP_IDLE);
  assign decide = (step_q == STEP_DECIDE);
  assign pass = loaded && !below_q && !wraps;
  assign range_end = end_q[STS_MARK_W-1:0];
  assign blocks = blocks_q;

endmodule
