// Marmande-UWB shared definitions
//
// Included inside module bodies, so it carries no include guard. Every
// module that includes it gets its own copy of these localparams.

// Sample path widths
localparam integer MRM_ADC_W = 8;
localparam integer MRM_ING_W = 9;
localparam integer MRM_ROT_W = 10;
localparam integer MRM_MF_W = 12;
localparam integer MRM_MF_MAX = 2047;
localparam integer MRM_MF_ACC_W = 22;
localparam integer MRM_TAP_W = 8;
localparam integer MRM_TAPS = 16;
localparam integer MRM_MF_GROUP_TAPS = 4;
localparam integer MRM_MF_WORD_W = MRM_TAP_W + 2;
localparam integer MRM_MF_TAP_SUM_W = MRM_TAP_W + 5;
localparam integer MRM_CIR_W = 26;
localparam integer MRM_IDX_W = 20;
localparam integer MRM_TS_W = 48;
localparam integer MRM_NCO_W = 32;
localparam integer MRM_TRIG_W = 9;
localparam integer MRM_TRIG_ADDR_W = 10;
localparam integer MRM_ENERGY_W = 32;
localparam integer MRM_PE_W = 16;
localparam integer MRM_BLK_W = 20;
localparam integer MRM_LAG_W = 11;
localparam integer MRM_Q6_W = 18;
localparam integer MRM_Q10_W = 22;
localparam integer MRM_Q6_BITS = 6;
localparam integer MRM_Q10_BITS = 10;
localparam integer MRM_SEQ_W = 16;
localparam integer MRM_CHECKED_W = 16;
localparam integer MRM_GEN_W = 4;

// First-path widths
localparam integer MRM_FP_AMP_W = 18;
localparam integer MRM_FP_ENERGY_W = 36;
localparam integer MRM_FP_SUM_W = 44;
localparam integer MRM_FP_FRAC_W = 12;
localparam integer MRM_FP_TPL_W = 8;
localparam integer MRM_FP_TABLE_W = 12;
localparam integer MRM_FP_TABLE_ADDR_W = 7;
localparam integer MRM_FP_DA_W = 28;

// Widest add in one pipeline stage
localparam integer MRM_ADD_W = 26;

// Sizes
localparam integer MRM_CHK_LAGS = 64;
localparam integer MRM_CHK_LANES = 16;
localparam integer MRM_BLOCKS = 64;
localparam integer MRM_QUEUE_DEPTH = 4;
localparam integer MRM_KEY_SLOTS = 8;
localparam integer MRM_FIT_TAPS = 8;
localparam integer MRM_DELAY_SAMPLES = 1280;

// Lags that fp takes from a CIR row per cycle. A row lasts LANES / MRM_FP_PAR
// cycles in fp, so the correlator spaces its write-back rows at least that far.
localparam integer MRM_FP_PAR = 4;
localparam integer MRM_ZEROIZE_BOUND = 16;

// Position accumulator, Q.30 samples
localparam integer MRM_FRAC_W = 30;
localparam integer MRM_POS_W = 50;
localparam integer MRM_DRIFT_MAX = 42950;

// Descriptor of 32 words of 32 bits. Field LSBs are bit positions in the
// packed descriptor (word * 32 + bit).
localparam integer MRM_DESC_WORDS = 32;
localparam integer MRM_DESC_W = 1024;

localparam integer MRM_D_SPACING_LSB = 0;
localparam integer MRM_D_SPACING_W = 2;
localparam integer MRM_D_NSEG_LSB = 2;
localparam integer MRM_D_NSEG_W = 2;
localparam integer MRM_D_SLOT_LSB = 4;
localparam integer MRM_D_SLOT_W = 3;
localparam integer MRM_D_PLACE_LSB = 7;
localparam integer MRM_D_SNAP_EN_LSB = 8;
localparam integer MRM_D_MET_EN_LSB = 9;
localparam integer MRM_D_DC_EN_LSB = 10;
localparam integer MRM_D_EARLY_EN_LSB = 11;
localparam integer MRM_D_DC_LOG2_LSB = 12;
localparam integer MRM_D_DC_LOG2_W = 4;
localparam integer MRM_D_MF_SHIFT_LSB = 16;
localparam integer MRM_D_MF_SHIFT_W = 4;
localparam integer MRM_D_FP_SHIFT_LSB = 20;
localparam integer MRM_D_FP_SHIFT_W = 4;
localparam integer MRM_D_NF_LOG2_LSB = 24;
localparam integer MRM_D_NF_LOG2_W = 4;

localparam integer MRM_D_WINDOW_LSB = 32;
localparam integer MRM_D_WINDOW_W = 11;
localparam integer MRM_D_STS_OFFSET_LSB = 48;
localparam integer MRM_D_STS_OFFSET_W = 16;

