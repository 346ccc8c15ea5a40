"""Descriptor, record and register layout."""

# Register offsets
A_ID = 0x000
A_CONFIG = 0x004
A_CTRL = 0x008
A_STATUS = 0x00C
A_IRQ_STATUS = 0x010
A_IRQ_ENABLE = 0x014
A_DMA_ERR = 0x018
A_CNT_FRAMES = 0x020
A_CNT_IGNORED = 0x024
A_CNT_IN_JOB = 0x028
A_CNT_MISSED = 0x02C
A_CNT_RECORDS = 0x030
A_CNT_SAT = 0x034
A_DESC_PUSH = 0x040
A_QUEUE = 0x044
A_DESC0 = 0x080
A_RING_BASE_LO = 0x100
A_RING_BASE_HI = 0x104
A_RING_SIZE = 0x108
A_RING_WR = 0x10C
A_RING_RD = 0x110
A_MF_TAP0 = 0x200
A_MF_COMMIT = 0x240
A_FP_TPL0 = 0x280
A_FP_TPL1 = 0x2A0
A_FP_COMMIT = 0x2C0
A_KEY_STAGE0 = 0x300
A_KEY_CMD = 0x310
A_KEY_STATUS = 0x314

ID_VALUE = 0x4D524D01

STATUS_ARMED = 1 << 3
STATUS_RUNNING = 1 << 4

# Status codes
ST_OK = 0
ST_INVALID = 1
ST_KEY = 2
ST_ZEROIZED = 3
ST_SAMPLE_GAP = 4
ST_OVERRUN = 5
ST_NO_PATH = 6
ST_ABORTED = 7

# Reason bits
RSN_COHERENCE = 0
RSN_PHASE = 1
RSN_DISPERSION = 2
RSN_EARLY = 3
RSN_OVER_ENERGY = 4
RSN_OUTSIDE = 5
RSN_NO_PATH = 6
RSN_SPAN = 7
RSN_PRE = 8
RSN_WEAK = 9

# Interrupt bits
IRQ_REC_WRITTEN = 0
IRQ_VERDICT = 1
IRQ_DMA_ERR = 2
IRQ_MISSED = 3
IRQ_BLOCK_DONE = 4

# Descriptor fields: name -> (word, lsb, width, signed)
DESC_FIELDS = {
    "SPACING": (0, 0, 2, False),
    "NSEG": (0, 2, 2, False),
    "SLOT": (0, 4, 3, False),
    "PLACE": (0, 7, 1, False),
    "SNAP_EN": (0, 8, 1, False),
    "MET_EN": (0, 9, 1, False),
    "DC_EN": (0, 10, 1, False),
    "EARLY_EN": (0, 11, 1, False),
    "DC_LOG2": (0, 12, 4, False),
    "MF_SHIFT": (0, 16, 4, False),
    "FP_SHIFT": (0, 20, 4, False),
    "NF_LOG2": (0, 24, 4, False),
    "WINDOW": (1, 0, 11, False),
    "STS_OFFSET": (1, 16, 16, False),
    "SEG_LEN0": (2, 0, 13, False),
    "SEG_LEN1": (2, 16, 13, False),
    "SEG_LEN2": (3, 0, 13, False),
    "SEG_LEN3": (3, 16, 13, False),
    "GAP0": (4, 0, 16, False),
    "GAP1": (4, 16, 16, False),
    "GAP2": (5, 0, 16, False),
    "TAG": (5, 16, 16, False),
    "DRIFT": (6, 0, 32, True),
    "NCO_INC": (7, 0, 32, True),
    "NCO_PHASE0": (8, 0, 32, False),
    "THR_FACTOR": (15, 0, 8, False),
    "SB_SPAN": (15, 8, 10, False),
    "PK_LOG2": (15, 18, 4, False),
    "THR_MIN": (16, 0, 32, False),
    "PLACE_LAG": (17, 0, 11, False),
    "PRE_OFFSET": (17, 16, 6, False),
    "EARLY_SPAN": (17, 24, 6, False),
    "OVR_THR": (18, 0, 16, False),
    "OVR_MAX": (18, 16, 16, False),
    "COH_THR": (19, 0, 8, False),
    "PHA_TOL": (19, 8, 2, False),
    "PHA_MIN": (19, 16, 7, False),
    "E_FLOOR": (20, 0, 32, False),
    "DISP_HI": (21, 0, 8, False),
    "DISP_LO": (21, 8, 8, False),
    "DISP_MAX": (21, 16, 7, False),
    "EARLY_THR": (21, 24, 8, False),
    "E_NOISE": (26, 0, 32, False),
    "EXPL_0": (27, 0, 16, False),
    "EXPL_1": (27, 16, 16, False),
    "EXPL_2": (28, 0, 16, False),
    "EXPL_3": (28, 16, 16, False),
    "EXPL_4": (29, 0, 16, False),
    "EXPL_PRE": (29, 16, 16, False),
    "SPAN_EN": (30, 0, 1, False),
    "CHK_SPAN": (30, 1, 3, False),
    "ALIAS_DEPTH": (30, 4, 4, False),
    "PRE_SPAN": (30, 8, 4, False),
    "PRE_SCALE": (30, 12, 4, False),
    "UEX_REL": (30, 16, 8, False),
    "UEX_GAIN": (30, 24, 8, False),
    "UEX_THR": (31, 0, 16, False),
    "COH_MIN": (31, 16, 12, False),
    "SLF_FRAC": (31, 28, 4, False),
    "NARROW_MIN": (14, 16, 12, False),
    "NARROW_FRAC": (14, 28, 4, False),
}

