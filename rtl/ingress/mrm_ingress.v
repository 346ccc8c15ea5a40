// Sample ingress

module mrm_ingress #(
    parameter integer TS_SLICE_W = 16,
    parameter integer STREAM     = 0
) (
    clk,
    rst_n,
    adc_valid,
    adc_frame_start,
    adc_i0,
    adc_q0,
    adc_i1,
    adc_q1,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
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

  localparam integer SAT_W = 16;
  localparam integer SAT_INC_W = 2;

  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire adc_frame_start;
  input wire [MRM_ADC_W-1:0] adc_i0;
  input wire [MRM_ADC_W-1:0] adc_q0;
  input wire [MRM_ADC_W-1:0] adc_i1;
  input wire [MRM_ADC_W-1:0] adc_q1;
  input wire s_axis_tvalid;
  input wire [MRM_AXI_DATA_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire s_axis_tlast;
  output wire s_axis_tready;
  input wire [MRM_DESC_W-1:0] seq_desc;
  input wire seq_arm;
  input wire seq_end;
  input wire sch_span_valid;
  input wire [MRM_IDX_W-1:0] sch_span_end;
  output wire ing_edge;
  output wire ing_bind;
  output wire [MRM_TS_W-1:0] ing_frame_ts;
  output wire ing_gap;
  output wire ing_span_done;
  output wire [SAT_W-1:0] ing_sat_count;
  output wire [SAT_INC_W-1:0] ing_sat_inc;
  output wire ing_valid;
  output wire ing_sof;
  output wire [MRM_IDX_W-1:0] ing_idx;
  output wire [MRM_ING_W-1:0] ing_i0;
  output wire [MRM_ING_W-1:0] ing_q0;
  output wire [MRM_ING_W-1:0] ing_i1;
  output wire [MRM_ING_W-1:0] ing_q1;

  generate
    if (STREAM == 0) begin : g_adc
      wire                 fe_valid;
      wire                 fe_edge;
      wire [ MRM_TS_W-1:0] fe_ts;
      wire [MRM_ADC_W-1:0] fe_i0;
      wire [MRM_ADC_W-1:0] fe_q0;
      wire [MRM_ADC_W-1:0] fe_i1;
      wire [MRM_ADC_W-1:0] fe_q1;

      mrm_ingress_adc #(
          .TS_SLICE_W(TS_SLICE_W)
      ) front_end (
          .clk            (clk),
          .rst_n          (rst_n),
          .adc_valid      (adc_valid),
          .adc_frame_start(adc_frame_start),
          .adc_i0         (adc_i0),
          .adc_q0         (adc_q0),
          .adc_i1         (adc_i1),
          .adc_q1         (adc_q1),
          .fe_valid       (fe_valid),
          .fe_edge        (fe_edge),
          .fe_ts          (fe_ts),
          .fe_i0          (fe_i0),
          .fe_q0          (fe_q0),
          .fe_i1          (fe_i1),
          .fe_q1          (fe_q1)
      );

      mrm_ingress_core back_end (
          .clk           (clk),
          .rst_n         (rst_n),
          .fe_valid      (fe_valid),
          .fe_edge       (fe_edge),
          .fe_ts         (fe_ts),
          .fe_i0         (fe_i0),
          .fe_q0         (fe_q0),
          .fe_i1         (fe_i1),
          .fe_q1         (fe_q1),
          .seq_desc      (seq_desc),
          .seq_arm       (seq_arm),
          .seq_end       (seq_end),
          .sch_span_valid(sch_span_valid),
          .sch_span_end  (sch_span_end),
          .ing_edge      (ing_edge),
          .ing_bind      (ing_bind),
          .ing_frame_ts  (ing_frame_ts),
          .ing_gap       (ing_gap),
          .ing_span_done (ing_span_done),
          .ing_sat_count (ing_sat_count),
          .ing_sat_inc   (ing_sat_inc),
          .ing_valid     (ing_valid),
          .ing_sof       (ing_sof),
          .ing_idx       (ing_idx),
          .ing_i0        (ing_i0),
          .ing_q0        (ing_q0),
          .ing_i1        (ing_i1),
          .ing_q1        (ing_q1)
      );

      assign s_axis_tready = 1'b0;
    end else begin : g_stream
      wire                 pair_valid;
      wire                 pair_sof;
      wire [MRM_IDX_W-1:0] pair_idx;
      wire [MRM_ADC_W-1:0] pair_i0;
      wire [MRM_ADC_W-1:0] pair_q0;
      wire [MRM_ADC_W-1:0] pair_i1;
      wire [MRM_ADC_W-1:0] pair_q1;

      mrm_ingress_stream front_end (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_axis_tvalid (s_axis_tvalid),
          .s_axis_tready (s_axis_tready),
          .s_axis_tdata  (s_axis_tdata),
          .s_axis_tuser  (s_axis_tuser),
          .s_axis_tlast  (s_axis_tlast),
          .seq_desc      (seq_desc),
          .seq_arm       (seq_arm),
          .seq_end       (seq_end),
          .sch_span_valid(sch_span_valid),
          .sch_span_end  (sch_span_end),
          .ing_bind      (ing_bind),
          .ing_frame_ts  (ing_frame_ts),
          .ing_gap       (ing_gap),
          .ing_span_done (ing_span_done),
          .ing_sat_count (ing_sat_count),
          .ing_sat_inc   (ing_sat_inc),
          .pair_valid    (pair_valid),
          .pair_sof      (pair_sof),
          .pair_idx      (pair_idx),
          .pair_i0       (pair_i0),
          .pair_q0       (pair_q0),
          .pair_i1       (pair_i1),
          .pair_q1       (pair_q1)
      );

      mrm_ingress_dc dc (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (seq_end),
          .dc_en    (seq_desc[MRM_D_DC_EN_LSB]),
          .dc_log2  (seq_desc[MRM_D_DC_LOG2_LSB+:MRM_D_DC_LOG2_W]),
          .in_valid (pair_valid),
          .in_sof   (pair_sof),
          .in_idx   (pair_idx),
          .in_i0    (pair_i0),
          .in_q0    (pair_q0),
          .in_i1    (pair_i1),
          .in_q1    (pair_q1),
          .out_valid(ing_valid),
          .out_sof  (ing_sof),
          .out_idx  (ing_idx),
          .out_i0   (ing_i0),
          .out_q0   (ing_q0),
          .out_i1   (ing_i1),
          .out_q1   (ing_q1)
      );

      // No frame-start strobe in this build
      assign ing_edge = 1'b0;
    end
  endgenerate

endmodule