localparam integer MRM_D_SEG_LEN0_LSB = 64;
localparam integer MRM_D_SEG_LEN1_LSB = 80;
localparam integer MRM_D_SEG_LEN2_LSB = 96;
localparam integer MRM_D_SEG_LEN3_LSB = 112;
localparam integer MRM_D_SEG_LEN_W = 13;

localparam integer MRM_D_GAP0_LSB = 128;
localparam integer MRM_D_GAP1_LSB = 144;
localparam integer MRM_D_GAP2_LSB = 160;
localparam integer MRM_D_GAP_W = 16;
localparam integer MRM_D_TAG_LSB = 176;
localparam integer MRM_D_TAG_W = 16;

localparam integer MRM_D_DRIFT_LSB = 192;
localparam integer MRM_D_DRIFT_W = 32;
localparam integer MRM_D_NCO_INC_LSB = 224;
localparam integer MRM_D_NCO_INC_W = 32;
localparam integer MRM_D_NCO_PHASE0_LSB = 256;
localparam integer MRM_D_NCO_PHASE0_W = 32;

// Seed words 9..12; word 9 holds counter bytes 0..3, byte 0 in bits 31:24
localparam integer MRM_D_SEED_LSB = 288;
localparam integer MRM_D_SEED_W = 128;

localparam integer MRM_D_EARLIEST_LSB = 416;

localparam integer MRM_D_THR_FACTOR_LSB = 480;
localparam integer MRM_D_THR_FACTOR_W = 8;
localparam integer MRM_D_SB_SPAN_LSB = 488;
localparam integer MRM_D_SB_SPAN_W = 10;
localparam integer MRM_D_PK_LOG2_LSB = 498;
localparam integer MRM_D_PK_LOG2_W = 4;
localparam integer MRM_D_THR_MIN_LSB = 512;

localparam integer MRM_D_PLACE_LAG_LSB = 544;
localparam integer MRM_D_PLACE_LAG_W = 11;
localparam integer MRM_D_PRE_OFFSET_LSB = 560;
localparam integer MRM_D_PRE_OFFSET_W = 6;
localparam integer MRM_D_EARLY_SPAN_LSB = 568;
localparam integer MRM_D_EARLY_SPAN_W = 6;

localparam integer MRM_D_OVR_THR_LSB = 576;
localparam integer MRM_D_OVR_THR_W = 16;
localparam integer MRM_D_OVR_MAX_LSB = 592;
localparam integer MRM_D_OVR_MAX_W = 16;

localparam integer MRM_D_COH_THR_LSB = 608;
localparam integer MRM_D_COH_THR_W = 8;
localparam integer MRM_D_PHA_TOL_LSB = 616;
localparam integer MRM_D_PHA_TOL_W = 2;
localparam integer MRM_D_PHA_MIN_LSB = 624;
localparam integer MRM_D_PHA_MIN_W = 7;

localparam integer MRM_D_E_FLOOR_LSB = 640;
localparam integer MRM_D_E_FLOOR_W = 32;

localparam integer MRM_D_DISP_HI_LSB = 672;
localparam integer MRM_D_DISP_HI_W = 8;
localparam integer MRM_D_DISP_LO_LSB = 680;
localparam integer MRM_D_DISP_LO_W = 8;
localparam integer MRM_D_DISP_MAX_LSB = 688;
localparam integer MRM_D_DISP_MAX_W = 7;
localparam integer MRM_D_EARLY_THR_LSB = 696;
localparam integer MRM_D_EARLY_THR_W = 8;

localparam integer MRM_D_SNAP_ADDR_LSB = 704;
localparam integer MRM_D_MET_ADDR_LSB = 768;
localparam integer MRM_D_E_NOISE_LSB = 832;
localparam integer MRM_D_E_NOISE_W = 32;

