// Inline ADC front end

module mrm_ingress_adc #(
    parameter integer TS_SLICE_W = 16
) (
    clk,
    rst_n,
    adc_valid,
    adc_frame_start,
    adc_i0,
    adc_q0,
    adc_i1,
    adc_q1,
    fe_valid,
    fe_edge,
    fe_ts,
    fe_i0,
    fe_q0,
    fe_i1,
    fe_q1
);

  `include "mrm_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire adc_frame_start;
  input wire [MRM_ADC_W-1:0] adc_i0;
  input wire [MRM_ADC_W-1:0] adc_q0;
  input wire [MRM_ADC_W-1:0] adc_i1;
  input wire [MRM_ADC_W-1:0] adc_q1;
  output wire fe_valid;
  output wire fe_edge;
  output wire [MRM_TS_W-1:0] fe_ts;
  output wire [MRM_ADC_W-1:0] fe_i0;
  output wire [MRM_ADC_W-1:0] fe_q0;
  output wire [MRM_ADC_W-1:0] fe_i1;
  output wire [MRM_ADC_W-1:0] fe_q1;

  localparam integer LATENCY = MRM_TS_W / TS_SLICE_W - 2;
  localparam integer STAGES = LATENCY + 1;
  localparam integer SAMPLES_W = 4 * MRM_ADC_W;

  reg                     frame_start_prev_q;
  reg                     valid_q            [0:STAGES-1];
  reg                     edge_q             [0:STAGES-1];
  reg     [SAMPLES_W-1:0] samples_q          [0:STAGES-1];
  integer                 stage;
  integer                 sample_stage;

  // Detect the strobe edge, previous value 0 out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_prev_q <= 1'b0;
    end else begin
      frame_start_prev_q <= adc_frame_start;
    end
  end

  // Register the port and wait for the timestamp
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        valid_q[stage] <= 1'b0;
        edge_q[stage]  <= 1'b0;
      end
    end else begin
      valid_q[0] <= adc_valid;
      edge_q[0]  <= adc_frame_start && !frame_start_prev_q;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        valid_q[stage] <= valid_q[stage-1];
        edge_q[stage]  <= edge_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    samples_q[0] <= {adc_q1, adc_i1, adc_q0, adc_i0};
    for (sample_stage = 1; sample_stage < STAGES; sample_stage = sample_stage + 1) begin
      samples_q[sample_stage] <= samples_q[sample_stage-1];
    end
  end

  mrm_ingress_ts #(
      .SLICE_W(TS_SLICE_W)
  ) timestamp (
      .clk  (clk),
      .rst_n(rst_n),
      .ts   (fe_ts)
  );

  assign fe_valid = valid_q[STAGES-1];
  assign fe_edge  = edge_q[STAGES-1];
  assign fe_i0    = samples_q[STAGES-1][0*MRM_ADC_W+:MRM_ADC_W];
  assign fe_q0    = samples_q[STAGES-1][1*MRM_ADC_W+:MRM_ADC_W];
  assign fe_i1    = samples_q[STAGES-1][2*MRM_ADC_W+:MRM_ADC_W];
  assign fe_q1    = samples_q[STAGES-1][3*MRM_ADC_W+:MRM_ADC_W];

endmodule
