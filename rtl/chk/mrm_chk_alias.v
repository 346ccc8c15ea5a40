// Span check alias engine

module mrm_chk_alias (
    clk,
    rst_n,
    start,
    abort,
    alias_depth,
    count,
    recip,
    count_len,
    fp_shift,
    corr_sums,
    pair_sums,
    in_valid,
    in_ready,
    in_first,
    in_last,
    in_end,
    in_inside,
    in_x_i,
    in_x_q,
    in_tail,
    in_slope,
    out_valid,
    out_last,
    out_alias,
    out_slope,
    out_centre,
    out_wide
);

  /* verilator lint_off UNUSEDPARAM */
  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "mrm_mul_defs.vh"

  // Class lags u = 0 to 16 hold offsets m = u - 8
  localparam integer LAGS = MRM_CLASS_LAGS;
  localparam integer CENTRE = MRM_ALIAS_DEPTH_MAX;
  localparam integer U_W = 5;
  localparam integer DEPTH_W = MRM_ALIAS_DEPTH_W;
  localparam integer AMP_W = MRM_SPAN_AMP_W;
  localparam integer CORR_W = MRM_POLSUM_W;
  localparam integer CORRS = MRM_CORR_SUMS;
  localparam integer PAIRS = MRM_PAIR_SUMS;
  localparam integer SLOTS = MRM_PAIR_SLOTS;
  localparam integer REACH = MRM_SPAN_REACH;
  localparam integer SQUARE_W = 2 * CORR_W;
  localparam integer RECIP_W = MRM_RECIP_W;
  localparam integer SHIFT_W = MRM_COUNT_LEN_W;
  localparam integer ROUND_W = 2 * MRM_RECIP_BITS + 1;
  localparam integer COUNT_W = MRM_CHECKED_W;
  localparam integer TAIL_W = MRM_SPAN_TAIL_W;
  localparam integer SLOPE_RAW_W = MRM_SPAN_SLOPE_RAW_W;
  localparam integer SLOPE_W = MRM_SPAN_SLOPE_W;
  localparam integer OUT_ALIAS_W = MRM_SPAN_ALIAS_W;
  localparam integer OUT_CENTRE_W = MRM_SPAN_CENTRE_W;
  localparam integer ALIAS_W = 62;
  localparam integer CENTRE_W = 37;
  localparam integer FP_SHIFT_W = 4;
  localparam [DEPTH_W-1:0] DEPTH_MAX = CENTRE[DEPTH_W-1:0];
  localparam [U_W-1:0] CENTRE_U = CENTRE[U_W-1:0];
  localparam [SHIFT_W-1:0] GAIN_SHIFT = MRM_RECIP_FRACTION[SHIFT_W-1:0];
  localparam integer ENTRY_W = 6;
  localparam integer AHEAD = REACH + 1;
  localparam integer BEHIND = REACH - 1;
  localparam [ENTRY_W-1:0] AHEAD_BASE = AHEAD[ENTRY_W-1:0];
  localparam [ENTRY_W-1:0] BEHIND_BASE = BEHIND[ENTRY_W-1:0];
  localparam integer SCALE_MAX = 2 * ((1 << FP_SHIFT_W) - 1);
  localparam integer WIDE_ALIAS_W = ALIAS_W + SCALE_MAX;
  localparam integer WIDE_SLOPE_W = SLOPE_RAW_W + SCALE_MAX;
  localparam integer WIDE_CENTRE_W = CENTRE_W + SCALE_MAX;

  // Lags in flight, from the input to the result
  localparam integer RING = 8;
  localparam integer RING_W = 3;
  localparam integer HOLDS = 3;
  localparam integer HOLD_W = 2;
  localparam [RING_W:0] RING_FULL = RING[RING_W:0];
  localparam [HOLD_W:0] HOLDS_FULL = HOLDS[HOLD_W:0];
  localparam [HOLD_W-1:0] LAST_HOLD = HOLDS[HOLD_W-1:0] - 1'b1;

  // Products C(e) C(-e) for the second-order gain
  localparam integer GAIN_TERMS = REACH;
  localparam integer GAIN_INDEX_W = 4;
  localparam integer GAIN_MUL_LATENCY = mrm_mul_latency(CORR_W, CORR_W);
  localparam integer GAIN_WAIT = GAIN_MUL_LATENCY + GAIN_TERMS + 1;
  localparam integer GAIN_WAIT_W = 6;

  // Step tag of the sidelobe pass: hold slot, channel, lag, last step
  localparam integer TAG_W = HOLD_W + 1 + U_W + 1;

  input wire clk;
  input wire rst_n;

  // Job values, held from start to the next start
  input wire start;
  /* verilator lint_off SYMRSVDWORD */
  input wire abort;
  /* verilator lint_on SYMRSVDWORD */
  input wire [DEPTH_W-1:0] alias_depth;
  input wire [COUNT_W-1:0] count;
  input wire [RECIP_W-1:0] recip;
  input wire [SHIFT_W-1:0] count_len;
  input wire [FP_SHIFT_W-1:0] fp_shift;
  input wire [CORRS*CORR_W-1:0] corr_sums;
  input wire [PAIRS*CORR_W-1:0] pair_sums;

  // Class amplitudes of each tested lag, m = -D to D
  input wire in_valid;
  output wire in_ready;
  input wire in_first;
  input wire in_last;
  input wire in_end;
  input wire in_inside;
  input wire [AMP_W-1:0] in_x_i;
  input wire [AMP_W-1:0] in_x_q;
  input wire [TAIL_W-1:0] in_tail;
  input wire [SLOPE_RAW_W-1:0] in_slope;

  // One result per tested lag
  output reg out_valid;
  output reg out_last;
  output reg [OUT_ALIAS_W-1:0] out_alias;
  output reg [SLOPE_W-1:0] out_slope;
  output reg [OUT_CENTRE_W-1:0] out_centre;
  output reg out_wide;

  genvar u;
  genvar k;
  genvar e;

  // Take the job values
  reg                   job_q;
  reg  [       U_W-1:0] low_u_q;
  reg  [       U_W-1:0] high_u_q;
  reg  [      LAGS-1:0] range_q;
  reg  [   RECIP_W-1:0] recip_q;
  reg  [   SHIFT_W-1:0] shift_q;
  reg  [   ROUND_W-1:0] round_q;
  reg  [   ROUND_W-1:0] gain_round_q;
  reg  [   COUNT_W-1:0] count_q;
  reg  [FP_SHIFT_W-1:0] scale_q;

  wire [   DEPTH_W-1:0] depth_in = (alias_depth > DEPTH_MAX) ? DEPTH_MAX : alias_depth;
  wire [   SHIFT_W-1:0] shift_in = MRM_RECIP_BITS[SHIFT_W-1:0] + count_len;
  wire [      LAGS-1:0] range_in;
  wire                  flush = start || abort;

  generate
    for (u = 0; u < LAGS; u = u + 1) begin : g_range
      localparam integer DISTANCE = (u < CENTRE) ? CENTRE - u : u - CENTRE;

      if (DISTANCE == 0) begin : g_centre
        assign range_in[u] = 1'b1;
      end else begin : g_side
        assign range_in[u] = depth_in >= DISTANCE[DEPTH_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= 1'b0;
    end else if (start) begin
      job_q <= 1'b1;
    end else if (abort) begin
      job_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_u_q      <= CENTRE_U;
      high_u_q     <= CENTRE_U;
      range_q      <= {LAGS{1'b0}};
      recip_q      <= {RECIP_W{1'b0}};
      shift_q      <= {SHIFT_W{1'b0}};
      round_q      <= {ROUND_W{1'b0}};
      gain_round_q <= {ROUND_W{1'b0}};
      count_q      <= {COUNT_W{1'b0}};
      scale_q      <= {FP_SHIFT_W{1'b0}};
    end else if (start) begin
      low_u_q <= CENTRE_U - {1'b0, depth_in};
      high_u_q <= CENTRE_U + {1'b0, depth_in};
      range_q <= range_in;
      recip_q <= recip;
      shift_q <= shift_in;
      round_q <= {{(ROUND_W - 1) {1'b0}}, 1'b1} << (shift_in - 1'b1);
      gain_round_q <= (shift_in > GAIN_SHIFT) ?
          {{(ROUND_W - 1) {1'b0}}, 1'b1} << (shift_in - GAIN_SHIFT - 1'b1) : {ROUND_W{1'b0}};
      count_q <= count;
      scale_q <= fp_shift;
    end
  end

  // Form C(e) C(-e) for e = 1 to 16, one a cycle after the start
  reg  [        GAIN_WAIT_W-1:0] gain_wait_q;
  reg  [       GAIN_INDEX_W-1:0] gain_issue_q;
  reg  [GAIN_TERMS*SQUARE_W-1:0] gain_terms_q;
  wire                           gain_ready = job_q && (gain_wait_q == {GAIN_WAIT_W{1'b0}});
  wire                           gain_busy = gain_wait_q != {GAIN_WAIT_W{1'b0}};
  wire [       GAIN_INDEX_W-1:0] gain_written;
  wire                           gain_valid;
  wire [           SQUARE_W-1:0] gain_product;
  wire [                    5:0] ahead_entry = AHEAD_BASE + {2'b00, gain_issue_q};
  wire [                    5:0] behind_entry = BEHIND_BASE - {2'b00, gain_issue_q};
  wire [             CORR_W-1:0] corr_ahead = corr_sums[ahead_entry*CORR_W+:CORR_W];
  wire [             CORR_W-1:0] corr_behind = corr_sums[behind_entry*CORR_W+:CORR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_wait_q  <= {GAIN_WAIT_W{1'b0}};
      gain_issue_q <= {GAIN_INDEX_W{1'b0}};
    end else if (start) begin
      gain_wait_q  <= GAIN_WAIT[GAIN_WAIT_W-1:0];
      gain_issue_q <= {GAIN_INDEX_W{1'b0}};
    end else if (gain_busy) begin
      gain_wait_q  <= gain_wait_q - 1'b1;
      gain_issue_q <= gain_issue_q + 1'b1;
    end
  end

  mrm_chk_mul #(
      .A_W     (CORR_W),
      .B_W     (CORR_W),
      .SIGNED_A(1),
      .SIGNED_B(1)
  ) gain_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gain_busy),
      .a        (corr_ahead),
      .b        (corr_behind),
      .out_valid(gain_valid),
      .product  (gain_product)
  );

  mrm_chk_shift #(
      .WIDTH (GAIN_INDEX_W),
      .CYCLES(GAIN_MUL_LATENCY)
  ) gain_index_line (
      .clk     (clk),
      .in_data (gain_issue_q),
      .out_data(gain_written)
  );

  // Products issued before a start may still land, and the issue runs on
  // long enough after it to overwrite every one of them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_terms_q <= {(GAIN_TERMS * SQUARE_W) {1'b0}};
    end else if (gain_valid) begin
      gain_terms_q[gain_written*SQUARE_W+:SQUARE_W] <= gain_product;
    end
  end

  // Lay out C(d) with C(0) taken out, and C(|d|) C(-|d|) with zero at d = 0
  wire [  CORRS*CORR_W-1:0] corr_off_centre;
  wire [CORRS*SQUARE_W-1:0] gain_line;

  generate
    for (e = 0; e < CORRS; e = e + 1) begin : g_line
      if (e == REACH) begin : g_centre
        assign corr_off_centre[e*CORR_W+:CORR_W] = {CORR_W{1'b0}};
        assign gain_line[e*SQUARE_W+:SQUARE_W]   = {SQUARE_W{1'b0}};
      end else if (e > REACH) begin : g_ahead
        assign corr_off_centre[e*CORR_W+:CORR_W] = corr_sums[e*CORR_W+:CORR_W];
        assign gain_line[e*SQUARE_W+:SQUARE_W]   = gain_terms_q[(e-REACH-1)*SQUARE_W+:SQUARE_W];
      end else begin : g_behind
        assign corr_off_centre[e*CORR_W+:CORR_W] = corr_sums[e*CORR_W+:CORR_W];
        assign gain_line[e*SQUARE_W+:SQUARE_W]   = gain_terms_q[(REACH-e-1)*SQUARE_W+:SQUARE_W];
      end
    end
  endgenerate

  // Count lags at each point of the engine
  reg  [        RING_W:0] in_lag_q;
  reg  [        RING_W:0] side_lag_q;
  reg  [        RING_W:0] form_lag_q;
  reg  [        RING_W:0] out_lag_q;
  wire [        RING_W:0] lags_held = in_lag_q - out_lag_q;

  // Take the beats into two amplitude buffers
  wire [2*LAGS*AMP_W-1:0] x_i_all;
  wire [2*LAGS*AMP_W-1:0] x_q_all;
  wire [      2*LAGS-1:0] inside_all;
  reg  [             1:0] x_full_q;
  reg  [         U_W-1:0] beat_u_q;
  wire                    in_buffer = in_lag_q[0];
  wire                    in_take = in_valid && in_ready;
  wire [         U_W-1:0] beat_u = in_first ? low_u_q : beat_u_q;

  assign in_ready = job_q && !x_full_q[in_buffer] && (lags_held < RING_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_u_q <= CENTRE_U;
    end else if (in_take) begin
      beat_u_q <= beat_u + 1'b1;
    end
  end

  generate
    for (e = 0; e < 2 * LAGS; e = e + 1) begin : g_beat
      localparam integer BUFFER_INDEX = e / LAGS;
      localparam integer LAG_INDEX = e % LAGS;
      localparam BUFFER = BUFFER_INDEX[0];
      localparam [U_W-1:0] LAG = LAG_INDEX[U_W-1:0];

      reg [AMP_W-1:0] x_i_q;
      reg [AMP_W-1:0] x_q_q;
      reg             inside_q;

      always @(posedge clk) begin
        if (in_take && in_buffer == BUFFER && beat_u == LAG) begin
          x_i_q    <= in_x_i;
          x_q_q    <= in_x_q;
          inside_q <= in_inside;
        end
      end

      assign x_i_all[e*AMP_W+:AMP_W] = x_i_q;
      assign x_q_all[e*AMP_W+:AMP_W] = x_q_q;
      assign inside_all[e]           = inside_q;
    end
  endgenerate

  // Keep TAIL, SLOPE and END of every lag until its result
  reg [TAIL_W-1:0] tail_q[0:RING-1];
  reg [SLOPE_RAW_W-1:0] slope_q[0:RING-1];
  reg [RING-1:0] end_q;

  always @(posedge clk) begin
    if (in_take && in_last) begin
      tail_q[in_lag_q[RING_W-1:0]]  <= in_tail;
      slope_q[in_lag_q[RING_W-1:0]] <= in_slope;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q <= {RING{1'b0}};
    end else if (in_take && in_last) begin
      end_q[in_lag_q[RING_W-1:0]] <= in_end;
    end
  end

  // Sidelobe pass: step through the class lags of each channel
  reg side_active_q;
  reg side_channel_q;
  reg [U_W-1:0] side_u_q;
  reg [HOLD_W-1:0] side_hold_q;
  reg [HOLD_W-1:0] hold_fill_q;
  reg [HOLD_W-1:0] hold_drain_q;
  reg [HOLD_W:0] holds_used_q;
  reg [HOLDS-1:0] hold_i_ready_q;
  reg [HOLDS-1:0] hold_q_ready_q;

  wire side_last = side_active_q && side_channel_q && (side_u_q == high_u_q);
  wire [RING_W:0] side_lag_next = side_last ? side_lag_q + 1'b1 : side_lag_q;
  wire side_go = gain_ready && (!side_active_q || side_last) && x_full_q[side_lag_next[0]]
      && (holds_used_q < HOLDS_FULL);
  wire form_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_active_q  <= 1'b0;
      side_channel_q <= 1'b0;
      side_u_q       <= CENTRE_U;
      side_hold_q    <= {HOLD_W{1'b0}};
      hold_fill_q    <= {HOLD_W{1'b0}};
      side_lag_q     <= {(RING_W + 1) {1'b0}};
    end else if (flush) begin
      side_active_q  <= 1'b0;
      side_channel_q <= 1'b0;
      side_u_q       <= CENTRE_U;
      side_hold_q    <= {HOLD_W{1'b0}};
      hold_fill_q    <= {HOLD_W{1'b0}};
      side_lag_q     <= {(RING_W + 1) {1'b0}};
    end else begin
      side_lag_q <= side_lag_next;
      if (side_go) begin
        side_active_q  <= 1'b1;
        side_channel_q <= 1'b0;
        side_u_q       <= low_u_q;
        side_hold_q    <= hold_fill_q;
        hold_fill_q    <= (hold_fill_q == LAST_HOLD) ? {HOLD_W{1'b0}} : hold_fill_q + 1'b1;
      end else if (side_last) begin
        side_active_q <= 1'b0;
      end else if (side_active_q) begin
        if (side_u_q == high_u_q) begin
          side_channel_q <= 1'b1;
          side_u_q       <= low_u_q;
        end else begin
          side_u_q <= side_u_q + 1'b1;
        end
      end
    end
  end

  // Free an amplitude buffer with the last step of its lag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_full_q <= 2'b00;
    end else if (flush) begin
      x_full_q <= 2'b00;
    end else begin
      if (in_take && in_last) begin
        x_full_q[in_buffer] <= 1'b1;
      end
      if (side_last) begin
        x_full_q[side_lag_q[0]] <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_lag_q <= {(RING_W + 1) {1'b0}};
    end else if (flush) begin
      in_lag_q <= {(RING_W + 1) {1'b0}};
    end else if (in_take && in_last) begin
      in_lag_q <= in_lag_q + 1'b1;
    end
  end

  // Select the step's amplitudes, masked to the class lags inside
  wire [LAGS*AMP_W-1:0] side_x_i = side_lag_q[0] ? x_i_all[LAGS*AMP_W+:LAGS*AMP_W] :
      x_i_all[0+:LAGS*AMP_W];
  wire [LAGS*AMP_W-1:0] side_x_q = side_lag_q[0] ? x_q_all[LAGS*AMP_W+:LAGS*AMP_W] :
      x_q_all[0+:LAGS*AMP_W];
  wire [LAGS*AMP_W-1:0] side_x = side_channel_q ? side_x_q : side_x_i;
  wire [LAGS-1:0] side_inside = (side_lag_q[0] ? inside_all[LAGS+:LAGS] : inside_all[0+:LAGS])
      & range_q;
  wire [LAGS*AMP_W-1:0] side_x_masked;

  generate
    for (k = 0; k < LAGS; k = k + 1) begin : g_side_mask
      assign side_x_masked[k*AMP_W+:AMP_W] = side_inside[k] ? side_x[k*AMP_W+:AMP_W] : {AMP_W{1'b0}};
    end
  endgenerate

  // Shift C and the gain products so that lag k sees offset k - u
  wire    [           U_W-1:0] side_offset = CENTRE_U + CENTRE_U - side_u_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  CORRS*CORR_W-1:0] corr_window = corr_off_centre >> (side_offset * CORR_W);
  wire    [CORRS*SQUARE_W-1:0] gain_window = gain_line >> (side_offset * SQUARE_W);
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick the step's own class lag, one-hot, to avoid a shifter over the row
  reg     [         AMP_W-1:0] side_x_own;
  reg                          side_inside_own;
  integer                      side_index;

  always @(*) begin
    side_x_own      = {AMP_W{1'b0}};
    side_inside_own = 1'b0;
    for (side_index = 0; side_index < LAGS; side_index = side_index + 1) begin
      if (side_u_q == side_index[U_W-1:0]) begin
        side_x_own      = side_x_own | side_x[side_index*AMP_W+:AMP_W];
        side_inside_own = side_inside_own | side_inside[side_index];
      end
    end
  end

  wire side_out_valid;
  wire [TAG_W-1:0] side_out_tag;
  wire [AMP_W-1:0] side_out_h;

  mrm_chk_alias_side #(
      .TAG_W(TAG_W)
  ) side (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .recip      (recip_q),
      .shift      (shift_q),
      .round      (round_q),
      .gain_round (gain_round_q),
      .in_valid   (side_active_q),
      .in_tag     ({side_hold_q, side_channel_q, side_u_q, side_last}),
      .in_x       (side_x_masked),
      .in_x_own   (side_x_own),
      .in_inside  (side_inside_own),
      .in_c_window(corr_window[LAGS*CORR_W-1:0]),
      .in_p_window(gain_window[LAGS*SQUARE_W-1:0]),
      .in_p_mask  (side_inside),
      .out_valid  (side_out_valid),
      .out_tag    (side_out_tag),
      .out_h      (side_out_h)
  );

  // Hold the sidelobe-free amplitudes of three lags
  wire [HOLDS*LAGS*AMP_W-1:0] h_i_all;
  wire [HOLDS*LAGS*AMP_W-1:0] h_q_all;
  wire [HOLD_W-1:0] done_hold = side_out_tag[TAG_W-1-:HOLD_W];
  wire done_channel = side_out_tag[U_W+1];
  wire [U_W-1:0] done_u = side_out_tag[1+:U_W];
  wire done_last = side_out_tag[0];

  generate
    for (e = 0; e < HOLDS * LAGS; e = e + 1) begin : g_hold
      localparam integer HOLD_INDEX = e / LAGS;
      localparam integer LAG_INDEX = e % LAGS;
      localparam [HOLD_W-1:0] HOLD = HOLD_INDEX[HOLD_W-1:0];
      localparam [U_W-1:0] LAG = LAG_INDEX[U_W-1:0];

      reg [AMP_W-1:0] h_i_q;
      reg [AMP_W-1:0] h_q_q;
      wire write = side_out_valid && done_hold == HOLD && done_u == LAG;

      always @(posedge clk) begin
        if (write && !done_channel) begin
          h_i_q <= side_out_h;
        end
        if (write && done_channel) begin
          h_q_q <= side_out_h;
        end
      end

      assign h_i_all[e*AMP_W+:AMP_W] = h_i_q;
      assign h_q_all[e*AMP_W+:AMP_W] = h_q_q;
    end
  endgenerate

  // The form pass may start on a lag once its I amplitudes are in, and its
  // Q steps wait for the Q amplitudes, which saves half a pass per lag.
  wire done_i_last = !done_channel && (done_u == high_u_q);
  integer hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_i_ready_q <= {HOLDS{1'b0}};
      hold_q_ready_q <= {HOLDS{1'b0}};
      holds_used_q   <= {(HOLD_W + 1) {1'b0}};
    end else if (flush) begin
      hold_i_ready_q <= {HOLDS{1'b0}};
      hold_q_ready_q <= {HOLDS{1'b0}};
      holds_used_q   <= {(HOLD_W + 1) {1'b0}};
    end else begin
      for (hold = 0; hold < HOLDS; hold = hold + 1) begin
        if (side_out_valid && done_i_last && done_hold == hold[HOLD_W-1:0]) begin
          hold_i_ready_q[hold] <= 1'b1;
        end else if (form_last && hold_drain_q == hold[HOLD_W-1:0]) begin
          hold_i_ready_q[hold] <= 1'b0;
        end
        if (side_out_valid && done_last && done_hold == hold[HOLD_W-1:0]) begin
          hold_q_ready_q[hold] <= 1'b1;
        end else if (form_last && hold_drain_q == hold[HOLD_W-1:0]) begin
          hold_q_ready_q[hold] <= 1'b0;
        end
      end
      holds_used_q <= holds_used_q + {{HOLD_W{1'b0}}, side_go} - {{HOLD_W{1'b0}}, form_last};
    end
  end

  // Form pass: step through the rows of each channel
  reg form_active_q;
  reg form_channel_q;
  reg [U_W-1:0] form_u_q;

  wire form_step = form_active_q && (!form_channel_q || hold_q_ready_q[hold_drain_q]);

  assign form_last = form_step && form_channel_q && (form_u_q == high_u_q);
  wire [HOLD_W-1:0] drain_next = form_last ?
      ((hold_drain_q == LAST_HOLD) ? {HOLD_W{1'b0}} : hold_drain_q + 1'b1) : hold_drain_q;
  wire form_go = (!form_active_q || form_last) && hold_i_ready_q[drain_next];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_active_q  <= 1'b0;
      form_channel_q <= 1'b0;
      form_u_q       <= CENTRE_U;
      hold_drain_q   <= {HOLD_W{1'b0}};
      form_lag_q     <= {(RING_W + 1) {1'b0}};
    end else if (flush) begin
      form_active_q  <= 1'b0;
      form_channel_q <= 1'b0;
      form_u_q       <= CENTRE_U;
      hold_drain_q   <= {HOLD_W{1'b0}};
      form_lag_q     <= {(RING_W + 1) {1'b0}};
    end else begin
      hold_drain_q <= drain_next;
      if (form_last) begin
        form_lag_q <= form_lag_q + 1'b1;
      end
      if (form_go) begin
        form_active_q  <= 1'b1;
        form_channel_q <= 1'b0;
        form_u_q       <= low_u_q;
      end else if (form_last) begin
        form_active_q <= 1'b0;
      end else if (form_step) begin
        if (form_u_q == high_u_q) begin
          form_channel_q <= 1'b1;
          form_u_q       <= low_u_q;
        end else begin
          form_u_q <= form_u_q + 1'b1;
        end
      end
    end
  end

  // Build the rows: R between the offsets of lags u and k, C(k - 8) at the
  // centre. Pair slots run -8 to -1, then 1 to 8.
  wire [LAGS*LAGS*CORR_W-1:0] rows;

  generate
    for (u = 0; u < LAGS; u = u + 1) begin : g_row
      for (k = 0; k < LAGS; k = k + 1) begin : g_entry
        localparam integer SLOT_U = (u < CENTRE) ? u : u - 1;
        localparam integer SLOT_K = (k < CENTRE) ? k : k - 1;
        localparam integer LOW = (SLOT_U < SLOT_K) ? SLOT_U : SLOT_K;
        localparam integer HIGH = (SLOT_U < SLOT_K) ? SLOT_K : SLOT_U;
        localparam integer ADDRESS = LOW * SLOTS - (LOW * (LOW - 1)) / 2 + HIGH - LOW;

        if (k == CENTRE) begin : g_zero
          assign rows[(u*LAGS+k)*CORR_W+:CORR_W] = {CORR_W{1'b0}};
        end else if (u == CENTRE) begin : g_corr
          assign rows[(u*LAGS+k)*CORR_W+:CORR_W] = corr_sums[(k+CENTRE)*CORR_W+:CORR_W];
        end else begin : g_pair
          assign rows[(u*LAGS+k)*CORR_W+:CORR_W] = pair_sums[ADDRESS*CORR_W+:CORR_W];
        end
      end
    end
  endgenerate

  // Select the step's amplitudes, without the centre and the lags past D
  reg [LAGS*AMP_W-1:0] form_h_i;
  reg [LAGS*AMP_W-1:0] form_h_q;

  always @(*) begin
    case (hold_drain_q)
      2'd1: begin
        form_h_i = h_i_all[LAGS*AMP_W+:LAGS*AMP_W];
        form_h_q = h_q_all[LAGS*AMP_W+:LAGS*AMP_W];
      end
      2'd2: begin
        form_h_i = h_i_all[2*LAGS*AMP_W+:LAGS*AMP_W];
        form_h_q = h_q_all[2*LAGS*AMP_W+:LAGS*AMP_W];
      end
      default: begin
        form_h_i = h_i_all[0+:LAGS*AMP_W];
        form_h_q = h_q_all[0+:LAGS*AMP_W];
      end
    endcase
  end

  wire [LAGS*AMP_W-1:0] form_h = form_channel_q ? form_h_q : form_h_i;
  wire [LAGS*AMP_W-1:0] form_h_masked;

  generate
    for (k = 0; k < LAGS; k = k + 1) begin : g_form_mask
      if (k == CENTRE) begin : g_centre
        assign form_h_masked[k*AMP_W+:AMP_W] = {AMP_W{1'b0}};
      end else begin : g_other
        assign form_h_masked[k*AMP_W+:AMP_W] = range_q[k] ? form_h[k*AMP_W+:AMP_W] : {AMP_W{1'b0}};
      end
    end
  endgenerate

  // Pick the step's row and own amplitude, one-hot
  integer form_index;
  reg [LAGS*CORR_W-1:0] form_row;
  reg [AMP_W-1:0] form_h_own;

  always @(*) begin
    form_row   = {(LAGS * CORR_W) {1'b0}};
    form_h_own = {AMP_W{1'b0}};
    for (form_index = 0; form_index < LAGS; form_index = form_index + 1) begin
      if (form_u_q == form_index[U_W-1:0]) begin
        form_row   = form_row | rows[form_index*LAGS*CORR_W+:LAGS*CORR_W];
        form_h_own = form_h_own | form_h[form_index*AMP_W+:AMP_W];
      end
    end
  end

  wire form_out_valid;
  wire [ALIAS_W-1:0] form_out_alias;
  wire [CENTRE_W-1:0] form_out_centre;

  mrm_chk_alias_form form (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .recip(recip_q),
      .shift(shift_q),
      .round(round_q),
      .count(count_q),
      .in_valid(form_step),
      .in_first(!form_channel_q && form_u_q == low_u_q),
      .in_last(form_last),
      .in_centre(form_u_q == CENTRE_U),
      .in_row(form_row),
      .in_h(form_h_masked),
      .in_h_own(form_h_own),
      .in_tail(tail_q[form_lag_q[RING_W-1:0]]),
      .in_centre_pair({form_h_q[CENTRE*AMP_W+:AMP_W], form_h_i[CENTRE*AMP_W+:AMP_W]}),
      .out_valid(form_out_valid),
      .out_alias(form_out_alias),
      .out_centre(form_out_centre)
  );

  // Scale the results by 2^(2 FP_SHIFT) and flag any that outgrow their field
  wire [4:0] scale = {scale_q, 1'b0};
  wire [WIDE_ALIAS_W-1:0] alias_wide = {{SCALE_MAX{form_out_alias[ALIAS_W-1]}}, form_out_alias} << scale;
  wire [WIDE_SLOPE_W-1:0] slope_wide = {{SCALE_MAX{1'b0}}, slope_q[out_lag_q[RING_W-1:0]]} << scale;
  wire [WIDE_CENTRE_W-1:0] centre_wide = {{SCALE_MAX{1'b0}}, form_out_centre} << scale;
  wire alias_fits = (&alias_wide[WIDE_ALIAS_W-1:OUT_ALIAS_W-1])
      || !(|alias_wide[WIDE_ALIAS_W-1:OUT_ALIAS_W-1]);
  wire slope_fits = !(|slope_wide[WIDE_SLOPE_W-1:SLOPE_W]);
  wire centre_fits = !(|centre_wide[WIDE_CENTRE_W-1:OUT_CENTRE_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      out_lag_q <= {(RING_W + 1) {1'b0}};
    end else if (flush) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      out_lag_q <= {(RING_W + 1) {1'b0}};
    end else begin
      out_valid <= form_out_valid;
      out_last  <= form_out_valid && end_q[out_lag_q[RING_W-1:0]];
      if (form_out_valid) begin
        out_lag_q <= out_lag_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (form_out_valid) begin
      out_alias  <= alias_wide[OUT_ALIAS_W-1:0];
      out_slope  <= slope_wide[SLOPE_W-1:0];
      out_centre <= centre_wide[OUT_CENTRE_W-1:0];
      out_wide   <= !(alias_fits && slope_fits && centre_fits);
    end
  end

endmodule
