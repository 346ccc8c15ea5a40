// Ingress back end

module mrm_ingress_core (
    clk,
    rst_n,
    fe_valid,
    fe_edge,
    fe_ts,
    fe_i0,
    fe_q0,
    fe_i1,
    fe_q1,
    seq_desc,
    seq_arm,
    seq_end,
    sch_span_valid,
    sch_span_end,
    ing_edge,
    ing_bind,
    ing_frame_ts,
    ing_gap,
    ing_span_done,
    ing_sat_count,
    ing_sat_inc,
    ing_valid,
    ing_sof,
    ing_idx,
    ing_i0,
    ing_q0,
    ing_i1,
    ing_q1
);

  `include "mrm_defs.vh"

  localparam integer HALF_W = MRM_TS_W / 2;
  localparam integer SAT_W = 16;
  localparam integer DONE_DELAY = 3;
  localparam [MRM_IDX_W-1:0] PAIR_STEP = 2;
  localparam [MRM_ADC_W-1:0] ADC_MIN = {1'b1, {(MRM_ADC_W - 1) {1'b0}}};
  localparam [MRM_ADC_W-1:0] ADC_MAX = {1'b0, {(MRM_ADC_W - 1) {1'b1}}};
  localparam integer SAT_INC_W = 2;

  input wire clk;
  input wire rst_n;
  input wire fe_valid;
  input wire fe_edge;
  input wire [MRM_TS_W-1:0] fe_ts;
  input wire [MRM_ADC_W-1:0] fe_i0;
  input wire [MRM_ADC_W-1:0] fe_q0;
  input wire [MRM_ADC_W-1:0] fe_i1;
  input wire [MRM_ADC_W-1:0] fe_q1;
  // Only the DC and EARLIEST fields of the descriptor are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_DESC_W-1:0] seq_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_arm;
  input wire seq_end;
  input wire sch_span_valid;
  input wire [MRM_IDX_W-1:0] sch_span_end;
  output reg ing_edge;
  output reg ing_bind;
  output reg [MRM_TS_W-1:0] ing_frame_ts;
  output reg ing_gap;
  output reg ing_span_done;
  output reg [SAT_W-1:0] ing_sat_count;
  output reg [SAT_INC_W-1:0] ing_sat_inc;
  output wire ing_valid;
  output wire ing_sof;
  output wire [MRM_IDX_W-1:0] ing_idx;
  output wire [MRM_ING_W-1:0] ing_i0;
  output wire [MRM_ING_W-1:0] ing_q0;
  output wire [MRM_ING_W-1:0] ing_i1;
  output wire [MRM_ING_W-1:0] ing_q1;

  // Descriptor fields
  wire                       dc_en;
  wire                       early_en;
  wire [MRM_D_DC_LOG2_W-1:0] dc_log2;
  wire [       MRM_TS_W-1:0] earliest;

  assign dc_en    = seq_desc[MRM_D_DC_EN_LSB];
  assign early_en = seq_desc[MRM_D_EARLY_EN_LSB];
  assign dc_log2  = seq_desc[MRM_D_DC_LOG2_LSB+:MRM_D_DC_LOG2_W];
  assign earliest = seq_desc[MRM_D_EARLIEST_LSB+:MRM_TS_W];

  // Edge stage
  reg                   valid_s1;
  reg                   edge_s1;
  reg  [  MRM_TS_W-1:0] ts_s1;
  reg                   borrow_s1;
  reg  [ MRM_ADC_W-1:0] i0_s1;
  reg  [ MRM_ADC_W-1:0] q0_s1;
  reg  [ MRM_ADC_W-1:0] i1_s1;
  reg  [ MRM_ADC_W-1:0] q1_s1;
  wire [      HALF_W:0] diff_low;
  wire [    HALF_W-1:0] diff_high;
  wire                  earlier_s1;
  wire                  bind_s1;

  // Job slot stage
  reg                   bound_q;
  reg                   stopped_q;
  reg                   slot_s2;
  reg                   sof_s2;
  reg                   valid_s2;
  reg  [ MRM_IDX_W-1:0] idx_s2;
  reg  [ MRM_ADC_W-1:0] i0_s2;
  reg  [ MRM_ADC_W-1:0] q0_s2;
  reg  [ MRM_ADC_W-1:0] i1_s2;
  reg  [ MRM_ADC_W-1:0] q1_s2;
  wire [ MRM_IDX_W-1:0] idx_odd_s2;
  wire                  first_in_span;
  wire                  second_in_span;
  reg                   done_q;
  reg  [DONE_DELAY-1:0] done_delay_q;
  wire                  halted;
  wire                  span_hole;
  wire                  send_s2;
  wire                  last_pair;
  wire                  sat0;
  wire                  sat1;
  wire [ SAT_INC_W-1:0] sat_pair;
  wire [       SAT_W:0] sat_sum;

  // Send stage
  reg                   valid_s3;
  reg                   sof_s3;
  reg  [ MRM_IDX_W-1:0] idx_s3;
  reg  [ MRM_ADC_W-1:0] i0_s3;
  reg  [ MRM_ADC_W-1:0] q0_s3;
  reg  [ MRM_ADC_W-1:0] i1_s3;
  reg  [ MRM_ADC_W-1:0] q1_s3;

  // Split the EARLIEST compare over two stages
  assign diff_low = {1'b0, fe_ts[HALF_W-1:0]} - {1'b0, earliest[HALF_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      edge_s1   <= 1'b0;
      borrow_s1 <= 1'b0;
      ts_s1     <= {MRM_TS_W{1'b0}};
    end else begin
      valid_s1  <= fe_valid;
      edge_s1   <= fe_edge;
      borrow_s1 <= diff_low[HALF_W];
      ts_s1     <= fe_ts;
    end
  end

  always @(posedge clk) begin
    i0_s1 <= fe_i0;
    q0_s1 <= fe_q0;
    i1_s1 <= fe_i1;
    q1_s1 <= fe_q1;
  end

  assign diff_high  = ts_s1[MRM_TS_W-1:HALF_W] - earliest[MRM_TS_W-1:HALF_W] - borrow_s1;
  assign earlier_s1 = diff_high[HALF_W-1];

  // Bind the armed job to its edge
  assign bind_s1    = edge_s1 && seq_arm && !bound_q && !seq_end && !(early_en && earlier_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_edge     <= 1'b0;
      ing_bind     <= 1'b0;
      ing_frame_ts <= {MRM_TS_W{1'b0}};
      bound_q      <= 1'b0;
    end else begin
      ing_edge <= edge_s1;
      ing_bind <= bind_s1;
      if (bind_s1) begin
        ing_frame_ts <= ts_s1;
      end
      if (seq_end) begin
        bound_q <= 1'b0;
      end else if (bind_s1) begin
        bound_q <= 1'b1;
      end
    end
  end

  // Count frame-relative indices
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_s2  <= 1'b0;
      sof_s2   <= 1'b0;
      valid_s2 <= 1'b0;
      idx_s2   <= {MRM_IDX_W{1'b0}};
    end else begin
      slot_s2  <= bind_s1 || (bound_q && !seq_end);
      sof_s2   <= bind_s1;
      valid_s2 <= valid_s1;
      if (bind_s1) begin
        idx_s2 <= {MRM_IDX_W{1'b0}};
      end else if (slot_s2) begin
        idx_s2 <= idx_s2 + PAIR_STEP;
      end
    end
  end

  always @(posedge clk) begin
    i0_s2 <= i0_s1;
    q0_s2 <= q0_s1;
    i1_s2 <= i1_s1;
    q1_s2 <= q1_s1;
  end

  // Check the span, open until its end is known
  assign idx_odd_s2 = {idx_s2[MRM_IDX_W-1:1], 1'b1};
  assign first_in_span = !sch_span_valid || (idx_s2 <= sch_span_end);
  assign second_in_span = !sch_span_valid || (idx_odd_s2 <= sch_span_end);
  assign halted = stopped_q && !sof_s2;
  assign span_hole = slot_s2 && !halted && first_in_span && !valid_s2;
  assign send_s2 = slot_s2 && !halted && first_in_span && valid_s2 && !seq_end;
  assign last_pair = sch_span_valid && (idx_odd_s2 >= sch_span_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
      done_q    <= 1'b0;
      ing_gap   <= 1'b0;
    end else begin
      ing_gap <= span_hole && !seq_end;
      if (sof_s2 || seq_end) begin
        stopped_q <= 1'b0;
        done_q    <= 1'b0;
      end
      if (slot_s2 && !halted && !seq_end) begin
        if (span_hole) begin
          stopped_q <= 1'b1;
        end else if (last_pair) begin
          stopped_q <= 1'b1;
          done_q    <= 1'b1;
        end
      end
    end
  end

  // Hold span done until the last pair leaves the DC stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_delay_q  <= {DONE_DELAY{1'b0}};
      ing_span_done <= 1'b0;
    end else if (sof_s2 || seq_end) begin
      done_delay_q  <= {DONE_DELAY{1'b0}};
      ing_span_done <= 1'b0;
    end else begin
      done_delay_q  <= {done_delay_q[DONE_DELAY-2:0], done_q};
      ing_span_done <= done_delay_q[DONE_DELAY-1];
    end
  end

  // Count saturated samples of the span
  assign sat0 = send_s2 &&
      (i0_s2 == ADC_MIN || i0_s2 == ADC_MAX || q0_s2 == ADC_MIN || q0_s2 == ADC_MAX);
  assign sat1 = send_s2 && second_in_span &&
      (i1_s2 == ADC_MIN || i1_s2 == ADC_MAX || q1_s2 == ADC_MIN || q1_s2 == ADC_MAX);
  assign sat_pair = {1'b0, sat0} + {1'b0, sat1};
  assign sat_sum = {1'b0, ing_sat_count} + {{(SAT_W - 1) {1'b0}}, sat_pair};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sat_inc   <= {SAT_INC_W{1'b0}};
      ing_sat_count <= {SAT_W{1'b0}};
    end else begin
      ing_sat_inc <= sat_pair;
      if (bind_s1) begin
        ing_sat_count <= {SAT_W{1'b0}};
      end else if (sat_sum[SAT_W]) begin
        ing_sat_count <= {SAT_W{1'b1}};
      end else begin
        ing_sat_count <= sat_sum[SAT_W-1:0];
      end
    end
  end

  // Register the pair to send
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      sof_s3   <= 1'b0;
    end else begin
      valid_s3 <= send_s2;
      sof_s3   <= send_s2 && sof_s2;
    end
  end

  always @(posedge clk) begin
    idx_s3 <= idx_s2;
    i0_s3  <= i0_s2;
    q0_s3  <= q0_s2;
    i1_s3  <= i1_s2;
    q1_s3  <= q1_s2;
  end

  mrm_ingress_dc dc (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (seq_end),
      .dc_en    (dc_en),
      .dc_log2  (dc_log2),
      .in_valid (valid_s3),
      .in_sof   (sof_s3),
      .in_idx   (idx_s3),
      .in_i0    (i0_s3),
      .in_q0    (q0_s3),
      .in_i1    (i1_s3),
      .in_q1    (q1_s3),
      .out_valid(ing_valid),
      .out_sof  (ing_sof),
      .out_idx  (ing_idx),
      .out_i0   (ing_i0),
      .out_q0   (ing_q0),
      .out_i1   (ing_i1),
      .out_q1   (ing_q1)
  );

endmodule
