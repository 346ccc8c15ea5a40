// Register slave

module mrm_regs #(
    parameter VERIFY = 0,
    parameter LANES  = 128,
    parameter WMAX   = 1024
) (
    clk,
    rst_n,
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
    irq,
    reg_desc,
    reg_push,
    reg_abort,
    seq_queue_count,
    seq_next_seq,
    seq_armed,
    seq_running,
    seq_slot_busy,
    seq_slot,
    seq_cnt_frames,
    seq_cnt_ignored,
    seq_cnt_in_job,
    seq_cnt_missed,
    seq_irq_verdict,
    seq_irq_missed,
    reg_mf_tap_we,
    reg_mf_tap_idx,
    reg_mf_tap_wdata,
    reg_mf_commit,
    mf_taps,
    mf_gen_active,
    mf_gen_committed,
    mf_pending,
    mf_building,
    reg_fp_tpl_we,
    reg_fp_tpl_idx,
    reg_fp_tpl_wdata,
    reg_fp_commit,
    fp_tpl,
    fp_gen_active,
    fp_gen_committed,
    fp_pending,
    fp_building,
    reg_key_stage_we,
    reg_key_stage_idx,
    reg_key_stage_wdata,
    reg_key_cmd_we,
    reg_key_cmd,
    sts_loaded,
    sts_exhausted,
    sts_busy,
    reg_ring_base,
    reg_ring_size,
    reg_ring_rd,
    reg_ring_clear,
    dma_ring_wr,
    dma_busy,
    dma_irq_rec_written,
    dma_irq_block_done,
    dma_irq_err,
    dma_err_seq,
    dma_err_kind,
    ing_sat_inc
);

  `include "mrm_defs.vh"

  // AXI4-Lite field widths
  localparam integer PROT_W = 3;
  localparam integer RESP_W = 2;
  localparam integer STRB_W = MRM_REG_W / 8;

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [MRM_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire [PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [MRM_REG_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [MRM_REG_ADDR_W-1:0] s_axil_araddr;
  input wire [PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [MRM_REG_W-1:0] s_axil_rdata;
  output wire [RESP_W-1:0] s_axil_rresp;
  output wire irq;

  // Sequencer
  output wire [MRM_DESC_W-1:0] reg_desc;
  output wire reg_push;
  output wire reg_abort;
  input wire [MRM_QUEUE_COUNT_W-1:0] seq_queue_count;
  input wire [MRM_SEQ_W-1:0] seq_next_seq;
  input wire seq_armed;
  input wire seq_running;
  input wire seq_slot_busy;
  input wire [MRM_D_SLOT_W-1:0] seq_slot;
  input wire seq_cnt_frames;
  input wire seq_cnt_ignored;
  input wire seq_cnt_in_job;
  input wire seq_cnt_missed;
  input wire seq_irq_verdict;
  input wire seq_irq_missed;

  // Matched filter taps
  output wire reg_mf_tap_we;
  output wire [MRM_TABLE_IDX_W-1:0] reg_mf_tap_idx;
  output wire [MRM_TAP_W-1:0] reg_mf_tap_wdata;
  output wire reg_mf_commit;
  input wire [MRM_TAPS*MRM_TAP_W-1:0] mf_taps;
  input wire [MRM_GEN_W-1:0] mf_gen_active;
  input wire [MRM_GEN_W-1:0] mf_gen_committed;
  input wire mf_pending;
  input wire mf_building;

  // First-path templates
  output wire reg_fp_tpl_we;
  output wire [MRM_TABLE_IDX_W-1:0] reg_fp_tpl_idx;
  output wire [MRM_TAP_W-1:0] reg_fp_tpl_wdata;
  output wire reg_fp_commit;
  input wire [2*MRM_FIT_TAPS*MRM_TAP_W-1:0] fp_tpl;
  input wire [MRM_GEN_W-1:0] fp_gen_active;
  input wire [MRM_GEN_W-1:0] fp_gen_committed;
  input wire fp_pending;
  input wire fp_building;

  // Key store
  output wire reg_key_stage_we;
  output wire [MRM_KEY_STAGE_IDX_W-1:0] reg_key_stage_idx;
  output wire [MRM_REG_W-1:0] reg_key_stage_wdata;
  output wire reg_key_cmd_we;
  output wire [MRM_KEY_CMD_W-1:0] reg_key_cmd;
  input wire [MRM_KEY_SLOTS-1:0] sts_loaded;
  input wire [MRM_KEY_SLOTS-1:0] sts_exhausted;
  input wire sts_busy;

  // Record ring and DMA
  output wire [MRM_AXI_ADDR_W-1:0] reg_ring_base;
  output wire [MRM_RING_IDX_W-1:0] reg_ring_size;
  output wire [MRM_RING_IDX_W-1:0] reg_ring_rd;
  output wire reg_ring_clear;
  input wire [MRM_RING_IDX_W-1:0] dma_ring_wr;
  input wire dma_busy;
  input wire dma_irq_rec_written;
  input wire dma_irq_block_done;
  input wire dma_irq_err;
  input wire [MRM_SEQ_W-1:0] dma_err_seq;
  input wire [MRM_DMA_KIND_W-1:0] dma_err_kind;

  // Ingress
  input wire [MRM_SAT_INC_W-1:0] ing_sat_inc;

  // Word addresses
  localparam integer DATA_W = MRM_REG_W;
  localparam integer BYTE_OFFSET_W = 2;
  localparam integer WORD_W = MRM_REG_ADDR_W - BYTE_OFFSET_W;
  localparam [WORD_W-1:0] W_ID = MRM_A_ID[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CONFIG = MRM_A_CONFIG[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CTRL = MRM_A_CTRL[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_STATUS = MRM_A_STATUS[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_IRQ_STATUS = MRM_A_IRQ_STATUS[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_IRQ_ENABLE = MRM_A_IRQ_ENABLE[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_DMA_ERR = MRM_A_DMA_ERR[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CNT_FRAMES = MRM_A_CNT_FRAMES[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CNT_IGNORED = MRM_A_CNT_IGNORED[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CNT_IN_JOB = MRM_A_CNT_IN_JOB[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CNT_MISSED = MRM_A_CNT_MISSED[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CNT_RECORDS = MRM_A_CNT_RECORDS[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_CNT_SAT = MRM_A_CNT_SAT[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_DESC_PUSH = MRM_A_DESC_PUSH[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_QUEUE = MRM_A_QUEUE[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_RING_BASE_LO = MRM_A_RING_BASE_LO[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_RING_BASE_HI = MRM_A_RING_BASE_HI[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_RING_SIZE = MRM_A_RING_SIZE[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_RING_WR = MRM_A_RING_WR[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_RING_RD = MRM_A_RING_RD[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_MF_COMMIT = MRM_A_MF_COMMIT[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_FP_COMMIT = MRM_A_FP_COMMIT[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_KEY_CMD = MRM_A_KEY_CMD[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
  localparam [WORD_W-1:0] W_KEY_STATUS = MRM_A_KEY_STATUS[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];

  // Match groups on upper bits
  localparam integer DESC_IDX_W = $clog2(MRM_DESC_WORDS);
  localparam integer TAP_IDX_W = $clog2(MRM_TAPS);
  localparam integer TPL_IDX_W = $clog2(MRM_FIT_TAPS);
  localparam integer KEY_IDX_W = MRM_KEY_STAGE_IDX_W;
  localparam [WORD_W-DESC_IDX_W-1:0] G_DESC =
      MRM_A_DESC0[MRM_REG_ADDR_W-1:BYTE_OFFSET_W+DESC_IDX_W];
  localparam [WORD_W-TAP_IDX_W-1:0] G_MF_TAP =
      MRM_A_MF_TAP0[MRM_REG_ADDR_W-1:BYTE_OFFSET_W+TAP_IDX_W];
  localparam [WORD_W-TPL_IDX_W-1:0] G_FP_TPL0 =
      MRM_A_FP_TPL0[MRM_REG_ADDR_W-1:BYTE_OFFSET_W+TPL_IDX_W];
  localparam [WORD_W-TPL_IDX_W-1:0] G_FP_TPL1 =
      MRM_A_FP_TPL1[MRM_REG_ADDR_W-1:BYTE_OFFSET_W+TPL_IDX_W];
  localparam [WORD_W-KEY_IDX_W-1:0] G_KEY_STAGE =
      MRM_A_KEY_STAGE0[MRM_REG_ADDR_W-1:BYTE_OFFSET_W+KEY_IDX_W];

  // Field positions
  localparam integer KEY_COMMIT_BIT = 8;
  localparam integer KEY_ZEROIZE_ALL_BIT = 10;
  localparam integer KEY_ACTIONS_W = KEY_ZEROIZE_ALL_BIT - KEY_COMMIT_BIT + 1;
  localparam integer KEY_SLOT_LSB = 0;
  localparam integer RING_IDX_W = MRM_RING_IDX_W;
  localparam integer RING_ALIGN = 6;
  localparam integer CONFIG_WINDOW_W = 16;
  localparam integer CONFIG_LANES_W = 8;
  localparam integer CONFIG_PAD_W = DATA_W - CONFIG_WINDOW_W - CONFIG_LANES_W - 1;
  localparam [RING_IDX_W-1:0] RING_SIZE_MIN = 2;
  localparam [RING_IDX_W-1:0] RING_SIZE_RESET = RING_SIZE_MIN;
  localparam [DATA_W-1:0] CONFIG_VALUE = {
    WMAX[CONFIG_WINDOW_W-1:0], LANES[CONFIG_LANES_W-1:0], {CONFIG_PAD_W{1'b0}}, VERIFY[0]
  };

  // Read word padding
  localparam integer STATUS_FLAGS = 6;
  localparam integer COMMIT_FLAGS = 2;
  localparam integer TAP_PAD_W = DATA_W - MRM_TAP_W;
  localparam integer STATUS_PAD_W = DATA_W - MRM_QUEUE_COUNT_W - STATUS_FLAGS;
  localparam integer IRQ_PAD_W = DATA_W - MRM_IRQ_W;
  localparam integer ERR_PAD_W = DATA_W - MRM_SEQ_W - 1 - MRM_DMA_KIND_W;
  localparam integer QUEUE_PAD_W = DATA_W - MRM_SEQ_W - MRM_QUEUE_COUNT_W;
  localparam integer RING_PAD_W = DATA_W - RING_IDX_W;
  localparam integer COMMIT_PAD_W = DATA_W - COMMIT_FLAGS - 2 * MRM_GEN_W;
  localparam integer KEY_STATUS_PAD_W = DATA_W - 1 - 2 * MRM_KEY_SLOTS;

  // Handshake state
  reg                          open_q;
  reg                          aw_held_q;
  reg     [        WORD_W-1:0] aw_word_q;
  reg                          w_held_q;
  reg     [        DATA_W-1:0] w_data_q;
  reg     [        STRB_W-1:0] w_strb_q;
  reg                          b_valid_q;
  reg     [        RESP_W-1:0] b_resp_q;
  reg                          ar_held_q;
  reg     [        WORD_W-1:0] ar_word_q;
  reg                          r_valid_q;
  reg     [        DATA_W-1:0] r_data_q;
  reg     [        RESP_W-1:0] r_resp_q;

  // Register state
  reg     [        DATA_W-1:0] desc_q        [0:MRM_DESC_WORDS-1];
  reg     [MRM_AXI_ADDR_W-1:0] ring_base_q;
  reg     [    RING_IDX_W-1:0] ring_size_q;
  reg     [    RING_IDX_W-1:0] ring_rd_q;

  // Write decode
  wire                         wr_go;
  wire    [        WORD_W-1:0] wr_word;
  wire    [        DATA_W-1:0] wr_data;
  wire                         wr_strb_ok;
  wire                         wr_desc;
  wire                         wr_mf_tap;
  wire                         wr_fp_tpl0;
  wire                         wr_fp_tpl1;
  wire                         wr_key_stage;
  wire                         wr_read_only;
  wire                         wr_mapped;
  wire                         ring_idle;
  wire    [ KEY_ACTIONS_W-1:0] key_actions;
  wire                         key_cmd_bad;
  reg                          wr_error;
  wire                         wr_ok;
  wire    [     MRM_IRQ_W-1:0] irq_clear;
  wire                         irq_enable_we;

  // Read decode
  wire                         rd_go;
  reg     [        DATA_W-1:0] rd_data;
  reg                          rd_error;
  wire    [ MRM_COUNTER_W-1:0] cnt_frames;
  wire    [ MRM_COUNTER_W-1:0] cnt_ignored;
  wire    [ MRM_COUNTER_W-1:0] cnt_in_job;
  wire    [ MRM_COUNTER_W-1:0] cnt_missed;
  wire    [ MRM_COUNTER_W-1:0] cnt_records;
  wire    [ MRM_COUNTER_W-1:0] cnt_sat;
  wire    [     TAP_IDX_W-1:0] tap_idx;

  // Interrupt and error state
  wire    [     MRM_IRQ_W-1:0] irq_status;
  wire    [     MRM_IRQ_W-1:0] irq_enable;
  wire                         err_valid;
  wire    [     MRM_SEQ_W-1:0] err_seq;
  wire    [MRM_DMA_KIND_W-1:0] err_kind;

  integer                      word;

  // Ignore protection and byte offset
  wire                         unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[BYTE_OFFSET_W-1:0], s_axil_araddr[BYTE_OFFSET_W-1:0]};

  // Open the port after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Allow one transfer each way
  assign s_axil_awready = open_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready  = open_q && !w_held_q && !b_valid_q;
  assign s_axil_arready = open_q && !ar_held_q && !r_valid_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;

  assign wr_go          = aw_held_q && w_held_q;
  assign rd_go          = ar_held_q;

  // Hold write address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_word_q <= {WORD_W{1'b0}};
      w_held_q  <= 1'b0;
      w_data_q  <= {DATA_W{1'b0}};
      w_strb_q  <= {STRB_W{1'b0}};
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_word_q <= s_axil_awaddr[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
      end else if (wr_go) begin
        aw_held_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (wr_go) begin
        // Drop the data once used, so that no key word lingers in the port
        w_held_q <= 1'b0;
        w_data_q <= {DATA_W{1'b0}};
      end
    end
  end

  // Write response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= MRM_RESP_OKAY;
    end else if (wr_go) begin
      b_valid_q <= 1'b1;
      b_resp_q  <= wr_error ? MRM_RESP_SLVERR : MRM_RESP_OKAY;
    end else if (s_axil_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  // Decode the write
  assign wr_word = aw_word_q;
  assign wr_data = w_data_q;
  assign wr_strb_ok = (w_strb_q == {STRB_W{1'b1}});
  assign wr_desc = (wr_word[WORD_W-1:DESC_IDX_W] == G_DESC);
  assign wr_mf_tap = (wr_word[WORD_W-1:TAP_IDX_W] == G_MF_TAP);
  assign wr_fp_tpl0 = (wr_word[WORD_W-1:TPL_IDX_W] == G_FP_TPL0);
  assign wr_fp_tpl1 = (wr_word[WORD_W-1:TPL_IDX_W] == G_FP_TPL1);
  assign wr_key_stage = (wr_word[WORD_W-1:KEY_IDX_W] == G_KEY_STAGE);
  assign wr_read_only = (wr_word == W_ID) || (wr_word == W_CONFIG) || (wr_word == W_STATUS) ||
      (wr_word == W_DMA_ERR) || (wr_word == W_CNT_FRAMES) || (wr_word == W_CNT_IGNORED) ||
      (wr_word == W_CNT_IN_JOB) || (wr_word == W_CNT_MISSED) || (wr_word == W_CNT_RECORDS) ||
      (wr_word == W_CNT_SAT) || (wr_word == W_QUEUE) || (wr_word == W_RING_WR) ||
      (wr_word == W_KEY_STATUS);
  assign wr_mapped = wr_desc || wr_mf_tap || wr_fp_tpl0 || wr_fp_tpl1 || wr_key_stage ||
      (wr_word == W_CTRL) || (wr_word == W_IRQ_STATUS) || (wr_word == W_IRQ_ENABLE) ||
      (wr_word == W_DESC_PUSH) || (wr_word == W_RING_BASE_LO) || (wr_word == W_RING_BASE_HI) ||
      (wr_word == W_RING_SIZE) || (wr_word == W_RING_RD) || (wr_word == W_MF_COMMIT) ||
      (wr_word == W_FP_COMMIT) || (wr_word == W_KEY_CMD);

  // Allow ring settings when idle
  assign ring_idle = (seq_queue_count == {MRM_QUEUE_COUNT_W{1'b0}}) && !seq_armed && !seq_running && !dma_busy;

  // Refuse multiple key actions
  assign key_actions = wr_data[KEY_ZEROIZE_ALL_BIT:KEY_COMMIT_BIT];
  assign key_cmd_bad = |(key_actions & (key_actions - 1'b1));

  // Find the SLVERR cases
  always @(*) begin
    wr_error = 1'b0;
    if (!wr_strb_ok || wr_read_only || !wr_mapped) begin
      wr_error = 1'b1;
    end else if (wr_mf_tap && mf_pending) begin
      wr_error = 1'b1;
    end else if ((wr_fp_tpl0 || wr_fp_tpl1) && fp_pending) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_MF_COMMIT) && wr_data[0] && mf_pending) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_FP_COMMIT) && wr_data[0] && fp_pending) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_DESC_PUSH) && (seq_queue_count >= MRM_QUEUE_DEPTH[MRM_QUEUE_COUNT_W-1:0])) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_KEY_CMD) && key_cmd_bad) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_KEY_CMD) && wr_data[KEY_COMMIT_BIT] &&
                 (sts_busy || (seq_slot_busy && (wr_data[KEY_SLOT_LSB+:MRM_D_SLOT_W] == seq_slot)))) begin
      wr_error = 1'b1;
    end else if (((wr_word == W_RING_BASE_LO) || (wr_word == W_RING_BASE_HI) ||
                  (wr_word == W_RING_SIZE)) && !ring_idle) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_RING_SIZE) && (wr_data[RING_IDX_W-1:0] < RING_SIZE_MIN)) begin
      wr_error = 1'b1;
    end else if ((wr_word == W_RING_RD) && (wr_data[RING_IDX_W-1:0] >= ring_size_q)) begin
      wr_error = 1'b1;
    end
  end

  assign wr_ok = wr_go && !wr_error;

  // Store descriptor words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (word = 0; word < MRM_DESC_WORDS; word = word + 1) begin
        desc_q[word] <= {DATA_W{1'b0}};
      end
    end else if (wr_ok && wr_desc) begin
      desc_q[wr_word[DESC_IDX_W-1:0]] <= wr_data;
    end
  end

  // Flatten the staged descriptor
  genvar g;
  generate
    for (g = 0; g < MRM_DESC_WORDS; g = g + 1) begin : g_desc
      assign reg_desc[DATA_W*g+:DATA_W] = desc_q[g];
    end
  endgenerate

  // Store ring settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q <= {MRM_AXI_ADDR_W{1'b0}};
      ring_size_q <= RING_SIZE_RESET;
      ring_rd_q   <= {RING_IDX_W{1'b0}};
    end else if (wr_ok) begin
      if (wr_word == W_RING_BASE_LO) begin
        ring_base_q[DATA_W-1:RING_ALIGN] <= wr_data[DATA_W-1:RING_ALIGN];
      end
      if (wr_word == W_RING_BASE_HI) begin
        ring_base_q[MRM_AXI_ADDR_W-1:DATA_W] <= wr_data;
      end
      if (wr_word == W_RING_SIZE) begin
        ring_size_q <= wr_data[RING_IDX_W-1:0];
        ring_rd_q   <= {RING_IDX_W{1'b0}};
      end
      if (wr_word == W_RING_RD) begin
        ring_rd_q <= wr_data[RING_IDX_W-1:0];
      end
    end
  end

  assign reg_ring_base = ring_base_q;
  assign reg_ring_size = ring_size_q;
  assign reg_ring_rd = ring_rd_q;

  // Decode interrupt register writes
  assign irq_clear = (wr_ok && (wr_word == W_IRQ_STATUS)) ? wr_data[MRM_IRQ_W-1:0] :
      {MRM_IRQ_W{1'b0}};
  assign irq_enable_we = wr_ok && (wr_word == W_IRQ_ENABLE);

  mrm_regs_events events (
      .clk                (clk),
      .rst_n              (rst_n),
      .irq_clear          (irq_clear),
      .irq_enable_we      (irq_enable_we),
      .irq_enable_wdata   (wr_data[MRM_IRQ_W-1:0]),
      .irq                (irq),
      .irq_status         (irq_status),
      .irq_enable         (irq_enable),
      .err_valid          (err_valid),
      .err_seq            (err_seq),
      .err_kind           (err_kind),
      .seq_cnt_frames     (seq_cnt_frames),
      .seq_cnt_ignored    (seq_cnt_ignored),
      .seq_cnt_in_job     (seq_cnt_in_job),
      .seq_cnt_missed     (seq_cnt_missed),
      .seq_irq_verdict    (seq_irq_verdict),
      .seq_irq_missed     (seq_irq_missed),
      .dma_irq_rec_written(dma_irq_rec_written),
      .dma_irq_block_done (dma_irq_block_done),
      .dma_irq_err        (dma_irq_err),
      .dma_err_seq        (dma_err_seq),
      .dma_err_kind       (dma_err_kind),
      .ing_sat_inc        (ing_sat_inc),
      .cnt_frames         (cnt_frames),
      .cnt_ignored        (cnt_ignored),
      .cnt_in_job         (cnt_in_job),
      .cnt_missed         (cnt_missed),
      .cnt_records        (cnt_records),
      .cnt_sat            (cnt_sat)
  );

  mrm_regs_commands commands (
      .clk                (clk),
      .rst_n              (rst_n),
      .wr_ok              (wr_ok),
      .wr_word            (wr_word),
      .wr_data            (wr_data),
      .wr_mf_tap          (wr_mf_tap),
      .wr_fp_tpl0         (wr_fp_tpl0),
      .wr_fp_tpl1         (wr_fp_tpl1),
      .wr_key_stage       (wr_key_stage),
      .reg_push           (reg_push),
      .reg_abort          (reg_abort),
      .reg_mf_tap_we      (reg_mf_tap_we),
      .reg_mf_tap_idx     (reg_mf_tap_idx),
      .reg_mf_tap_wdata   (reg_mf_tap_wdata),
      .reg_mf_commit      (reg_mf_commit),
      .reg_fp_tpl_we      (reg_fp_tpl_we),
      .reg_fp_tpl_idx     (reg_fp_tpl_idx),
      .reg_fp_tpl_wdata   (reg_fp_tpl_wdata),
      .reg_fp_commit      (reg_fp_commit),
      .reg_key_stage_we   (reg_key_stage_we),
      .reg_key_stage_idx  (reg_key_stage_idx),
      .reg_key_stage_wdata(reg_key_stage_wdata),
      .reg_key_cmd_we     (reg_key_cmd_we),
      .reg_key_cmd        (reg_key_cmd),
      .reg_ring_clear     (reg_ring_clear)
  );

  // Hold read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_word_q <= {WORD_W{1'b0}};
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_held_q <= 1'b1;
      ar_word_q <= s_axil_araddr[MRM_REG_ADDR_W-1:BYTE_OFFSET_W];
    end else if (rd_go) begin
      ar_held_q <= 1'b0;
    end
  end

  assign tap_idx = ar_word_q[TAP_IDX_W-1:0];

  // Select read data
  always @(*) begin
    rd_data  = {DATA_W{1'b0}};
    rd_error = 1'b0;
    if (ar_word_q[WORD_W-1:DESC_IDX_W] == G_DESC) begin
      rd_data = desc_q[ar_word_q[DESC_IDX_W-1:0]];
    end else if (ar_word_q[WORD_W-1:TAP_IDX_W] == G_MF_TAP) begin
      rd_data = {{TAP_PAD_W{1'b0}}, mf_taps[MRM_TAP_W*tap_idx+:MRM_TAP_W]};
    end else if (ar_word_q[WORD_W-1:TPL_IDX_W] == G_FP_TPL0) begin
      rd_data = {{TAP_PAD_W{1'b0}}, fp_tpl[MRM_TAP_W*{1'b0, tap_idx[TPL_IDX_W-1:0]}+:MRM_TAP_W]};
    end else if (ar_word_q[WORD_W-1:TPL_IDX_W] == G_FP_TPL1) begin
      rd_data = {{TAP_PAD_W{1'b0}}, fp_tpl[MRM_TAP_W*{1'b1, tap_idx[TPL_IDX_W-1:0]}+:MRM_TAP_W]};
    end else if (ar_word_q[WORD_W-1:KEY_IDX_W] == G_KEY_STAGE) begin
      rd_data = {DATA_W{1'b0}};
    end else begin
      case (ar_word_q)
        W_ID: rd_data = MRM_ID_VALUE;
        W_CONFIG: rd_data = CONFIG_VALUE;
        W_CTRL: rd_data = {DATA_W{1'b0}};
        W_STATUS:
        rd_data = {
          {STATUS_PAD_W{1'b0}},
          fp_pending,
          mf_pending,
          sts_busy,
          dma_busy,
          seq_running,
          seq_armed,
          seq_queue_count
        };
        W_IRQ_STATUS: rd_data = {{IRQ_PAD_W{1'b0}}, irq_status};
        W_IRQ_ENABLE: rd_data = {{IRQ_PAD_W{1'b0}}, irq_enable};
        W_DMA_ERR: rd_data = {{ERR_PAD_W{1'b0}}, err_kind, err_valid, err_seq};
        W_CNT_FRAMES: rd_data = cnt_frames;
        W_CNT_IGNORED: rd_data = cnt_ignored;
        W_CNT_IN_JOB: rd_data = cnt_in_job;
        W_CNT_MISSED: rd_data = cnt_missed;
        W_CNT_RECORDS: rd_data = cnt_records;
        W_CNT_SAT: rd_data = cnt_sat;
        W_DESC_PUSH: rd_data = {DATA_W{1'b0}};
        W_QUEUE: rd_data = {seq_next_seq, {QUEUE_PAD_W{1'b0}}, seq_queue_count};
        W_RING_BASE_LO: rd_data = ring_base_q[DATA_W-1:0];
        W_RING_BASE_HI: rd_data = ring_base_q[MRM_AXI_ADDR_W-1:DATA_W];
        W_RING_SIZE: rd_data = {{RING_PAD_W{1'b0}}, ring_size_q};
        W_RING_WR: rd_data = {{RING_PAD_W{1'b0}}, dma_ring_wr};
        W_RING_RD: rd_data = {{RING_PAD_W{1'b0}}, ring_rd_q};
        W_MF_COMMIT:
        rd_data = {{COMMIT_PAD_W{1'b0}}, mf_building, mf_pending, mf_gen_committed, mf_gen_active};
        W_FP_COMMIT:
        rd_data = {{COMMIT_PAD_W{1'b0}}, fp_building, fp_pending, fp_gen_committed, fp_gen_active};
        W_KEY_CMD: rd_data = {DATA_W{1'b0}};
        W_KEY_STATUS: rd_data = {{KEY_STATUS_PAD_W{1'b0}}, sts_busy, sts_exhausted, sts_loaded};
        default: rd_error = 1'b1;
      endcase
    end
  end

  // Read response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= {DATA_W{1'b0}};
      r_resp_q  <= MRM_RESP_OKAY;
    end else if (rd_go) begin
      r_valid_q <= 1'b1;
      r_data_q  <= rd_data;
      r_resp_q  <= rd_error ? MRM_RESP_SLVERR : MRM_RESP_OKAY;
    end else if (s_axil_rready) begin
      r_valid_q <= 1'b0;
    end
  end

endmodule