# Span test limits
CHK_SPAN_MAX = 4
PRE_SPAN_MAX = 10
ALIAS_DEPTH_MAX = 8
EXPL_SHIFT_MAX = 21
COH_SHIFT_MAX = 24
# Least THR_FACTOR of an inline span job, so THR is never below FLOOR and every
# term of TAIL is positive
THR_FACTOR_SPAN_MIN = 16

# Matched-filter taps that may be nonzero with SPAN_EN set
MF_REACH = (6, 9)

# Multi-word fields
WIDE_FIELDS = {
    "SEED": (9, 4),
    "EARLIEST": (13, 2),
    "SNAP_ADDR": (22, 2),
    "MET_ADDR": (24, 2),
}


def pack_desc(desc):
    """Pack a field dictionary into 32 descriptor words."""
    words = [0] * 32
    for name, (word, lsb, width, _) in DESC_FIELDS.items():
        value = desc.get(name, 0) & ((1 << width) - 1)
        words[word] |= value << lsb
    seed = desc.get("SEED", 0)
    for k in range(4):
        words[9 + k] = (seed >> (96 - 32 * k)) & 0xFFFFFFFF
    earliest = desc.get("EARLIEST", 0)
    words[13] = earliest & 0xFFFFFFFF
    words[14] |= (earliest >> 32) & 0xFFFF
    for name, base in (("SNAP_ADDR", 22), ("MET_ADDR", 24)):
        addr = desc.get(name, 0)
        words[base] = addr & 0xFFFFFFFF
        words[base + 1] = (addr >> 32) & 0xFFFFFFFF
    return words


def unpack_desc(words):
    """Unpack 32 descriptor words into a field dictionary."""
    desc = {}
    for name, (word, lsb, width, signed) in DESC_FIELDS.items():
        value = (words[word] >> lsb) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        desc[name] = value
    desc["SEED"] = (words[9] << 96) | (words[10] << 64) | (words[11] << 32) | words[12]
    desc["EARLIEST"] = words[13] | ((words[14] & 0xFFFF) << 32)
    desc["SNAP_ADDR"] = words[22] | (words[23] << 32)
    desc["MET_ADDR"] = words[24] | (words[25] << 32)
    return desc


def seg_lengths(desc):
    nseg = desc["NSEG"] + 1
    return [desc["SEG_LEN%d" % k] for k in range(nseg)]


def spacing_samples(desc):
    return 8 << desc["SPACING"]


def span_checked(desc):
    """Checked pulses N of a descriptor."""
    lengths = seg_lengths(desc)
    return sum(lengths[1:]) if desc["PLACE"] else sum(lengths)


