// Marmande-UWB shared core

module mrm_core #(
    parameter VERIFY = 0,
    parameter LANES  = 128,
    parameter WMAX   = 1024
) (
    clk,
    rst_n,
    rst_sync_n,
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
    irq,
    seq_desc,
    seq_arm,
    seq_end,
    seq_fp_gen,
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
    ing_q1,
    mf_valid,
    mf_sof,
    mf_idx,
    mf_i0,
    mf_q0,
    mf_i1,
    mf_q1,
    sch_c_valid,
    sch_c_ready,
    sch_c_event,
    cor_overrun,
    dma_rd_req,
    dma_rd_row,
    dma_rd_lane,
    cor_lane_valid,
    cor_lane_i,
    cor_lane_q,
    reg_fp_tpl_we,
    reg_fp_tpl_idx,
    reg_fp_tpl_wdata,
    reg_fp_commit,
    fp_tpl,
    fp_gen_active,
    fp_gen_committed,
    fp_pending,
    fp_building,
    fp_place_valid,
    fp_place_found,
    fp_place_lag,
    fp_done,
    fp_no_path,
    fp_lag,
    fp_q10,
    fp_peak_lag,
    fp_floor,
    fp_thr,
    fp_busy,
    fp_thr_full,
    fp_span_valid,
    fp_span_ready,
    fp_span_first,
    fp_span_last,
    fp_span_end,
    fp_span_inside,
    fp_span_x_i,
    fp_span_x_q,
    fp_span_tail,
    fp_span_slope
);

  `include "mrm_defs.vh"
  `include "mrm_span_defs.vh"

  // CONFIG reports no correlator lanes in the verify build
  localparam integer CORR_LANES = VERIFY ? 0 : LANES;
  localparam integer ROWS = WMAX / LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer QUEUE_W = 3;
  localparam integer SLOT_W = 3;
  localparam integer TAP_IDX_W = 4;
  localparam integer TPL_IDX_W = 4;
  localparam integer TABLE_SET_W = 128;
  localparam integer KEY_IDX_W = 2;
  localparam integer KEY_WORD_W = 32;
  localparam integer KEY_CMD_W = 11;
  localparam integer RING_W = 16;
  localparam integer COUNT16_W = 16;
  localparam integer SAT_INC_W = 2;
  localparam integer CHK_REASON_W = 6;
  localparam integer CHK_TALLY_W = 7;
  localparam integer MET_IDX_W = MRM_MET_IDX_W;
  localparam integer ERR_KIND_W = 2;

  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;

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

  // Job signals and span
  output wire [MRM_DESC_W-1:0] seq_desc;
  output wire seq_arm;
  output wire seq_end;
  output wire [MRM_GEN_W-1:0] seq_fp_gen;
  output wire sch_span_valid;
  output wire [MRM_IDX_W-1:0] sch_span_end;

  // Front end
  input wire ing_edge;
  input wire ing_bind;
  input wire [MRM_TS_W-1:0] ing_frame_ts;
  input wire ing_gap;
  input wire ing_span_done;
  input wire [COUNT16_W-1:0] ing_sat_count;
  input wire [SAT_INC_W-1:0] ing_sat_inc;
  input wire ing_valid;
  input wire ing_sof;
  input wire [MRM_IDX_W-1:0] ing_idx;
  input wire [MRM_ING_W-1:0] ing_i0;
  input wire [MRM_ING_W-1:0] ing_q0;
  input wire [MRM_ING_W-1:0] ing_i1;
  input wire [MRM_ING_W-1:0] ing_q1;

  // Correlator
  output wire mf_valid;
  output wire mf_sof;
  output wire [MRM_IDX_W-1:0] mf_idx;
  output wire [MRM_MF_W-1:0] mf_i0;
  output wire [MRM_MF_W-1:0] mf_q0;
  output wire [MRM_MF_W-1:0] mf_i1;
  output wire [MRM_MF_W-1:0] mf_q1;
  output wire sch_c_valid;
  input wire sch_c_ready;
  output wire [MRM_EV_W-1:0] sch_c_event;
  input wire cor_overrun;
  output wire dma_rd_req;
  output wire [ROW_W-1:0] dma_rd_row;
  output wire [LANE_W-1:0] dma_rd_lane;
  input wire cor_lane_valid;
  input wire [MRM_CIR_W-1:0] cor_lane_i;
  input wire [MRM_CIR_W-1:0] cor_lane_q;

  // First path
  output wire reg_fp_tpl_we;
  output wire [TPL_IDX_W-1:0] reg_fp_tpl_idx;
  output wire [MRM_TAP_W-1:0] reg_fp_tpl_wdata;
  output wire reg_fp_commit;
  input wire [TABLE_SET_W-1:0] fp_tpl;
  input wire [MRM_GEN_W-1:0] fp_gen_active;
  input wire [MRM_GEN_W-1:0] fp_gen_committed;
  input wire fp_pending;
  input wire fp_building;
  input wire fp_place_valid;
  input wire fp_place_found;
  input wire [MRM_LAG_W-1:0] fp_place_lag;
  input wire fp_done;
  input wire fp_no_path;
  input wire [MRM_LAG_W-1:0] fp_lag;
  input wire [MRM_Q10_W-1:0] fp_q10;
  input wire [MRM_LAG_W-1:0] fp_peak_lag;
  input wire [MRM_ENERGY_W-1:0] fp_floor;
  input wire [MRM_ENERGY_W-1:0] fp_thr;
  input wire fp_busy;

  // First-path span stream, inline build only
  input wire [MRM_FP_ENERGY_W-1:0] fp_thr_full;
  input wire fp_span_valid;
  output wire fp_span_ready;
  input wire fp_span_first;
  input wire fp_span_last;
  input wire fp_span_end;
  input wire fp_span_inside;
  input wire [MRM_SPAN_AMP_W-1:0] fp_span_x_i;
  input wire [MRM_SPAN_AMP_W-1:0] fp_span_x_q;
  input wire [MRM_SPAN_TAIL_W-1:0] fp_span_tail;
  input wire [MRM_SPAN_SLOPE_RAW_W-1:0] fp_span_slope;

  // Registers
  wire [          MRM_DESC_W-1:0] reg_desc;
  wire                            reg_push;
  wire                            reg_abort;
  wire                            reg_mf_tap_we;
  wire [           TAP_IDX_W-1:0] reg_mf_tap_idx;
  wire [           MRM_TAP_W-1:0] reg_mf_tap_wdata;
  wire                            reg_mf_commit;
  wire                            reg_key_stage_we;
  wire [           KEY_IDX_W-1:0] reg_key_stage_idx;
  wire [          KEY_WORD_W-1:0] reg_key_stage_wdata;
  wire                            reg_key_cmd_we;
  wire [           KEY_CMD_W-1:0] reg_key_cmd;
  wire [      MRM_AXI_ADDR_W-1:0] reg_ring_base;
  wire [              RING_W-1:0] reg_ring_size;
  wire [              RING_W-1:0] reg_ring_rd;
  wire                            reg_ring_clear;

  // Sequencer
  wire [             QUEUE_W-1:0] seq_queue_count;
  wire [           MRM_SEQ_W-1:0] seq_next_seq;
  wire                            seq_armed;
  wire                            seq_running;
  wire                            seq_slot_busy;
  wire [              SLOT_W-1:0] seq_slot;
  wire                            seq_cnt_frames;
  wire                            seq_cnt_ignored;
  wire                            seq_cnt_in_job;
  wire                            seq_cnt_missed;
  wire                            seq_irq_verdict;
  wire                            seq_irq_missed;
  wire                            seq_bound;
  wire [           MRM_GEN_W-1:0] seq_mf_gen;
  wire                            seq_key_req;
  wire                            seq_rec_valid;
  wire [           MRM_REC_W-1:0] seq_rec_data;
  wire                            seq_rec_snap;
  wire                            seq_rec_met;
  wire [           MRM_LAG_W-1:0] seq_rec_window;
  wire [      MRM_AXI_ADDR_W-1:0] seq_rec_snap_addr;
  wire [      MRM_AXI_ADDR_W-1:0] seq_rec_met_addr;

  // Filter taps
  wire [         TABLE_SET_W-1:0] mf_taps;
  wire [           MRM_GEN_W-1:0] mf_gen_active;
  wire [           MRM_GEN_W-1:0] mf_gen_committed;
  wire                            mf_pending;
  wire                            mf_building;

  // Keystream and residual
  wire [       MRM_KEY_SLOTS-1:0] sts_loaded;
  wire [       MRM_KEY_SLOTS-1:0] sts_exhausted;
  wire                            sts_busy;
  wire                            sts_key_ack;
  wire                            sts_key_ok;
  wire                            sts_zeroize_job;
  wire                            sch_resid_valid;
  wire [           COUNT16_W-1:0] sch_resid_q10;

  // Checker
  wire                            chk_done_span;
  wire                            chk_overrun;
  wire [        CHK_REASON_W-1:0] chk_reason;
  wire [           COUNT16_W-1:0] chk_n;
  wire [        MRM_ENERGY_W-1:0] chk_e_fp;
  wire [        MRM_ENERGY_W-1:0] chk_early;
  wire [         CHK_TALLY_W-1:0] chk_agree;
  wire [         CHK_TALLY_W-1:0] chk_disp;
  wire [           COUNT16_W-1:0] chk_cnt;
  wire [           MRM_CIR_W-1:0] chk_t_i;
  wire [           MRM_CIR_W-1:0] chk_t_q;
  wire                            chk_met_valid;
  wire [   MRM_SPAN_REASON_W-1:0] chk_span_reason;
  wire [MRM_MET_SPAN_BEATS_W-1:0] chk_span_beats;
  wire [MRM_MET_SPAN_BEATS_W-1:0] seq_rec_met_beats;
  wire [      MRM_AXI_DATA_W-1:0] chk_met_data;

  // DMA
  wire                            dma_rec_ready;
  wire [              RING_W-1:0] dma_ring_wr;
  wire                            dma_ring_free;
  wire                            dma_met_req;
  wire [           MET_IDX_W-1:0] dma_met_idx;
  wire                            dma_irq_rec_written;
  wire                            dma_irq_block_done;
  wire                            dma_irq_err;
  wire [           MRM_SEQ_W-1:0] dma_err_seq;
  wire [          ERR_KIND_W-1:0] dma_err_kind;
  wire                            dma_busy;
  wire                            dma_src_busy;

  mrm_rst_sync reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  mrm_regs #(
      .VERIFY(VERIFY),
      .LANES (CORR_LANES),
      .WMAX  (WMAX)
  ) regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .reg_desc           (reg_desc),
      .reg_push           (reg_push),
      .reg_abort          (reg_abort),
      .seq_queue_count    (seq_queue_count),
      .seq_next_seq       (seq_next_seq),
      .seq_armed          (seq_armed),
      .seq_running        (seq_running),
      .seq_slot_busy      (seq_slot_busy),
      .seq_slot           (seq_slot),
      .seq_cnt_frames     (seq_cnt_frames),
      .seq_cnt_ignored    (seq_cnt_ignored),
      .seq_cnt_in_job     (seq_cnt_in_job),
      .seq_cnt_missed     (seq_cnt_missed),
      .seq_irq_verdict    (seq_irq_verdict),
      .seq_irq_missed     (seq_irq_missed),
      .reg_mf_tap_we      (reg_mf_tap_we),
      .reg_mf_tap_idx     (reg_mf_tap_idx),
      .reg_mf_tap_wdata   (reg_mf_tap_wdata),
      .reg_mf_commit      (reg_mf_commit),
      .mf_taps            (mf_taps),
      .mf_gen_active      (mf_gen_active),
      .mf_gen_committed   (mf_gen_committed),
      .mf_pending         (mf_pending),
      .mf_building        (mf_building),
      .reg_fp_tpl_we      (reg_fp_tpl_we),
      .reg_fp_tpl_idx     (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata   (reg_fp_tpl_wdata),
      .reg_fp_commit      (reg_fp_commit),
      .fp_tpl             (fp_tpl),
      .fp_gen_active      (fp_gen_active),
      .fp_gen_committed   (fp_gen_committed),
      .fp_pending         (fp_pending),
      .fp_building        (fp_building),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(reg_key_stage_wdata),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .sts_loaded         (sts_loaded),
      .sts_exhausted      (sts_exhausted),
      .sts_busy           (sts_busy),
      .reg_ring_base      (reg_ring_base),
      .reg_ring_size      (reg_ring_size),
      .reg_ring_rd        (reg_ring_rd),
      .reg_ring_clear     (reg_ring_clear),
      .dma_ring_wr        (dma_ring_wr),
      .dma_busy           (dma_busy),
      .dma_irq_rec_written(dma_irq_rec_written),
      .dma_irq_block_done (dma_irq_block_done),
      .dma_irq_err        (dma_irq_err),
      .dma_err_seq        (dma_err_seq),
      .dma_err_kind       (dma_err_kind),
      .ing_sat_inc        (ing_sat_inc)
  );

  mrm_seq #(
      .VERIFY(VERIFY)
  ) seq (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .reg_desc         (reg_desc),
      .reg_push         (reg_push),
      .reg_abort        (reg_abort),
      .seq_queue_count  (seq_queue_count),
      .seq_next_seq     (seq_next_seq),
      .seq_armed        (seq_armed),
      .seq_running      (seq_running),
      .seq_slot_busy    (seq_slot_busy),
      .seq_slot         (seq_slot),
      .seq_cnt_frames   (seq_cnt_frames),
      .seq_cnt_ignored  (seq_cnt_ignored),
      .seq_cnt_in_job   (seq_cnt_in_job),
      .seq_cnt_missed   (seq_cnt_missed),
      .seq_irq_verdict  (seq_irq_verdict),
      .seq_irq_missed   (seq_irq_missed),
      .seq_desc         (seq_desc),
      .seq_arm          (seq_arm),
      .seq_bound        (seq_bound),
      .seq_end          (seq_end),
      .seq_mf_gen       (seq_mf_gen),
      .seq_fp_gen       (seq_fp_gen),
      .mf_gen_committed (mf_gen_committed),
      .mf_building      (mf_building),
      .fp_gen_committed (fp_gen_committed),
      .fp_building      (fp_building),
      .seq_key_req      (seq_key_req),
      .sts_key_ack      (sts_key_ack),
      .sts_key_ok       (sts_key_ok),
      .sts_zeroize_job  (sts_zeroize_job),
      .ing_edge         (ing_edge),
      .ing_bind         (ing_bind),
      .ing_frame_ts     (ing_frame_ts),
      .ing_gap          (ing_gap),
      .ing_sat_count    (ing_sat_count),
      .cor_overrun      (cor_overrun),
      .fp_done          (fp_done),
      .fp_no_path       (fp_no_path),
      .fp_q10           (fp_q10),
      .fp_peak_lag      (fp_peak_lag),
      .fp_floor         (fp_floor),
      .fp_thr           (fp_thr),
      .fp_busy          (fp_busy),
      .chk_done         (chk_done_span),
      .chk_overrun      (chk_overrun),
      .chk_reason       (chk_reason),
      .chk_n            (chk_n),
      .chk_e_fp         (chk_e_fp),
      .chk_early        (chk_early),
      .chk_agree        (chk_agree),
      .chk_disp         (chk_disp),
      .chk_cnt          (chk_cnt),
      .chk_t_i          (chk_t_i),
      .chk_t_q          (chk_t_q),
      .chk_span_reason  (chk_span_reason),
      .chk_span_beats   (chk_span_beats),
      .mf_taps          (mf_taps),
      .seq_rec_met_beats(seq_rec_met_beats),
      .sch_resid_valid  (sch_resid_valid),
      .sch_resid_q10    (sch_resid_q10),
      .seq_rec_valid    (seq_rec_valid),
      .dma_rec_ready    (dma_rec_ready),
      .seq_rec_data     (seq_rec_data),
      .seq_rec_snap     (seq_rec_snap),
      .seq_rec_met      (seq_rec_met),
      .seq_rec_window   (seq_rec_window),
      .seq_rec_snap_addr(seq_rec_snap_addr),
      .seq_rec_met_addr (seq_rec_met_addr),
      .dma_src_busy     (dma_src_busy),
      .dma_ring_free    (dma_ring_free)
  );

  mrm_core_frame #(
      .VERIFY(VERIFY)
  ) frame (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .seq_desc           (seq_desc),
      .seq_arm            (seq_arm),
      .seq_end            (seq_end),
      .seq_mf_gen         (seq_mf_gen),
      .seq_key_req        (seq_key_req),
      .sts_key_ack        (sts_key_ack),
      .sts_key_ok         (sts_key_ok),
      .sts_zeroize_job    (sts_zeroize_job),
      .reg_mf_tap_we      (reg_mf_tap_we),
      .reg_mf_tap_idx     (reg_mf_tap_idx),
      .reg_mf_tap_wdata   (reg_mf_tap_wdata),
      .reg_mf_commit      (reg_mf_commit),
      .mf_taps            (mf_taps),
      .mf_gen_active      (mf_gen_active),
      .mf_gen_committed   (mf_gen_committed),
      .mf_pending         (mf_pending),
      .mf_building        (mf_building),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(reg_key_stage_wdata),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .sts_loaded         (sts_loaded),
      .sts_exhausted      (sts_exhausted),
      .sts_busy           (sts_busy),
      .ing_bind           (ing_bind),
      .ing_span_done      (ing_span_done),
      .ing_valid          (ing_valid),
      .ing_sof            (ing_sof),
      .ing_idx            (ing_idx),
      .ing_i0             (ing_i0),
      .ing_q0             (ing_q0),
      .ing_i1             (ing_i1),
      .ing_q1             (ing_q1),
      .mf_valid           (mf_valid),
      .mf_sof             (mf_sof),
      .mf_idx             (mf_idx),
      .mf_i0              (mf_i0),
      .mf_q0              (mf_q0),
      .mf_i1              (mf_i1),
      .mf_q1              (mf_q1),
      .sch_c_valid        (sch_c_valid),
      .sch_c_ready        (sch_c_ready),
      .sch_c_event        (sch_c_event),
      .sch_span_valid     (sch_span_valid),
      .sch_span_end       (sch_span_end),
      .sch_resid_valid    (sch_resid_valid),
      .sch_resid_q10      (sch_resid_q10),
      .fp_place_valid     (fp_place_valid),
      .fp_place_found     (fp_place_found),
      .fp_place_lag       (fp_place_lag),
      .fp_done            (fp_done),
      .fp_no_path         (fp_no_path),
      .fp_lag             (fp_lag),
      .fp_thr_full        (fp_thr_full),
      .fp_span_valid      (fp_span_valid),
      .fp_span_ready      (fp_span_ready),
      .fp_span_first      (fp_span_first),
      .fp_span_last       (fp_span_last),
      .fp_span_end        (fp_span_end),
      .fp_span_inside     (fp_span_inside),
      .fp_span_x_i        (fp_span_x_i),
      .fp_span_x_q        (fp_span_x_q),
      .fp_span_tail       (fp_span_tail),
      .fp_span_slope      (fp_span_slope),
      .chk_done_span      (chk_done_span),
      .chk_overrun        (chk_overrun),
      .chk_reason         (chk_reason),
      .chk_n              (chk_n),
      .chk_e_fp           (chk_e_fp),
      .chk_early          (chk_early),
      .chk_agree          (chk_agree),
      .chk_disp           (chk_disp),
      .chk_cnt            (chk_cnt),
      .chk_t_i            (chk_t_i),
      .chk_t_q            (chk_t_q),
      .chk_span_reason    (chk_span_reason),
      .chk_span_beats     (chk_span_beats),
      .dma_met_req        (dma_met_req),
      .dma_met_idx        (dma_met_idx),
      .chk_met_valid      (chk_met_valid),
      .chk_met_data       (chk_met_data)
  );

  mrm_dma #(
      .LANES(LANES),
      .WMAX (WMAX)
  ) dma (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .seq_rec_valid      (seq_rec_valid),
      .dma_rec_ready      (dma_rec_ready),
      .seq_rec_data       (seq_rec_data),
      .seq_rec_snap       (seq_rec_snap),
      .seq_rec_met        (seq_rec_met),
      .seq_rec_window     (seq_rec_window),
      .seq_rec_snap_addr  (seq_rec_snap_addr),
      .seq_rec_met_addr   (seq_rec_met_addr),
      .seq_rec_met_beats  (seq_rec_met_beats),
      .reg_ring_base      (reg_ring_base),
      .reg_ring_size      (reg_ring_size),
      .reg_ring_rd        (reg_ring_rd),
      .reg_ring_clear     (reg_ring_clear),
      .dma_ring_wr        (dma_ring_wr),
      .dma_ring_free      (dma_ring_free),
      .dma_rd_req         (dma_rd_req),
      .dma_rd_row         (dma_rd_row),
      .dma_rd_lane        (dma_rd_lane),
      .cor_lane_valid     (cor_lane_valid),
      .cor_lane_i         (cor_lane_i),
      .cor_lane_q         (cor_lane_q),
      .dma_met_req        (dma_met_req),
      .dma_met_idx        (dma_met_idx),
      .chk_met_valid      (chk_met_valid),
      .chk_met_data       (chk_met_data),
      .dma_irq_rec_written(dma_irq_rec_written),
      .dma_irq_block_done (dma_irq_block_done),
      .dma_irq_err        (dma_irq_err),
      .dma_err_seq        (dma_err_seq),
      .dma_err_kind       (dma_err_kind),
      .dma_busy           (dma_busy),
      .dma_src_busy       (dma_src_busy),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp)
  );

endmodule
