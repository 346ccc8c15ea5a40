// Marmande-UWB verify build

module mrm_verify #(
    parameter WMAX = 1024
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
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

  // The DMA keeps the inline row geometry; its snapshot path stays idle here
  localparam integer SNAP_LANES = 128;
  localparam integer ROWS = WMAX / SNAP_LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer LANE_W = $clog2(SNAP_LANES);
  localparam integer TPL_IDX_W = 4;
  localparam integer TABLE_SET_W = 128;
  localparam integer COUNT16_W = 16;
  localparam integer SAT_INC_W = 2;
  localparam integer TPL_LOOKUP_W = 7;

  input wire clk;
  input wire rst_n;

  // Sample stream
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [63:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire s_axis_tlast;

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

  wire                   rst_sync_n;

  // Job signals and span
  wire [ MRM_DESC_W-1:0] seq_desc;
  wire                   seq_arm;
  wire                   seq_end;
  wire [  MRM_GEN_W-1:0] seq_fp_gen;
  wire                   sch_span_valid;
  wire [  MRM_IDX_W-1:0] sch_span_end;

  // Ingress
  wire                   ing_edge;
  wire                   ing_bind;
  wire [   MRM_TS_W-1:0] ing_frame_ts;
  wire                   ing_gap;
  wire                   ing_span_done;
  wire [  COUNT16_W-1:0] ing_sat_count;
  wire [  SAT_INC_W-1:0] ing_sat_inc;
  wire                   ing_valid;
  wire                   ing_sof;
  wire [  MRM_IDX_W-1:0] ing_idx;
  wire [  MRM_ING_W-1:0] ing_i0;
  wire [  MRM_ING_W-1:0] ing_q0;
  wire [  MRM_ING_W-1:0] ing_i1;
  wire [  MRM_ING_W-1:0] ing_q1;

  // Fit templates, kept for the register map
  wire                   reg_fp_tpl_we;
  wire [  TPL_IDX_W-1:0] reg_fp_tpl_idx;
  wire [  MRM_TAP_W-1:0] reg_fp_tpl_wdata;
  wire                   reg_fp_commit;
  wire [TABLE_SET_W-1:0] fp_tpl;
  wire [  MRM_GEN_W-1:0] fp_gen_active;
  wire [  MRM_GEN_W-1:0] fp_gen_committed;
  wire                   fp_pending;
  wire                   fp_building;

  // Outputs that this build has no use for
  wire                   mf_valid;
  wire                   mf_sof;
  wire [  MRM_IDX_W-1:0] mf_idx;
  wire [   MRM_MF_W-1:0] mf_i0;
  wire [   MRM_MF_W-1:0] mf_q0;
  wire [   MRM_MF_W-1:0] mf_i1;
  wire [   MRM_MF_W-1:0] mf_q1;
  wire                   sch_c_valid;
  wire [   MRM_EV_W-1:0] sch_c_event;
  wire                   dma_rd_req;
  wire [      ROW_W-1:0] dma_rd_row;
  wire [     LANE_W-1:0] dma_rd_lane;

  // The verify build has no span stream, so the checker's ready goes unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   fp_span_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mrm_core #(
      .VERIFY(1),
      .LANES (SNAP_LANES),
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
      // With no correlator the scheduler's second reader takes every event at once
      .sch_c_ready     (1'b1),
      .sch_c_event     (sch_c_event),
      .cor_overrun     (1'b0),
      .dma_rd_req      (dma_rd_req),
      .dma_rd_row      (dma_rd_row),
      .dma_rd_lane     (dma_rd_lane),
      // The sequencer never asks for a snapshot, so the CIR read port stays idle
      .cor_lane_valid  (1'b0),
      .cor_lane_i      ({MRM_CIR_W{1'b0}}),
      .cor_lane_q      ({MRM_CIR_W{1'b0}}),
      .reg_fp_tpl_we   (reg_fp_tpl_we),
      .reg_fp_tpl_idx  (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata(reg_fp_tpl_wdata),
      .reg_fp_commit   (reg_fp_commit),
      .fp_tpl          (fp_tpl),
      .fp_gen_active   (fp_gen_active),
      .fp_gen_committed(fp_gen_committed),
      .fp_pending      (fp_pending),
      .fp_building     (fp_building),
      // With no first-path search the checker takes PLACE_LAG as the first path
      .fp_place_valid  (1'b0),
      .fp_place_found  (1'b0),
      .fp_place_lag    ({MRM_LAG_W{1'b0}}),
      .fp_done         (1'b0),
      .fp_no_path      (1'b0),
      .fp_lag          ({MRM_LAG_W{1'b0}}),
      .fp_q10          ({MRM_Q10_W{1'b0}}),
      .fp_peak_lag     ({MRM_LAG_W{1'b0}}),
      .fp_floor        ({MRM_ENERGY_W{1'b0}}),
      .fp_thr          ({MRM_ENERGY_W{1'b0}}),
      .fp_busy         (1'b0),
      .fp_thr_full     ({MRM_FP_ENERGY_W{1'b0}}),
      .fp_span_valid   (1'b0),
      .fp_span_ready   (fp_span_ready),
      .fp_span_first   (1'b0),
      .fp_span_last    (1'b0),
      .fp_span_end     (1'b0),
      .fp_span_inside  (1'b0),
      .fp_span_x_i     ({MRM_SPAN_AMP_W{1'b0}}),
      .fp_span_x_q     ({MRM_SPAN_AMP_W{1'b0}}),
      .fp_span_tail    ({MRM_SPAN_TAIL_W{1'b0}}),
      .fp_span_slope   ({MRM_SPAN_SLOPE_RAW_W{1'b0}})
  );

  mrm_ingress #(
      .STREAM(1)
  ) ingress (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .adc_valid      (1'b0),
      .adc_frame_start(1'b0),
      .adc_i0         ({MRM_ADC_W{1'b0}}),
      .adc_q0         ({MRM_ADC_W{1'b0}}),
      .adc_i1         ({MRM_ADC_W{1'b0}}),
      .adc_q1         ({MRM_ADC_W{1'b0}}),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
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

  // The fit templates are only stored and committed in this build
  mrm_fp_tpl templates (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .lookup_en       (1'b0),
      .lookup_addr     ({TPL_LOOKUP_W{1'b0}}),
      .lookup_num      (),
      .lookup_den      (),
      .q0_num          (),
      .q0_den          ()
  );

endmodule