// Span check fields, words 14 and 27..31
localparam integer MRM_D_NARROW_MIN_LSB = 464;
localparam integer MRM_D_NARROW_MIN_W = 12;
localparam integer MRM_D_NARROW_FRAC_LSB = 476;
localparam integer MRM_D_NARROW_FRAC_W = 4;
localparam integer MRM_D_EXPL0_LSB = 864;
localparam integer MRM_D_EXPL_PRE_LSB = 944;
localparam integer MRM_D_EXPL_W = 16;
localparam integer MRM_D_SPAN_EN_LSB = 960;
localparam integer MRM_D_CHK_SPAN_LSB = 961;
localparam integer MRM_D_CHK_SPAN_W = 3;
localparam integer MRM_D_ALIAS_DEPTH_LSB = 964;
localparam integer MRM_D_ALIAS_DEPTH_W = 4;
localparam integer MRM_D_PRE_SPAN_LSB = 968;
localparam integer MRM_D_PRE_SPAN_W = 4;
localparam integer MRM_D_PRE_SCALE_LSB = 972;
localparam integer MRM_D_PRE_SCALE_W = 4;
localparam integer MRM_D_UEX_REL_LSB = 976;
localparam integer MRM_D_UEX_REL_W = 8;
localparam integer MRM_D_UEX_GAIN_LSB = 984;
localparam integer MRM_D_UEX_GAIN_W = 8;
localparam integer MRM_D_UEX_THR_LSB = 992;
localparam integer MRM_D_UEX_THR_W = 16;
localparam integer MRM_D_COH_MIN_LSB = 1008;
localparam integer MRM_D_COH_MIN_W = 12;
localparam integer MRM_D_SLF_FRAC_LSB = 1020;
localparam integer MRM_D_SLF_FRAC_W = 4;

// Spacing codes
localparam [1:0] MRM_SPACING_4 = 2'd0;
localparam [1:0] MRM_SPACING_8 = 2'd1;
localparam [1:0] MRM_SPACING_16 = 2'd2;

// Record status codes
localparam integer MRM_STATUS_W = 8;
localparam [7:0] MRM_ST_OK = 8'd0;
localparam [7:0] MRM_ST_INVALID = 8'd1;
localparam [7:0] MRM_ST_KEY = 8'd2;
localparam [7:0] MRM_ST_ZEROIZED = 8'd3;
localparam [7:0] MRM_ST_SAMPLE_GAP = 8'd4;
localparam [7:0] MRM_ST_OVERRUN = 8'd5;
localparam [7:0] MRM_ST_NO_PATH = 8'd6;
localparam [7:0] MRM_ST_ABORTED = 8'd7;

// Reject reason bits
localparam integer MRM_REASON_W = 10;
localparam integer MRM_CHK_REASON_W = 6;
localparam integer MRM_RSN_COHERENCE = 0;
localparam integer MRM_RSN_PHASE = 1;
localparam integer MRM_RSN_DISPERSION = 2;
localparam integer MRM_RSN_EARLY = 3;
localparam integer MRM_RSN_OVER_ENERGY = 4;
localparam integer MRM_RSN_OUTSIDE = 5;
localparam integer MRM_RSN_NO_PATH = 6;
localparam integer MRM_RSN_SPAN = 7;
localparam integer MRM_RSN_PRE = 8;
localparam integer MRM_RSN_WEAK = 9;
localparam integer MRM_SPAN_REASON_W = 3;

// Record, 8 beats of 64 bits
localparam integer MRM_REC_BEATS = 8;
localparam integer MRM_REC_W = 512;
localparam integer MRM_R_SEQ_LSB = 0;
localparam integer MRM_R_STATUS_LSB = 16;
localparam integer MRM_R_PASS_LSB = 24;
localparam integer MRM_R_REASON_LSB = 32;
localparam integer MRM_R_TAG_LSB = 48;
localparam integer MRM_R_FRAME_TS_LSB = 64;
localparam integer MRM_R_STROBES_LSB = 112;
localparam integer MRM_R_TS_Q6_LSB = 128;
localparam integer MRM_R_FP_Q6_LSB = 192;
localparam integer MRM_R_RESID_Q6_LSB = 224;
localparam integer MRM_R_PEAK_LAG_LSB = 240;
localparam integer MRM_R_FLOOR_LSB = 256;
localparam integer MRM_R_THRESHOLD_LSB = 288;
localparam integer MRM_R_E_FP_LSB = 320;
localparam integer MRM_R_EARLY_SUM_LSB = 352;
localparam integer MRM_R_N_CHECKED_LSB = 384;
localparam integer MRM_R_AGREE_LSB = 400;
localparam integer MRM_R_DISP_CNT_LSB = 408;
localparam integer MRM_R_OVR_CNT_LSB = 416;
localparam integer MRM_R_SAT_CNT_LSB = 432;
localparam integer MRM_R_T_I_LSB = 448;
localparam integer MRM_R_T_Q_LSB = 480;

// Pulse event, sched to corr and chk
localparam integer MRM_EV_W = 52;
localparam integer MRM_EV_PULSE_LSB = 0;
localparam integer MRM_EV_PULSE_W = 14;
localparam integer MRM_EV_POS_LSB = 14;
localparam integer MRM_EV_NEG_LSB = 34;
localparam integer MRM_EV_SEG_LSB = 35;
localparam integer MRM_EV_BLOCK_LSB = 37;
localparam integer MRM_EV_BLOCK_W = 6;
localparam integer MRM_EV_CIR_LSB = 43;
localparam integer MRM_EV_CIR_FIRST_LSB = 44;
localparam integer MRM_EV_CHECKED_LSB = 45;
localparam integer MRM_EV_CHK_FIRST_LSB = 46;
localparam integer MRM_EV_BLOCK_LAST_LSB = 47;
localparam integer MRM_EV_SEG1_LAST_LSB = 48;
localparam integer MRM_EV_LAST_LSB = 49;
localparam integer MRM_EV_SEG_FIRST_LSB = 50;

