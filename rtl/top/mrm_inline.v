// Marmande-UWB inline build

module mrm_inline #(
    parameter LANES = 128,
    parameter WMAX  = 1024
) (
    clk,
    rst_n,
    adc_valid,
    adc_frame_start,
    adc_i0,
    adc_q0,
    adc_i1,
    adc_q1,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    irq
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  localparam ROWS = WMAX / LANES;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_BITS = LANES * MRM_CIR_W;
  localparam LANE_W = $clog2(LANES);
  localparam integer TPL_IDX_W = 4;
  localparam integer TABLE_SET_W = 128;
  localparam integer COUNT16_W = 16;
  localparam integer SAT_INC_W = 2;

  input wire clk;
  input wire rst_n;

  // ADC
  input wire adc_valid;
  input wire adc_frame_start;
  input wire [MRM_ADC_W-1:0] adc_i0;
  input wire [MRM_ADC_W-1:0] adc_q0;
  input wire [MRM_ADC_W-1:0] adc_i1;
  input wire [MRM_ADC_W-1:0] adc_q1;

  // AXI4-Lite registers
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  // AXI4 write master
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [63:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  // Interrupt
  output wire irq;

  wire                            rst_sync_n;

  // Job signals and span
  wire [          MRM_DESC_W-1:0] seq_desc;
  wire                            seq_arm;
  wire                            seq_end;
  wire [           MRM_GEN_W-1:0] seq_fp_gen;
  wire                            sch_span_valid;
  wire [           MRM_IDX_W-1:0] sch_span_end;

  // Ingress
  wire                            ing_edge;
  wire                            ing_bind;
  wire [            MRM_TS_W-1:0] ing_frame_ts;
  wire                            ing_gap;
  wire                            ing_span_done;
  wire                            ing_stream_ready;
  wire [           COUNT16_W-1:0] ing_sat_count;
  wire [           SAT_INC_W-1:0] ing_sat_inc;
  wire                            ing_valid;
  wire                            ing_sof;
  wire [           MRM_IDX_W-1:0] ing_idx;
  wire [           MRM_ING_W-1:0] ing_i0;
  wire [           MRM_ING_W-1:0] ing_q0;
  wire [           MRM_ING_W-1:0] ing_i1;
  wire [           MRM_ING_W-1:0] ing_q1;

  // Filtered samples and correlator events
  wire                            mf_valid;
  wire                            mf_sof;
  wire [           MRM_IDX_W-1:0] mf_idx;
  wire [            MRM_MF_W-1:0] mf_i0;
  wire [            MRM_MF_W-1:0] mf_q0;
  wire [            MRM_MF_W-1:0] mf_i1;
  wire [            MRM_MF_W-1:0] mf_q1;
  wire                            sch_c_valid;
  wire                            sch_c_ready;
  wire [            MRM_EV_W-1:0] sch_c_event;

  // Correlator and first path
  wire                            cor_done;
  wire                            cor_overrun;
  wire                            cor_wb_valid;
  wire [               ROW_W-1:0] cor_wb_row;
  wire [            ROW_BITS-1:0] cor_wb_i;
  wire [            ROW_BITS-1:0] cor_wb_q;
  wire                            cor_rd_valid;
  wire                            cor_rd_tag;
  wire [               ROW_W-1:0] cor_rd_row;
  wire [            ROW_BITS-1:0] cor_rd_i;
  wire [            ROW_BITS-1:0] cor_rd_q;
  wire                            dma_rd_req;
  wire [               ROW_W-1:0] dma_rd_row;
  wire [              LANE_W-1:0] dma_rd_lane;
  wire                            cor_lane_valid;
  wire [           MRM_CIR_W-1:0] cor_lane_i;
  wire [           MRM_CIR_W-1:0] cor_lane_q;
  wire                            fp_rd_req;
  wire [               ROW_W-1:0] fp_rd_row;
  wire                            reg_fp_tpl_we;
  wire [           TPL_IDX_W-1:0] reg_fp_tpl_idx;
  wire [           MRM_TAP_W-1:0] reg_fp_tpl_wdata;
  wire                            reg_fp_commit;
  wire [         TABLE_SET_W-1:0] fp_tpl;
  wire [           MRM_GEN_W-1:0] fp_gen_active;
  wire [           MRM_GEN_W-1:0] fp_gen_committed;
  wire                            fp_pending;
  wire                            fp_building;
  wire                            fp_place_valid;
  wire                            fp_place_found;
  wire [           MRM_LAG_W-1:0] fp_place_lag;
  wire                            fp_done;
  wire                            fp_no_path;
  wire [           MRM_LAG_W-1:0] fp_lag;
  wire [           MRM_Q10_W-1:0] fp_q10;
  wire [           MRM_LAG_W-1:0] fp_peak_lag;
  wire [        MRM_ENERGY_W-1:0] fp_floor;
  wire [        MRM_ENERGY_W-1:0] fp_thr;
  wire                            fp_busy;
  wire [     MRM_FP_ENERGY_W-1:0] fp_thr_full;
  wire                            fp_span_valid;
  wire                            fp_span_ready;
  wire                            fp_span_first;
  wire                            fp_span_last;
  wire                            fp_span_end;
  wire                            fp_span_inside;
  wire [      MRM_SPAN_AMP_W-1:0] fp_span_x_i;
  wire [      MRM_SPAN_AMP_W-1:0] fp_span_x_q;
  wire [     MRM_SPAN_TAIL_W-1:0] fp_span_tail;
  wire [MRM_SPAN_SLOPE_RAW_W-1:0] fp_span_slope;

  mrm_core #(
      .VERIFY(0),
      .LANES (LANES),
      .WMAX  (WMAX)
  ) core (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_sync_n      (rst_sync_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .irq             (irq),
      .seq_desc        (seq_desc),
      .seq_arm         (seq_arm),
      .seq_end         (seq_end),
      .seq_fp_gen      (seq_fp_gen),
      .sch_span_valid  (sch_span_valid),
      .sch_span_end    (sch_span_end),
      .ing_edge        (ing_edge),
      .ing_bind        (ing_bind),
      .ing_frame_ts    (ing_frame_ts),
      .ing_gap         (ing_gap),
      .ing_span_done   (ing_span_done),
      .ing_sat_count   (ing_sat_count),
      .ing_sat_inc     (ing_sat_inc),
      .ing_valid       (ing_valid),
      .ing_sof         (ing_sof),
      .ing_idx         (ing_idx),
      .ing_i0          (ing_i0),
      .ing_q0          (ing_q0),
      .ing_i1          (ing_i1),
      .ing_q1          (ing_q1),
      .mf_valid        (mf_valid),
      .mf_sof          (mf_sof),
      .mf_idx          (mf_idx),
      .mf_i0           (mf_i0),
      .mf_q0           (mf_q0),
      .mf_i1           (mf_i1),
      .mf_q1           (mf_q1),
      .sch_c_valid     (sch_c_valid),
      .sch_c_ready     (sch_c_ready),
      .sch_c_event     (sch_c_event),
      .cor_overrun     (cor_overrun),
      .dma_rd_req      (dma_rd_req),
      .dma_rd_row      (dma_rd_row),
      .dma_rd_lane     (dma_rd_lane),
      .cor_lane_valid  (cor_lane_valid),
      .cor_lane_i      (cor_lane_i),
      .cor_lane_q      (cor_lane_q),
      .reg_fp_tpl_we   (reg_fp_tpl_we),
      .reg_fp_tpl_idx  (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata(reg_fp_tpl_wdata),
      .reg_fp_commit   (reg_fp_commit),
      .fp_tpl          (fp_tpl),
      .fp_gen_active   (fp_gen_active),
      .fp_gen_committed(fp_gen_committed),
      .fp_pending      (fp_pending),
      .fp_building     (fp_building),
      .fp_place_valid  (fp_place_valid),
      .fp_place_found  (fp_place_found),
      .fp_place_lag    (fp_place_lag),
      .fp_done         (fp_done),
      .fp_no_path      (fp_no_path),
      .fp_lag          (fp_lag),
      .fp_q10          (fp_q10),
      .fp_peak_lag     (fp_peak_lag),
      .fp_floor        (fp_floor),
      .fp_thr          (fp_thr),
      .fp_busy         (fp_busy),
      .fp_thr_full     (fp_thr_full),
      .fp_span_valid   (fp_span_valid),
      .fp_span_ready   (fp_span_ready),
      .fp_span_first   (fp_span_first),
      .fp_span_last    (fp_span_last),
      .fp_span_end     (fp_span_end),
      .fp_span_inside  (fp_span_inside),
      .fp_span_x_i     (fp_span_x_i),
      .fp_span_x_q     (fp_span_x_q),
      .fp_span_tail    (fp_span_tail),
      .fp_span_slope   (fp_span_slope)
  );

  mrm_ingress ingress (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .adc_valid      (adc_valid),
      .adc_frame_start(adc_frame_start),
      .adc_i0         (adc_i0),
      .adc_q0         (adc_q0),
      .adc_i1         (adc_i1),
      .adc_q1         (adc_q1),
      .s_axis_tvalid  (1'b0),
      .s_axis_tready  (ing_stream_ready),
      .s_axis_tdata   ({MRM_AXI_DATA_W{1'b0}}),
      .s_axis_tuser   (1'b0),
      .s_axis_tlast   (1'b0),
      .seq_desc       (seq_desc),
      .seq_arm        (seq_arm),
      .seq_end        (seq_end),
      .sch_span_valid (sch_span_valid),
      .sch_span_end   (sch_span_end),
      .ing_edge       (ing_edge),
      .ing_bind       (ing_bind),
      .ing_frame_ts   (ing_frame_ts),
      .ing_gap        (ing_gap),
      .ing_span_done  (ing_span_done),
      .ing_sat_count  (ing_sat_count),
      .ing_sat_inc    (ing_sat_inc),
      .ing_valid      (ing_valid),
      .ing_sof        (ing_sof),
      .ing_idx        (ing_idx),
      .ing_i0         (ing_i0),
      .ing_q0         (ing_q0),
      .ing_i1         (ing_i1),
      .ing_q1         (ing_q1)
  );

  mrm_corr #(
      .LANES(LANES),
      .WMAX (WMAX)
  ) corr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .seq_desc      (seq_desc),
      .seq_arm       (seq_arm),
      .seq_end       (seq_end),
      .mf_valid      (mf_valid),
      .mf_sof        (mf_sof),
      .mf_idx        (mf_idx),
      .mf_i0         (mf_i0),
      .mf_q0         (mf_q0),
      .mf_i1         (mf_i1),
      .mf_q1         (mf_q1),
      .sch_c_valid   (sch_c_valid),
      .sch_c_ready   (sch_c_ready),
      .sch_c_event   (sch_c_event),
      .cor_done      (cor_done),
      .cor_overrun   (cor_overrun),
      .cor_wb_valid  (cor_wb_valid),
      .cor_wb_row    (cor_wb_row),
      .cor_wb_i      (cor_wb_i),
      .cor_wb_q      (cor_wb_q),
      .fp_rd_req     (fp_rd_req),
      .fp_rd_row     (fp_rd_row),
      .dma_rd_req    (dma_rd_req),
      .dma_rd_row    (dma_rd_row),
      .dma_rd_lane   (dma_rd_lane),
      .cor_rd_valid  (cor_rd_valid),
      .cor_rd_tag    (cor_rd_tag),
      .cor_rd_row    (cor_rd_row),
      .cor_rd_i      (cor_rd_i),
      .cor_rd_q      (cor_rd_q),
      .cor_lane_valid(cor_lane_valid),
      .cor_lane_i    (cor_lane_i),
      .cor_lane_q    (cor_lane_q)
  );

  mrm_fp #(
      .WMAX (WMAX),
      .LANES(LANES)
  ) fp (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .seq_desc        (seq_desc),
      .seq_arm         (seq_arm),
      .seq_end         (seq_end),
      .seq_fp_gen      (seq_fp_gen),
      .ing_bind        (ing_bind),
      .reg_fp_tpl_we   (reg_fp_tpl_we),
      .reg_fp_tpl_idx  (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata(reg_fp_tpl_wdata),
      .reg_fp_commit   (reg_fp_commit),
      .fp_tpl          (fp_tpl),
      .fp_gen_active   (fp_gen_active),
      .fp_gen_committed(fp_gen_committed),
      .fp_pending      (fp_pending),
      .fp_building     (fp_building),
      .cor_wb_valid    (cor_wb_valid),
      .cor_wb_row      (cor_wb_row),
      .cor_wb_i        (cor_wb_i),
      .cor_wb_q        (cor_wb_q),
      .cor_done        (cor_done),
      .cor_rd_valid    (cor_rd_valid),
      .cor_rd_tag      (cor_rd_tag),
      .cor_rd_row      (cor_rd_row),
      .cor_rd_i        (cor_rd_i),
      .cor_rd_q        (cor_rd_q),
      .fp_rd_req       (fp_rd_req),
      .fp_rd_row       (fp_rd_row),
      .fp_place_valid  (fp_place_valid),
      .fp_place_found  (fp_place_found),
      .fp_place_lag    (fp_place_lag),
      .fp_done         (fp_done),
      .fp_no_path      (fp_no_path),
      .fp_lag          (fp_lag),
      .fp_q10          (fp_q10),
      .fp_peak_lag     (fp_peak_lag),
      .fp_floor        (fp_floor),
      .fp_thr          (fp_thr),
      .fp_busy         (fp_busy),
      .fp_thr_full     (fp_thr_full),
      .fp_span_valid   (fp_span_valid),
      .fp_span_ready   (fp_span_ready),
      .fp_span_first   (fp_span_first),
      .fp_span_last    (fp_span_last),
      .fp_span_end     (fp_span_end),
      .fp_span_inside  (fp_span_inside),
      .fp_span_x_i     (fp_span_x_i),
      .fp_span_x_q     (fp_span_x_q),
      .fp_span_tail    (fp_span_tail),
      .fp_span_slope   (fp_span_slope)
  );

endmodule
