// Template fit

module mrm_fp_fit (
    clk,
    rst_n,
    clear,
    start,
    anchor_lag,
    window_words,
    thr,
    tap_used,
    rd_en,
    rd_addr,
    rd_data,
    lookup_en,
    lookup_addr,
    lookup_num,
    lookup_den,
    q0_num,
    q0_den,
    done,
    q10
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WORD_W = 8;

  localparam integer PAR = MRM_FP_PAR;
  localparam integer LAG_W = WORD_W + MRM_FP_PAR_LOG2;
  localparam integer TAPS = MRM_FIT_TAPS;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer HALF_W = MRM_FP_HALF_W;
  localparam integer U_W = ENERGY_W + 1;
  localparam integer READS = 3;
  localparam integer SPAN_LAGS = READS * PAR;
  localparam integer V_W = 16;
  localparam integer V_BITS_W = 4;
  localparam integer BITLEN_W = 6;
  localparam integer TABLE_W = MRM_FP_TABLE_W;
  localparam integer LOOKUP_ADDR_W = MRM_FP_TABLE_ADDR_W;
  localparam integer ACC_W = TABLE_W + 2;
  localparam integer NUM_W = MRM_FP_DA_W;
  localparam integer FRAC_W = MRM_FP_FRAC_W;
  localparam integer BASE_W = LAG_W + 1;
  localparam [BASE_W-1:0] HALF_TAPS = 4;
  localparam [BITLEN_W-1:0] V_LEN = 6'd15;
  localparam [V_BITS_W-1:0] SIGN_PLANE = 4'd15;
  localparam [1:0] LAST_READ = 2'd3;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_READ = 4'd1;
  localparam [3:0] ST_SELECT = 4'd2;
  localparam [3:0] ST_SUB_LOW = 4'd3;
  localparam [3:0] ST_SUB_HIGH = 4'd4;
  localparam [3:0] ST_ABS_LOW = 4'd5;
  localparam [3:0] ST_ABS_HIGH = 4'd6;
  localparam [3:0] ST_NORMALIZE = 4'd7;
  localparam [3:0] ST_SHIFT = 4'd8;
  localparam [3:0] ST_PRODUCT = 4'd9;
  localparam [3:0] ST_FINISH = 4'd10;
  localparam [3:0] ST_DIVIDE = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [LAG_W-1:0] anchor_lag;
  input wire [WORD_W:0] window_words;
  input wire [ENERGY_W-1:0] thr;
  input wire [TAPS-1:0] tap_used;
  output wire rd_en;
  output wire [WORD_W-1:0] rd_addr;
  input wire [PAR*ENERGY_W-1:0] rd_data;
  output wire lookup_en;
  output wire [LOOKUP_ADDR_W-1:0] lookup_addr;
  input wire [TABLE_W-1:0] lookup_num;
  input wire [TABLE_W-1:0] lookup_den;
  input wire [TABLE_W-1:0] q0_num;
  input wire [TABLE_W-1:0] q0_den;
  output wire done;
  output wire [MRM_Q10_W-1:0] q10;

  reg  [              3:0] state_q;
  reg  [              1:0] count_q;
  reg  [        LAG_W-1:0] anchor_q;
  reg  [       BASE_W-1:0] base_q;
  reg                      read_valid_s1;
  reg                      read_live_s1;
  reg  [              1:0] read_index_s1;
  reg  [ PAR*ENERGY_W-1:0] words_q         [    0:READS-1];
  reg  [     ENERGY_W-1:0] energy_q        [     0:TAPS-1];
  reg  [       HALF_W-1:0] low_q           [     0:TAPS-1];
  reg  [         TAPS-1:0] carry_q;
  reg  [          U_W-1:0] u_q             [     0:TAPS-1];
  reg  [     ENERGY_W-1:0] magnitude_q     [     0:TAPS-1];
  reg  [     BITLEN_W-1:0] bitlen_q;
  reg  [          V_W-1:0] v_q             [     0:TAPS-1];
  reg  [       V_BITS_W:0] step_q;
  reg                      lookup_valid_s1;
  reg                      lookup_plus_s1;
  reg  [        ACC_W-1:0] num_acc_q;
  reg  [        ACC_W-1:0] den_acc_q;
  // Bit 0 and the top word's sign bit are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [          V_W-1:0] num_low_q;
  reg  [          V_W-1:0] den_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [        NUM_W-1:0] num_q;
  reg  [        NUM_W-1:0] den_q;
  reg                      divide_start_q;
  reg                      done_q;
  reg  [    MRM_Q10_W-1:0] q10_q;
  wire [       BASE_W-1:0] word_signed;
  wire                     word_live;
  wire                     reading;
  wire [     ENERGY_W-1:0] span_lag        [0:SPAN_LAGS-1];
  wire [TAPS*ENERGY_W-1:0] magnitudes;
  wire [     ENERGY_W-1:0] used_bits;
  wire [         TAPS-1:0] step_bits;
  wire                     sign_plane;
  wire [        ACC_W-1:0] num_sum;
  wire [        ACC_W-1:0] den_sum;
  wire [       V_BITS_W:0] shift;
  wire                     divide_done;
  wire [       FRAC_W-1:0] frac;

  // Read three words from A - 4
  assign word_signed = {{2{base_q[BASE_W-1]}}, base_q[BASE_W-1:2]} +
      {{(BASE_W - 2) {1'b0}}, count_q};
  assign word_live = !word_signed[BASE_W-1] && (word_signed[BASE_W-2:0] < {1'b0, window_words});
  assign reading = (state_q == ST_READ) && (count_q != LAST_READ);
  assign rd_en = reading && word_live;
  assign rd_addr = word_signed[WORD_W-1:0];

  // Capture the words, zero outside the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_live_s1  <= 1'b0;
      read_index_s1 <= 2'd0;
    end else begin
      read_valid_s1 <= reading;
      read_live_s1  <= word_live;
      read_index_s1 <= count_q;
    end
  end

  always @(posedge clk) begin
    if (read_valid_s1) begin
      words_q[read_index_s1] <= read_live_s1 ? rd_data : {PAR * ENERGY_W{1'b0}};
    end
  end

  genvar lag_index;
  generate
    for (lag_index = 0; lag_index < SPAN_LAGS; lag_index = lag_index + 1) begin : g_span
      assign span_lag[lag_index] = words_q[lag_index/PAR][(lag_index%PAR)*ENERGY_W+:ENERGY_W];
    end
  endgenerate

  // Merge the used magnitudes
  function automatic [ENERGY_W-1:0] merge_used;
    input [TAPS-1:0] used;
    input [TAPS*ENERGY_W-1:0] values;
    integer i;
    begin
      merge_used = {ENERGY_W{1'b0}};
      for (i = 0; i < TAPS; i = i + 1) begin
        if (used[i]) begin
          merge_used = merge_used | values[i*ENERGY_W+:ENERGY_W];
        end
      end
    end
  endfunction

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_magnitude
      assign magnitudes[tap*ENERGY_W+:ENERGY_W] = magnitude_q[tap];
    end
  endgenerate

  assign used_bits = merge_used(tap_used, magnitudes);

  function automatic [BITLEN_W-1:0] bit_length;
    input [ENERGY_W-1:0] value;
    integer i;
    begin
      bit_length = {BITLEN_W{1'b0}};
      for (i = 0; i < ENERGY_W; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Scale the threshold-relative energies to 16 bits
  assign shift = (bitlen_q > V_LEN) ? bitlen_q[V_BITS_W:0] - V_LEN[V_BITS_W:0] :
      {(V_BITS_W + 1) {1'b0}};

  function automatic [V_W-1:0] scale;
    input [U_W-1:0] value;
    input [V_BITS_W:0] amount;
    // Upper bits repeat the sign
    /* verilator lint_off UNUSEDSIGNAL */
    reg [U_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = $signed(value) >>> amount;
      scale   = shifted[V_W-1:0];
    end
  endfunction

  // Address one bit plane
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_plane
      assign step_bits[tap] = v_q[tap][step_q[V_BITS_W-1:0]];
    end
  endgenerate

  assign sign_plane = (step_q[V_BITS_W-1:0] == SIGN_PLANE);
  assign lookup_en = (state_q == ST_PRODUCT) && !step_q[V_BITS_W];
  assign lookup_addr = step_bits[0] ? step_bits[TAPS-1:1] : ~step_bits[TAPS-1:1];

  // Accumulate from Q(0). The sign plane is subtracted because the inputs
  // are two's complement.
  assign num_sum = lookup_plus_s1 ?
      num_acc_q + {{(ACC_W - TABLE_W) {lookup_num[TABLE_W-1]}}, lookup_num} :
      num_acc_q - {{(ACC_W - TABLE_W) {lookup_num[TABLE_W-1]}}, lookup_num};
  assign den_sum = lookup_plus_s1 ?
      den_acc_q + {{(ACC_W - TABLE_W) {lookup_den[TABLE_W-1]}}, lookup_den} :
      den_acc_q - {{(ACC_W - TABLE_W) {lookup_den[TABLE_W-1]}}, lookup_den};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      count_q         <= 2'd0;
      lookup_valid_s1 <= 1'b0;
      lookup_plus_s1  <= 1'b0;
      divide_start_q  <= 1'b0;
      done_q          <= 1'b0;
      step_q          <= {(V_BITS_W + 1) {1'b0}};
    end else if (clear) begin
      state_q         <= ST_IDLE;
      lookup_valid_s1 <= 1'b0;
      divide_start_q  <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      divide_start_q  <= 1'b0;
      done_q          <= 1'b0;
      lookup_valid_s1 <= lookup_en;
      lookup_plus_s1  <= step_bits[0] ^ sign_plane;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            count_q <= 2'd0;
            state_q <= ST_READ;
          end
        end
        ST_READ: begin
          count_q <= count_q + 1'b1;
          if (count_q == LAST_READ) begin
            state_q <= ST_SELECT;
          end
        end
        ST_SELECT: begin
          state_q <= ST_SUB_LOW;
        end
        ST_SUB_LOW: begin
          state_q <= ST_SUB_HIGH;
        end
        ST_SUB_HIGH: begin
          state_q <= ST_ABS_LOW;
        end
        ST_ABS_LOW: begin
          state_q <= ST_ABS_HIGH;
        end
        ST_ABS_HIGH: begin
          state_q <= ST_NORMALIZE;
        end
        ST_NORMALIZE: begin
          state_q <= ST_SHIFT;
        end
        ST_SHIFT: begin
          step_q  <= {(V_BITS_W + 1) {1'b0}};
          state_q <= ST_PRODUCT;
        end
        ST_PRODUCT: begin
          if (!step_q[V_BITS_W]) begin
            step_q <= step_q + 1'b1;
          end else if (!lookup_valid_s1) begin
            state_q <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          divide_start_q <= 1'b1;
          state_q        <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (divide_done) begin
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Subtract THR and take magnitudes
  integer k;
  always @(posedge clk) begin
    if (start && state_q == ST_IDLE) begin
      anchor_q <= anchor_lag;
      base_q   <= {1'b0, anchor_lag} - HALF_TAPS;
    end
    for (k = 0; k < TAPS; k = k + 1) begin
      case (state_q)
        ST_SELECT: begin
          energy_q[k] <= span_lag[{2'b00, base_q[1:0]}+k[3:0]];
        end
        ST_SUB_LOW: begin
          {carry_q[k], low_q[k]} <= {1'b0, energy_q[k][HALF_W-1:0]} - {1'b0, thr[HALF_W-1:0]};
        end
        ST_SUB_HIGH: begin
          u_q[k] <= {
            {1'b0, energy_q[k][ENERGY_W-1:HALF_W]} - {1'b0, thr[ENERGY_W-1:HALF_W]} -
                {{HALF_W{1'b0}}, carry_q[k]},
            low_q[k]
          };
        end
        ST_ABS_LOW: begin
          {carry_q[k], low_q[k]} <= u_q[k][U_W-1] ? {1'b0, ~u_q[k][HALF_W-1:0]} + 1'b1 :
              {1'b0, u_q[k][HALF_W-1:0]};
        end
        ST_ABS_HIGH: begin
          magnitude_q[k] <= {
            (u_q[k][U_W-1] ? ~u_q[k][ENERGY_W-1:HALF_W] : u_q[k][ENERGY_W-1:HALF_W]) +
                {{(HALF_W - 1) {1'b0}}, carry_q[k]},
            low_q[k]
          };
        end
        ST_SHIFT: begin
          v_q[k] <= scale(u_q[k], shift);
        end
        default: ;
      endcase
    end
    if (state_q == ST_NORMALIZE) begin
      bitlen_q <= bit_length(used_bits);
    end
    if (state_q == ST_SHIFT) begin
      num_acc_q <= {{(ACC_W - TABLE_W) {q0_num[TABLE_W-1]}}, q0_num};
      den_acc_q <= {{(ACC_W - TABLE_W) {q0_den[TABLE_W-1]}}, q0_den};
    end
    if (lookup_valid_s1) begin
      num_acc_q <= {num_sum[ACC_W-1], num_sum[ACC_W-1:1]};
      den_acc_q <= {den_sum[ACC_W-1], den_sum[ACC_W-1:1]};
      num_low_q <= {num_sum[0], num_low_q[V_W-1:1]};
      den_low_q <= {den_sum[0], den_low_q[V_W-1:1]};
    end
    if (state_q == ST_FINISH) begin
      num_q <= {num_acc_q[NUM_W-V_W:0], num_low_q[V_W-1:1]};
      den_q <= {den_acc_q[NUM_W-V_W:0], den_low_q[V_W-1:1]};
    end
  end

  mrm_fp_divider divider (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(divide_start_q),
      .num  (num_q),
      .den  (den_q),
      .done (divide_done),
      .frac (frac)
  );

  // Form FP_Q10 = 1024 A + f
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q10_q <= {MRM_Q10_W{1'b0}};
    end else if (divide_done) begin
      q10_q <= {{(MRM_Q10_W - LAG_W - MRM_Q10_BITS) {1'b0}}, anchor_q, {MRM_Q10_BITS{1'b0}}} +
          {{(MRM_Q10_W - FRAC_W) {frac[FRAC_W-1]}}, frac};
    end
  end

  assign done = done_q;
  assign q10  = q10_q;

endmodule