// Interrupt bits
localparam integer MRM_IRQ_W = 5;
localparam integer MRM_IRQ_REC_WRITTEN = 0;
localparam integer MRM_IRQ_VERDICT = 1;
localparam integer MRM_IRQ_DMA_ERR = 2;
localparam integer MRM_IRQ_MISSED = 3;
localparam integer MRM_IRQ_BLOCK_DONE = 4;

// Register offsets, bytes
localparam integer MRM_REG_ADDR_W = 12;
localparam [11:0] MRM_A_ID = 12'h000;
localparam [11:0] MRM_A_CONFIG = 12'h004;
localparam [11:0] MRM_A_CTRL = 12'h008;
localparam [11:0] MRM_A_STATUS = 12'h00C;
localparam [11:0] MRM_A_IRQ_STATUS = 12'h010;
localparam [11:0] MRM_A_IRQ_ENABLE = 12'h014;
localparam [11:0] MRM_A_DMA_ERR = 12'h018;
localparam [11:0] MRM_A_CNT_FRAMES = 12'h020;
localparam [11:0] MRM_A_CNT_IGNORED = 12'h024;
localparam [11:0] MRM_A_CNT_IN_JOB = 12'h028;
localparam [11:0] MRM_A_CNT_MISSED = 12'h02C;
localparam [11:0] MRM_A_CNT_RECORDS = 12'h030;
localparam [11:0] MRM_A_CNT_SAT = 12'h034;
localparam [11:0] MRM_A_DESC_PUSH = 12'h040;
localparam [11:0] MRM_A_QUEUE = 12'h044;
localparam [11:0] MRM_A_DESC0 = 12'h080;
localparam [11:0] MRM_A_RING_BASE_LO = 12'h100;
localparam [11:0] MRM_A_RING_BASE_HI = 12'h104;
localparam [11:0] MRM_A_RING_SIZE = 12'h108;
localparam [11:0] MRM_A_RING_WR = 12'h10C;
localparam [11:0] MRM_A_RING_RD = 12'h110;
localparam [11:0] MRM_A_MF_TAP0 = 12'h200;
localparam [11:0] MRM_A_MF_COMMIT = 12'h240;
localparam [11:0] MRM_A_FP_TPL0 = 12'h280;
localparam [11:0] MRM_A_FP_TPL1 = 12'h2A0;
localparam [11:0] MRM_A_FP_COMMIT = 12'h2C0;
localparam [11:0] MRM_A_KEY_STAGE0 = 12'h300;
localparam [11:0] MRM_A_KEY_CMD = 12'h310;
localparam [11:0] MRM_A_KEY_STATUS = 12'h314;

localparam [31:0] MRM_ID_VALUE = 32'h4D52_4D01;

// Job queue, records and DMA
localparam integer MRM_QUEUE_COUNT_W = 3;
localparam integer MRM_STROBES_W = 16;
localparam integer MRM_SAT_CNT_W = 16;
localparam integer MRM_RESID_W = 16;
localparam integer MRM_TALLY_W = 7;
localparam integer MRM_RING_IDX_W = 16;
localparam integer MRM_DMA_KIND_W = 2;
localparam integer MRM_DMA_BEATS_W = 11;
localparam integer MRM_MET_BEATS = 128;
localparam integer MRM_MET_IDX_W = 8;
localparam integer MRM_MET_SPAN_BEATS_MAX = 16;
localparam integer MRM_MET_SPAN_BEATS_W = 5;

// Register port
localparam integer MRM_REG_W = 32;
localparam integer MRM_COUNTER_W = 32;
localparam integer MRM_SAT_INC_W = 2;
localparam integer MRM_TABLE_IDX_W = 4;
localparam integer MRM_KEY_CMD_W = 11;
localparam integer MRM_KEY_STAGE_IDX_W = 2;

// AXI
localparam integer MRM_AXI_ADDR_W = 64;
localparam integer MRM_AXI_DATA_W = 64;
localparam integer MRM_AXI_ID_W = 4;
localparam integer MRM_AXI_MAX_BURST = 16;
localparam integer MRM_AXI_MAX_OUTSTANDING = 4;
localparam [1:0] MRM_RESP_OKAY = 2'b00;
localparam [1:0] MRM_RESP_SLVERR = 2'b10;