def depth_limit(desc):
    """Largest ALIAS_DEPTH for the job: 8, and 2 D at most N / 8."""
    return min(ALIAS_DEPTH_MAX, span_checked(desc) // 16)


def validate_span(desc, verify_build=False, taps=None):
    """Rules of the span test fields, which apply only with SPAN_EN set."""
    if not desc.get("SPAN_EN"):
        return True
    if desc["CHK_SPAN"] > CHK_SPAN_MAX or desc["PRE_SPAN"] > PRE_SPAN_MAX:
        return False
    if desc["PRE_SPAN"] > desc["PRE_OFFSET"]:
        return False
    if desc["UEX_THR"] == 0 or (desc["PRE_SPAN"] and desc["PRE_SCALE"] == 0):
        return False
    for name in ("EXPL_0", "EXPL_1", "EXPL_2", "EXPL_3", "EXPL_4", "EXPL_PRE", "UEX_THR"):
        if desc[name] >> 11 > EXPL_SHIFT_MAX:
            return False
    if desc["COH_MIN"] >> 7 > COH_SHIFT_MAX or desc.get("NARROW_MIN", 0) >> 7 > COH_SHIFT_MAX:
        return False
    if desc.get("NARROW_FRAC", 0) and desc.get("NARROW_MIN", 0) == 0:
        return False
    if verify_build:
        if desc["ALIAS_DEPTH"] or desc["SLF_FRAC"] or desc["COH_MIN"] == 0:
            return False
        if desc.get("NARROW_FRAC", 0):
            return False
    elif desc["ALIAS_DEPTH"] > depth_limit(desc) or desc["THR_FACTOR"] < THR_FACTOR_SPAN_MIN:
        return False
    if taps is not None:
        low, high = MF_REACH
        if any(t for k, t in enumerate(taps) if not low <= k <= high):
            return False
    return True


def validate(desc, verify_build=False, taps=None):
    """Return True when the descriptor passes every validation rule.

    taps, when given, are the committed MF taps that the job will run with.
    """
    if not validate_span(desc, verify_build, taps):
        return False
    if desc["SPACING"] == 3:
        return False
    for length in seg_lengths(desc):
        if length < 64 or length > 4096:
            return False
    window = desc["WINDOW"]
    chips = 4 << desc["SPACING"]
    if window % 128 or window < 256 or window > 1024 or window > 128 * chips:
        return False
    if desc["DRIFT"] < -42950 or desc["DRIFT"] > 42950:
        return False
    if desc["DC_EN"]:
        if desc["DC_LOG2"] < 4 or desc["DC_LOG2"] > 10:
            return False
        if desc["STS_OFFSET"] < (1 << desc["DC_LOG2"]) + 16:
            return False
    elif desc["STS_OFFSET"] < 16:
        return False
    if desc["MF_SHIFT"] > 12 or desc["FP_SHIFT"] > 10:
        return False
    if desc["NF_LOG2"] < 3 or desc["NF_LOG2"] > 8:
        return False
    if desc["EARLY_SPAN"] > desc["PRE_OFFSET"]:
        return False
    if desc["PLACE"] == 0:
        if desc["PLACE_LAG"] < desc["PRE_OFFSET"]:
            return False
        if desc["PLACE_LAG"] - desc["PRE_OFFSET"] + 64 > window:
            return False
    elif desc["NSEG"] == 0 or verify_build:
        return False
    if desc["SNAP_EN"] and desc["SNAP_ADDR"] % 8:
        return False
    if desc["MET_EN"] and desc["MET_ADDR"] % 8:
        return False
    return True


def _field(value, width):
    return value & ((1 << width) - 1)


def pack_record(rec):
    """Pack a record dictionary into eight 64-bit beats."""
    beats = [0] * 8
    beats[0] = (_field(rec.get("SEQ", 0), 16)
                | _field(rec.get("STATUS", 0), 8) << 16
                | _field(rec.get("PASS", 0), 1) << 24
                | _field(rec.get("REASON", 0), 10) << 32
                | _field(rec.get("TAG", 0), 16) << 48)
    beats[1] = _field(rec.get("FRAME_TS", 0), 48) | _field(min(rec.get("STROBES", 0), 0xFFFF), 16) << 48
    beats[2] = _field(rec.get("TS_Q6", 0), 64)
    beats[3] = (_field(rec.get("FP_Q6", 0), 32)
                | _field(rec.get("RESID_Q6", 0), 16) << 32
                | _field(rec.get("PEAK_LAG", 0), 16) << 48)
    beats[4] = _field(rec.get("FLOOR", 0), 32) | _field(rec.get("THR", 0), 32) << 32
    beats[5] = _field(rec.get("E_F", 0), 32) | _field(min(rec.get("EARLY", 0), 0xFFFFFFFF), 32) << 32
    beats[6] = (_field(rec.get("N", 0), 16)
                | _field(rec.get("AGREE", 0), 7) << 16
                | _field(rec.get("DISP_CNT", 0), 7) << 24
                | _field(min(rec.get("CNT", 0), 0xFFFF), 16) << 32
                | _field(min(rec.get("SAT_CNT", 0), 0xFFFF), 16) << 48)
    beats[7] = _field(rec.get("T_I", 0), 32) | _field(rec.get("T_Q", 0), 32) << 32
    return beats


def trailer(seq, error, count):
    return _field(seq, 16) | (int(bool(error)) << 16) | (0xA5 << 24) | (_field(count, 32) << 32)
