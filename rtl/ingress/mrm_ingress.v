// Sample ingress

module mrm_ingress #(
    parameter integer TS_SLICE_W = 16
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          adc_valid,
    input  wire          adc_frame_start,
    input  wire [   7:0] adc_i0,
    input  wire [   7:0] adc_q0,
    input  wire [   7:0] adc_i1,
    input  wire [   7:0] adc_q1,
    input  wire [1023:0] seq_desc,
    input  wire          seq_arm,
    input  wire          seq_end,
    input  wire          sch_span_valid,
    input  wire [  19:0] sch_span_end,
    output wire          ing_edge,
    output wire          ing_bind,
    output wire [  47:0] ing_frame_ts,
    output wire          ing_gap,
    output wire          ing_span_done,
    output wire [  15:0] ing_sat_count,
    output wire [   1:0] ing_sat_inc,
    output wire          ing_valid,
    output wire          ing_sof,
    output wire [  19:0] ing_idx,
    output wire [   8:0] ing_i0,
    output wire [   8:0] ing_q0,
    output wire [   8:0] ing_i1,
    output wire [   8:0] ing_q1
);

  wire        fe_valid;
  wire        fe_edge;
  wire [47:0] fe_ts;
  wire [ 7:0] fe_i0;
  wire [ 7:0] fe_q0;
  wire [ 7:0] fe_i1;
  wire [ 7:0] fe_q1;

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

endmodule
