// Keystream unit definitions

// AES-128
localparam integer STS_BLOCK_W = 128;
localparam integer STS_KEY_W = 128;
localparam integer STS_WORD_W = 32;
localparam integer STS_ROUND_W = 4;

// Counter and high-water mark, 129 bits in slices of at most 26 bits
localparam integer STS_MARK_W = 129;
localparam integer STS_SLICE_W = 26;
localparam integer STS_SLICES = 5;
localparam integer STS_SLICE_IDX_W = 3;

// Blocks per job, NB = ceil(Np / 128) with Np up to 16,384
localparam integer STS_PULSE_SUM_W = 15;
localparam integer STS_NB_W = 8;
localparam integer STS_PULSES_PER_BLOCK_LOG2 = 7;

// KEY_CMD fields
localparam integer STS_CMD_W = 11;
localparam integer STS_STAGE_IDX_W = 2;
localparam integer STS_CMD_SLOT_LSB = 0;
localparam integer STS_CMD_SLOT_W = 3;
localparam integer STS_CMD_COMMIT = 8;
localparam integer STS_CMD_ZEROIZE = 9;
localparam integer STS_CMD_ZEROIZE_ALL = 10;

