"""Bit-exact sample path of the inline build."""

import math

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from . import fields as fd

MF_MAX = 2047
AMP_LIMIT = 1 << 17
ENERGY_MAX = (1 << 36) - 1
FIT_BITS = 15
RSN_SPAN = fd.RSN_SPAN
RECIP_BITS = 14
RECIP_FRACTION = 24
AMP_MAX = 32767

# Span test widths and fractions
JITTER_MAX = (1 << 24) - 1
GAIN_FRACTION = 12
REL_FRACTION = 10
REL_FLOOR = 16
ALIAS_BITS = 80
TIMING_BITS = 72
U_BITS = 84
U32 = (1 << 32) - 1
NARROW_FRACTION = 4


def cos_table():
    """Quarter-wave table C[k] = round(255 cos(2 pi k / 1024)), k = 0..256."""
    table = []
    for k in range(257):
        value = 255.0 * math.cos(2.0 * math.pi * k / 1024.0)
        table.append(int(math.floor(value + 0.5)))
    return np.array(table, dtype=np.int64)


COS_TABLE = cos_table()


def key_bytes_from_words(words):
    return b"".join(int(w & 0xFFFFFFFF).to_bytes(4, "big") for w in words)


def keystream_blocks(key, seed, count):
    """AES-128 counter blocks SEED .. SEED + count - 1 under key."""
    counter = (seed % (1 << 128)).to_bytes(16, "big")
    encryptor = Cipher(algorithms.AES(key), modes.CTR(counter)).encryptor()
    return encryptor.update(bytes(16 * count)) + encryptor.finalize()


def polarities(key, seed, npulses):
    """Pulse polarities s_p (+1 for a 0 bit, -1 for a 1 bit)."""
    nblocks = (npulses + 127) // 128
    stream = np.frombuffer(keystream_blocks(key, seed, nblocks), dtype=np.uint8)
    bits = np.unpackbits(stream)[:npulses].astype(np.int64)
    return 1 - 2 * bits


def pulse_positions(desc):
    """Positions t_p, residuals r_p and segment of every pulse."""
    lengths = fd.seg_lengths(desc)
    spacing = fd.spacing_samples(desc)
    rate = (1 << 30) + desc["DRIFT"]
    gaps = [desc["GAP0"], desc["GAP1"], desc["GAP2"]]
    total = sum(lengths)
    steps = np.full(total, spacing * rate, dtype=object)
    segment = np.zeros(total, dtype=np.int64)
    start = 0
    for index, length in enumerate(lengths):
        segment[start:start + length] = index
        if index > 0:
            steps[start] += 2 * gaps[index - 1] * rate
        start += length
    steps[0] = desc["STS_OFFSET"] << 30
    acc = np.cumsum(steps)
    pos = np.array([(a + (1 << 29)) >> 30 for a in acc], dtype=object)
    resid = acc - pos * (1 << 30)
    return pos.astype(np.int64), resid.astype(np.int64), segment


def ingress(x_i, x_q, desc, span_end):
    """DC removal and saturation count over the span."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    last = span_end + 1
    window_i = x_i[:last]
    window_q = x_q[:last]
    saturated = (window_i == -128) | (window_i == 127) | (window_q == -128) | (window_q == 127)
    sat_cnt = int(np.count_nonzero(saturated))
    if desc["DC_EN"]:
        k = desc["DC_LOG2"]
        size = 1 << k
        dc_i = (int(x_i[:size].sum()) + (1 << (k - 1))) >> k
        dc_q = (int(x_q[:size].sum()) + (1 << (k - 1))) >> k
        d_i = x_i - dc_i
        d_q = x_q - dc_q
        d_i[:size] = 0
        d_q[:size] = 0
    else:
        d_i = x_i.copy()
        d_q = x_q.copy()
    return d_i, d_q, sat_cnt


def derotate(d_i, d_q, desc):
    """Rotate by the negative NCO phase with the quarter-wave table."""
    n = np.arange(len(d_i), dtype=np.uint64)
    inc = np.uint64(desc["NCO_INC"] & U32)
    phase0 = np.uint64(desc["NCO_PHASE0"] & U32)
    phase = (phase0 + n * inc) & np.uint64(U32)
    angle = (phase >> np.uint64(22)).astype(np.int64)
    quadrant = angle >> 8
    k = angle & 0xFF
    c_k = COS_TABLE[k]
    c_rev = COS_TABLE[256 - k]
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c_k, -c_rev, -c_k], c_rev)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c_rev, c_k, -c_rev], -c_k)
    r_i = (d_i * cos + d_q * sin + 128) >> 8
    r_q = (d_q * cos - d_i * sin + 128) >> 8
    return r_i, r_q


def matched_filter(r, taps, shift):
    """Causal 16-tap filter with rounding shift and symmetric clamp."""
    acc = np.convolve(np.asarray(r, dtype=np.int64), np.asarray(taps, dtype=np.int64))[:len(r)]
    if shift > 0:
        acc = (acc + (1 << (shift - 1))) >> shift
    return np.clip(acc, -MF_MAX, MF_MAX)


def front_end(x_i, x_q, desc, taps, span_end):
    d_i, d_q, sat_cnt = ingress(x_i, x_q, desc, span_end)
    r_i, r_q = derotate(d_i, d_q, desc)
    y_i = matched_filter(r_i, taps, desc["MF_SHIFT"])
    y_q = matched_filter(r_q, taps, desc["MF_SHIFT"])
    return y_i, y_q, sat_cnt


def correlate(y, pos, pol, lags, chunk=512):
    """CIR[l] = sum of s_p y[t_p + l] for l < lags."""
    windows = np.lib.stride_tricks.sliding_window_view(y, lags)
    cir = np.zeros(lags, dtype=np.int64)
    for start in range(0, len(pos), chunk):
        cir += pol[start:start + chunk] @ windows[pos[start:start + chunk]]
    return cir


def bit_length(value):
    return int(value).bit_length()


def first_path(cir_i, cir_q, desc, tpl0, tpl1):
    """Noise floor, threshold, peak, leading edge and template fit."""
    # Round amplitude, form energy
    shift = desc["FP_SHIFT"]
    rnd = (1 << (shift - 1)) if shift else 0
    a_i = np.clip((cir_i + rnd) >> shift, -AMP_LIMIT, AMP_LIMIT - 1)
    a_q = np.clip((cir_q + rnd) >> shift, -AMP_LIMIT, AMP_LIMIT - 1)
    energy = a_i * a_i + a_q * a_q

    # Find floor, peak and threshold
    nf_log2 = desc["NF_LOG2"]
    floor = int(energy[:1 << nf_log2].sum()) >> nf_log2
    peak = int(np.argmax(energy))
    e_peak = int(energy[peak])
    thr_noise = min((floor * desc["THR_FACTOR"]) >> 4, ENERGY_MAX)
    pk_log2 = desc.get("PK_LOG2", 0)
    thr_peak = e_peak >> pk_log2 if pk_log2 else 0
    thr = max(thr_noise, desc["THR_MIN"], thr_peak)
    result = {"FLOOR": min(floor, U32), "THR": min(thr, U32), "PEAK_LAG": peak,
              "energy": energy, "FLOOR_FULL": floor, "THR_FULL": thr,
              "THR_NOISE": thr_noise, "THR_PEAK": thr_peak}
    if e_peak <= thr:
        result["NO_PATH"] = True
        return result

    # Search back from the peak
    low = max(0, peak - desc["SB_SPAN"])
    above = np.nonzero(energy[low:peak + 1] > thr)[0]
    lead = low + int(above[0])

    # Fit around the first local maximum
    anchor = fit_anchor(energy, lead, peak)
    num, den = fit_sums(energy, anchor, thr, tpl0, tpl1)
    frac = fit_fraction(num, den)
    fp_q10 = 1024 * anchor + frac
    result.update({"NO_PATH": False, "L": lead, "ANCHOR": anchor, "FRAC": frac,
                   "FP_Q10": fp_q10, "FP_Q6": q10_to_q6(fp_q10), "NUM": num, "DEN": den})
    return result


def fit_anchor(energy, lead, peak):
    """Smallest lag from lead to peak whose energy is at least that of the next lag."""
    ahead = np.append(energy[lead + 1:peak + 2], 0)[:peak + 1 - lead]
    return lead + int(np.nonzero(energy[lead:peak + 1] >= ahead)[0][0])


def fit_sums(energy, anchor, thr, tpl0, tpl1):
    """NUM and DEN over the normalized threshold-relative energies around the anchor."""
    window = len(energy)
    u = [int(energy[anchor + k]) - thr if 0 <= anchor + k < window else -thr
         for k in range(-4, 4)]
    used = [abs(u[k]) for k in range(8) if tpl0[k] or tpl1[k]]
    sh = max(0, bit_length(max(used, default=0)) - FIT_BITS)
    v = [wrap16(x >> sh) for x in u]
    num = sum(int(tpl1[k]) * v[k] for k in range(8))
    den = sum(int(tpl0[k]) * v[k] for k in range(8))
    return num, den


def wrap16(value):
    """Low 16 bits as a signed value."""
    return ((value + 0x8000) & 0xFFFF) - 0x8000


def fit_fraction(num, den):
    """1024 NUM / DEN rounded half up in magnitude, within -1024 to 1024."""
    if den <= 0:
        return 0
    q = min((2048 * abs(num) + den) // (2 * den), 1024)
    return q if num >= 0 else -q


def q10_to_q6(value):
    """A value in 1/1024 rounded to 1/64, halves towards plus infinity."""
    return (value + 8) >> 4


def resid_q10(rsum, count):
    """Mean of count residuals in 1/1024 sample, rounded to nearest."""
    return (rsum + count * (1 << 19)) // (count * (1 << 20))


def timestamp_q6(start, fp_q10, resid):
    """TS_Q6 from the STS start sample, FP_Q10 and RESID_Q10, rounded once."""
    return (start * 64 + q10_to_q6(fp_q10 - resid)) % (1 << 64)


def block_index(count):
    """Block of each of count checked pulses in order."""
    q, r = count >> 6, count & 63
    j = np.arange(count)
    split = r * (q + 1)
    if q == 0:
        return j.copy()
    return np.where(j < split, j // (q + 1), r + (j - split) // q)


def checker_accumulate(y_i, y_q, pos, pol, base, ovr_thr):
    """Per-lag T, E, CNT and block sums over 64 lags from base."""
    lags = base + np.arange(64)
    index = pos[:, None] + lags[None, :]
    v_i = pol[:, None] * y_i[index]
    v_q = pol[:, None] * y_q[index]
    pe = (v_i * v_i + v_q * v_q + 128) >> 8
    blocks = block_index(len(pos))
    c_i = np.zeros((64, 64), dtype=np.int64)
    c_q = np.zeros((64, 64), dtype=np.int64)
    np.add.at(c_i, blocks, v_i)
    np.add.at(c_q, blocks, v_q)
    return {
        "T_I": v_i.sum(axis=0), "T_Q": v_q.sum(axis=0),
        "E": pe.sum(axis=0), "CNT": (pe > ovr_thr).sum(axis=0),
        "C_I": c_i, "C_Q": c_q,
    }


def checker_metrics(acc, desc, first, base, count):
    """Metrics, tests and reason bits at the first-path lag."""
    i = first - base
    out = {"REASON": 0, "E_F": 0, "EARLY": 0, "AGREE": 0, "DISP_CNT": 0, "CNT": 0,
           "T_I": 0, "T_Q": 0}
    if i < desc["EARLY_SPAN"] or i > 63:
        out["REASON"] = 1 << fd.RSN_OUTSIDE
        return out
    t_i = int(acc["T_I"][i])
    t_q = int(acc["T_Q"][i])
    e_f = int(acc["E"][i])
    cnt = int(acc["CNT"][i])
    reason = 0

    # Noise correction
    e_noise = desc.get("E_NOISE", 0)
    e_signal = max(e_f - e_noise, 0)

    # Coherence
    if not (e_signal > desc["E_FLOOR"] and t_i * t_i + t_q * t_q >= desc["COH_THR"] * count * e_signal):
        reason |= 1 << fd.RSN_COHERENCE

    # Block phase agreement
    b_t = bit_length(max(abs(t_i), abs(t_q)))
    tsh = max(0, b_t - 15)
    ts_i = t_i >> tsh
    ts_q = t_q >> tsh
    cs_i = acc["C_I"][:, i] >> 4
    cs_q = acc["C_Q"][:, i] >> 4
    z_r = cs_i * ts_i + cs_q * ts_q
    z_i = cs_q * ts_i - cs_i * ts_q
    agree = int(np.count_nonzero((z_r > 0) & (np.abs(z_i) <= (z_r >> desc["PHA_TOL"]))))
    if agree < desc["PHA_MIN"]:
        reason |= 1 << fd.RSN_PHASE

    # Block energy dispersion
    power = cs_i * cs_i + cs_q * cs_q
    mean = int(power.sum()) >> 6
    outlying = (16 * power > mean * desc["DISP_HI"]) | (16 * power < mean * desc["DISP_LO"])
    disp = int(np.count_nonzero(outlying))
    if disp > desc["DISP_MAX"]:
        reason |= 1 << fd.RSN_DISPERSION

    # Early-lag energy
    early = sum(int(acc["E"][i - k]) for k in range(1, desc["EARLY_SPAN"] + 1))
    excess = max(early - desc["EARLY_SPAN"] * e_noise, 0)
    if 16 * excess > desc["EARLY_THR"] * e_signal:
        reason |= 1 << fd.RSN_EARLY

    # Over-energy
    if cnt > desc["OVR_MAX"]:
        reason |= 1 << fd.RSN_OVER_ENERGY

    out.update({"REASON": reason, "E_F": e_f, "EARLY": early, "AGREE": agree,
                "DISP_CNT": disp, "CNT": cnt, "T_I": t_i, "T_Q": t_q})
    return out


def alias_offsets(depth):
    """Pulse offsets m of the alias predictor, depth pulses either side."""
    return [m for m in range(-depth, depth + 1) if m]


def alias_pairs(pos, pol, checked, period, depth):
    """Polarity sums R[j, k] over checked pulses p of s_(p-m_j) * s_(p-m_k).

    The offsets m_j are those of alias_offsets. A pulse p - m takes part only when
    it sits exactly m pulse periods from p, so pairs across a gap or a timing slip
    are left out. R[j, j] is the count of checked pulses with such a partner.
    """
    count = len(pos)
    offsets = alias_offsets(depth)
    signs = np.zeros((len(offsets), count), dtype=np.int64)
    for j, m in enumerate(offsets):
        if m > 0:
            exact = (pos[m:] - pos[:-m]) == m * period
            signs[j, m:] = pol[:-m] * exact
        else:
            exact = (pos[-m:] - pos[:m]) == -m * period
            signs[j, :m] = pol[-m:] * exact
    rows = signs[:, checked]
    return rows @ rows.T


def span_amplitude(cir, shift):
    """Lag amplitude of the first-path unit: CIR >> FP_SHIFT rounded, clamped to 18 bits."""
    rnd = (1 << (shift - 1)) if shift else 0
    return np.clip((np.asarray(cir) + rnd) >> shift, -AMP_LIMIT, AMP_LIMIT - 1)


def sequence_correlation(pos, pol, checked, period, reach):
    """C[d + reach] = sum over checked pulses p of s_p * s_(p-d), for d = -reach to reach.

    As in alias_pairs, pulse p - d counts only when it sits exactly d pulse
    periods from p. C[reach] is N.
    """
    count = len(pos)
    index = np.nonzero(checked)[0]
    out = np.zeros(2 * reach + 1, dtype=np.int64)
    for d in range(-reach, reach + 1):
        partner = index - d
        valid = (partner >= 0) & (partner < count)
        p = index[valid]
        q = partner[valid]
        exact = (pos[p] - pos[q]) == d * period
        out[d + reach] = int(np.sum(pol[p][exact] * pol[q][exact]))
    return out


def class_amplitudes(a_i, a_q, lag, period, depth):
    """Lag amplitudes at lag + m P for m = -depth to depth, zero outside the window."""
    window = len(a_i)
    x_i = np.zeros(2 * depth + 1, dtype=np.int64)
    x_q = np.zeros(2 * depth + 1, dtype=np.int64)
    inside = np.zeros(2 * depth + 1, dtype=bool)
    for j, m in enumerate(range(-depth, depth + 1)):
        l = lag + m * period
        if 0 <= l < window:
            x_i[j] = int(a_i[l])
            x_q[j] = int(a_q[l])
            inside[j] = True
    return x_i, x_q, inside


def remove_sidelobes(x_i, x_q, inside, corr, recip, restore=True):
    """Class amplitudes with the sequence sidelobes of the other class lags taken out.

    The amplitude at offset m holds N g(m) plus C(k - m) g(k) from every other
    class lag k, so one pass takes (sum over k of C(k - m) x(k)) / N off x(m),
    with / N done by reciprocal. That pass also takes off the mean of the
    second-order term, (sum over k of C(k - m) C(m - k)) / N^2 of x(m), and
    restore gives it back.
    """
    size = len(x_i)
    depth = size // 2
    reach = len(corr) // 2
    offsets = np.arange(-depth, depth + 1)
    matrix = np.zeros((size, size), dtype=np.int64)
    for j in range(size):
        for k in range(size):
            if j != k and inside[k]:
                matrix[j, k] = corr[offsets[k] - offsets[j] + reach]
    count = int(corr[reach])

    # Take off the sidelobes of the other class lags
    s_i = matrix @ x_i
    s_q = matrix @ x_q
    h_i = [int(x) - per_pulse(int(s), recip, count) for x, s in zip(x_i, s_i)]
    h_q = [int(x) - per_pulse(int(s), recip, count) for x, s in zip(x_q, s_q)]

    # Give back the mean second-order share, in units of 2^-RECIP_FRACTION
    if restore:
        square = (matrix * matrix.T).sum(axis=1)
        gain = [per_pulse(per_pulse(int(v) << RECIP_FRACTION, recip, count), recip, count)
                for v in square]
        h_i = [h + per_pulse_shift(int(x) * g) for h, x, g in zip(h_i, x_i, gain)]
        h_q = [h + per_pulse_shift(int(x) * g) for h, x, g in zip(h_q, x_q, gain)]
    h_i = np.clip(np.where(inside, h_i, 0), -AMP_LIMIT, AMP_LIMIT - 1).astype(np.int64)
    h_q = np.clip(np.where(inside, h_q, 0), -AMP_LIMIT, AMP_LIMIT - 1).astype(np.int64)
    return h_i, h_q


def class_alias(h_i, h_q, pairs, corr, recip):
    """Alias energy of the tested lag from its class amplitudes, offset 0 in the middle.

    It is the quadratic form over R of the alias amplitudes, less the share
    that the sidelobes put in the coherent sum, Re((S / N) conj(S)) with S the
    sum over m of C(m) h(m), which is left in when corr is None.
    """
    size = len(h_i)
    depth = size // 2
    keep = [j for j in range(size) if j != depth]
    a_i = [int(h_i[j]) for j in keep]
    a_q = [int(h_q[j]) for j in keep]
    total = 0
    for j in range(len(keep)):
        for k in range(len(keep)):
            total += int(pairs[j, k]) * (a_i[j] * a_i[k] + a_q[j] * a_q[k])
    if corr is None:
        return total
    reach = len(corr) // 2
    c = [int(corr[m + reach]) for m in range(-depth, depth + 1) if m]
    s_i = sum(v * w for v, w in zip(c, a_i))
    s_q = sum(v * w for v, w in zip(c, a_q))
    count = int(corr[reach])
    return total - per_pulse(s_i, recip, count) * s_i - per_pulse(s_q, recip, count) * s_q


def recip_field(count):
    """RECIP of N: 2^(RECIP_BITS + bit length of N) / N rounded, 16 bits."""
    shift = RECIP_BITS + int(count).bit_length()
    return ((1 << shift) + count // 2) // count


def per_pulse(value, recip, count):
    """value / N by the reciprocal, rounded: (value * RECIP) >> (RECIP_BITS + bit length of N)."""
    shift = RECIP_BITS + int(count).bit_length()
    return (value * recip + (1 << (shift - 1))) >> shift


def per_pulse_shift(value):
    """value >> RECIP_FRACTION, rounded."""
    return (value + (1 << (RECIP_FRACTION - 1))) >> RECIP_FRACTION


def span_offsets(desc, index=None):
    """Offsets k of the tested lags F + k: PRE_SPAN lags before F, then F to F + CHK_SPAN.

    With F at checked lag index, the earlier lags stop at the first checked lag.
    """
    low = -desc.get("PRE_SPAN", 0)
    if index is not None:
        low = max(low, -index)
    return list(range(low, desc["CHK_SPAN"] + 1))


def class_tail(energy, lag, period, depth, thr, floor):
    """Class lags past the depth whose energy is above THR: sum of energy less FLOOR.

    The first-path unit forms it as one sum per residue class while it reads
    the CIR, less the lags within the depth.
    """
    total = 0
    for l in range(lag % period, len(energy), period):
        if abs(l - lag) > depth * period and int(energy[l]) > thr:
            total += int(energy[l]) - floor
    return total


def inline_alias(cir_i, cir_q, desc, first, pairs, corr=None, offsets=None, tail=None):
    """ALIAS of the lags F + k from the CIR, in units of 256 N^2 pe, and |xh(0)|^2 at F.

    SIDELOBE 0 uses the class amplitudes as they are, 1 takes out the first-order
    sidelobes alone, and 2 also gives back their mean second-order share. tail,
    when given as (energy, THR, FLOOR, N), adds N times the class energy above THR
    past the depth.
    """
    shift = desc["FP_SHIFT"]
    a_i = span_amplitude(cir_i, shift)
    a_q = span_amplitude(cir_q, shift)
    period = fd.spacing_samples(desc)
    depth = desc["ALIAS_DEPTH"]
    mode = desc.get("SIDELOBE", 2)
    recip = desc.get("RECIP") or recip_field(int(corr[len(corr) // 2]) if corr is not None
                                             else 1)
    if offsets is None:
        offsets = range(desc["CHK_SPAN"] + 1)
    out = []
    centre = 0
    for k in offsets:
        lag = first + k
        if not 0 <= lag < len(cir_i):
            out.append(0)
            continue
        x_i, x_q, inside = class_amplitudes(a_i, a_q, lag, period, depth)
        if mode:
            h_i, h_q = remove_sidelobes(x_i, x_q, inside, corr, recip, mode == 2)
            alias = class_alias(h_i, h_q, pairs, corr, recip)
        else:
            h_i, h_q = x_i, x_q
            alias = class_alias(x_i, x_q, pairs, None, 0)
        if k == 0:
            centre = (int(h_i[depth]) ** 2 + int(h_q[depth]) ** 2) << (2 * shift)
        if tail is not None:
            energy, thr, floor, count = tail
            alias += count * class_tail(energy, lag, period, depth, thr, floor)
        out.append(alias << (2 * shift))
    return out, centre


def expl_encode(value):
    """EXPL field of an energy: an 11-bit mantissa and a 5-bit left shift, rounded to nearest."""
    value = max(int(round(value)), 0)
    shift = max(0, value.bit_length() - 11)
    mantissa = (value + ((1 << shift) >> 1)) >> shift
    if mantissa >> 11:
        mantissa >>= 1
        shift += 1
    return mantissa | shift << 11


def expl_value(field):
    """Energy of an EXPL field."""
    return (field & 0x7FF) << (field >> 11)


def unexplained(e, t_i, t_q, count, alias):
    """256 N^2 E - N |T|^2 - ALIAS of one lag."""
    return 256 * count * count * e - count * (t_i * t_i + t_q * t_q) - alias


def slope_energy(cir_i, cir_q, desc, lag):
    """|a[lag + 1] - a[lag - 1]|^2 << (2 FP_SHIFT), the CIR slope at lag squared, times 4."""
    shift = desc["FP_SHIFT"]
    if lag < 1 or lag + 1 >= len(cir_i):
        return 0
    d_i = int(span_amplitude(cir_i[lag + 1], shift)) - int(span_amplitude(cir_i[lag - 1], shift))
    d_q = int(span_amplitude(cir_q[lag + 1], shift)) - int(span_amplitude(cir_q[lag - 1], shift))
    return (d_i * d_i + d_q * d_q) << (2 * shift)


def octave_code(value):
    """Quarter-octave code of a pulse energy: 4 e + the two bits below the leading one."""
    value = np.maximum(np.asarray(value, dtype=np.int64), 0)
    exponent = np.zeros(value.shape, dtype=np.int64)
    for bit in range(1, 63):
        exponent += (value >> bit) > 0
    low = np.where(exponent >= 2, (value >> np.maximum(exponent - 2, 0)) & 3,
                   (value << np.maximum(2 - exponent, 0)) & 3)
    return np.where(value > 0, 4 * exponent + low, -1)


def over_threshold(t_i, t_q, count, desc):
    """Over-energy threshold of a span lag: |T / N|^2 / 256, raised by OVC_REL / 8, plus OVR_THR.

    The coherent pulse energy is formed with RECIP twice, so no signal is divided.
    """
    recip = desc["RECIP"]
    coherent = per_pulse(per_pulse(t_i * t_i + t_q * t_q, recip, count), recip, count) >> 8
    return coherent + ((coherent * desc["OVC_REL"]) >> 3) + desc["OVR_THR"]


def over_count(pe, t_i, t_q, count, desc):
    """Pulses whose energy code is above the threshold's, as a per-lag histogram counts them."""
    limit = int(octave_code(over_threshold(t_i, t_q, count, desc)))
    return int(np.count_nonzero(octave_code(pe) > limit))


def coh_encode(value):
    """COH_MIN field of an energy: a 7-bit mantissa and a 5-bit left shift, rounded."""
    value = max(int(round(value)), 0)
    shift = max(0, value.bit_length() - 7)
    mantissa = (value + ((1 << shift) >> 1)) >> shift
    if mantissa >> 7:
        mantissa >>= 1
        shift += 1
    return mantissa | shift << 7


def coh_value(field):
    """Energy of a COH_MIN field: a 7-bit mantissa shifted left by a 5-bit exponent."""
    return (field & 0x7F) << (field >> 7)


def jitter_field(resid, count):
    """JITTER as the block forms it: 256 times the spread of the residuals, saturated.

    The residuals are taken in 2^-16 sample, and the mean square uses RECIP.
    """
    r = np.asarray(resid, dtype=np.int64) >> 14
    first = int(r.sum())
    second = int((r * r).sum())
    spread = second - per_pulse(first * first, recip_field(count), count)
    return min(max(spread, 0) >> 24, JITTER_MAX)


def fits(value, bits):
    """The value fits a signed field of the given width."""
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def span_lag(e, t_i, t_q, count, alias, slope, jitter, expl, thr, desc):
    """U and its limit at one tested lag, and whether the lag fails.

    A term that does not fit its width fails the lag.
    """
    square = 256 * count * count
    coherent = count * (t_i * t_i + t_q * t_q)
    timing = (slope * jitter) >> 10
    u = square * (e - expl) - coherent - alias - timing
    rel = desc["UEX_REL"] + REL_FLOOR
    limit = (square * thr + ((max(alias, 0) * desc["UEX_GAIN"]) >> GAIN_FRACTION)
             + (((coherent + max(alias, 0)) * rel) >> REL_FRACTION))
    wide = not (fits(alias, ALIAS_BITS) and fits(timing, TIMING_BITS) and fits(u, U_BITS)
                and fits(limit, U_BITS))
    return wide or u > limit, u, limit


def checker_span(lags, desc, count, thr_pre=None):
    """Span tests over the tested lags: a mask of failing span lags, one of failing
    earlier lags, and U with its limit at every lag.

    lags maps each offset k to a dictionary of E, T_I, T_Q, ALIAS, SLOPE and,
    for the verify build, EXPL, the host's expected energy at that lag. An
    earlier lag missing from lags is not tested.
    """
    fail_span = 0
    fail_pre = 0
    margins = {}
    jitter = desc.get("JITTER", 0)
    threshold = expl_value(desc["UEX_THR"])
    pre_threshold = (threshold * desc["PRE_SCALE"]) >> 2
    for k in span_offsets(desc):
        if k not in lags:
            continue
        lag = lags[k]
        if "EXPL" in lag:
            expl = lag["EXPL"]
        elif k < 0:
            expl = expl_value(desc["EXPL_PRE"])
        else:
            expl = expl_value(desc["EXPL_%d" % k])
        fail, u, limit = span_lag(lag["E"], lag["T_I"], lag["T_Q"], count, lag["ALIAS"],
                                  lag.get("SLOPE", 0), jitter, expl,
                                  pre_threshold if k < 0 else threshold, desc)
        margins[k] = (u, limit)
        if fail and k < 0:
            fail_pre |= 1 << (-1 - k)
        elif fail:
            fail_span |= 1 << k
    return fail_span, fail_pre, margins


def weak_first_path(centre, thr, t_i, t_q, count, desc):
    """The first path is too weak once its sidelobes are out, or, for the verify
    build, its coherent energy is below COH_MIN."""
    weak = centre * 16 < thr * desc["SLF_FRAC"] if desc["SLF_FRAC"] else False
    if desc["COH_MIN"]:
        weak |= t_i * t_i + t_q * t_q < 256 * count * coh_value(desc["COH_MIN"])
    return weak


def narrow_peak(before, centre, after, count, desc):
    """The lags beside F hold less of the path at F than a single band-limited path can.

    Each lag is a (T_I, T_Q) pair, and a missing neighbour is None. The in-phase
    part of a neighbour, Re(T(F + k) conj T(F)), is compared with NARROW_FRAC / 16
    of |T(F)|^2, and only when |T(F)|^2 reaches 256 N times the NARROW_MIN energy.
    """
    if not desc.get("NARROW_FRAC"):
        return False
    c_i, c_q = centre
    power = c_i * c_i + c_q * c_q
    if power < 256 * count * coh_value(desc["NARROW_MIN"]):
        return False
    side = [t_i * c_i + t_q * c_q for t_i, t_q in (before, after) if t_i is not None]
    if not side:
        return False
    return max(side) << NARROW_FRACTION < desc["NARROW_FRAC"] * power


def span_check(desc, info, fpr, acc, base, count):
    """Reason bits of the span tests of an inline job, and its span metrics beats."""
    first = fpr["L"]
    cir_i, cir_q = info["cir"]
    pos, pol, used = info["pos"], info["pol"], info["used"]
    period = fd.spacing_samples(desc)
    depth = desc["ALIAS_DEPTH"]
    fields = dict(desc, RECIP=recip_field(count),
                  JITTER=jitter_field(info["resid"][used], count))
    pairs = alias_pairs(pos, pol, used, period, depth)
    corr = sequence_correlation(pos, pol, used, period, 2 * depth)
    offsets = span_offsets(desc, first - base)
    tail = (fpr["energy"], fpr["THR_FULL"], fpr["FLOOR_FULL"], count)
    alias, centre = inline_alias(cir_i, cir_q, fields, first, pairs, corr, offsets, tail)
    lags = {}
    for k, value in zip(offsets, alias):
        i = first - base + k
        lags[k] = {"E": int(acc["E"][i]), "T_I": int(acc["T_I"][i]), "T_Q": int(acc["T_Q"][i]),
                   "ALIAS": value, "SLOPE": slope_energy(cir_i, cir_q, desc, first + k)}
    fail_span, fail_pre, margins = checker_span(lags, fields, count)
    reason = 0
    if fail_span:
        reason |= 1 << fd.RSN_SPAN
    if fail_pre:
        reason |= 1 << fd.RSN_PRE
    if weak_first_path(centre, fpr["THR_FULL"], lags[0]["T_I"], lags[0]["T_Q"], count, fields):
        reason |= 1 << fd.RSN_WEAK

    # Report a first path narrower than one path as a span failure
    i = first - base
    near = [(int(acc["T_I"][j]), int(acc["T_Q"][j])) if 0 <= j <= 63 else (None, None)
            for j in (i - 1, i, i + 1)]
    if narrow_peak(near[0], near[1], near[2], count, fields):
        reason |= 1 << fd.RSN_SPAN
    return reason, span_beats(desc, margins, centre)


def span_beats(desc, margins, energy):
    """Metrics beats of the span tests: U less its limit at F - PRE_SPAN to F + CHK_SPAN,
    the most negative value at a lag left out, then the first-path energy."""
    beats = []
    for k in span_offsets(desc):
        if k in margins:
            beats.append(saturate64(margins[k][0] - margins[k][1]) & ((1 << 64) - 1))
        else:
            beats.append(1 << 63)
    beats.append(min(energy, (1 << 64) - 1))
    return beats


def saturate64(value):
    return min(max(value, -(1 << 63)), (1 << 63) - 1)


def word32(value):
    """Two's complement value as a 32-bit field."""
    return value & 0xFFFFFFFF


def run_frame(desc, key, taps, tpl0, tpl1, x_i, x_q, frame_ts=0, seq=0, strobes=0):
    """One bound job from its frame-start edge to its record.

    x_i and x_q hold the frame-relative ADC samples from n = 0 and must cover
    the span. Returns the record dictionary, the CIR and the metrics beats.
    """
    window = desc["WINDOW"]
    pos, resid, segment = pulse_positions(desc)
    npulses = len(pos)
    pol = polarities(key, desc["SEED"], npulses)
    span_end = int(pos[-1]) + window
    if len(x_i) <= span_end:
        raise ValueError("samples end at %d, span ends at %d" % (len(x_i) - 1, span_end))
    y_i, y_q, sat_cnt = front_end(x_i, x_q, desc, taps, span_end)

    # Placement
    if desc["PLACE"]:
        first_seg = segment == 0
        place_i = correlate(y_i, pos[first_seg], pol[first_seg], window)
        place_q = correlate(y_q, pos[first_seg], pol[first_seg], window)
        placing = first_path(place_i, place_q, desc, tpl0, tpl1)
        placing_lag = desc["PLACE_LAG"] if placing["NO_PATH"] else placing["L"]
        base = min(max(placing_lag - desc["PRE_OFFSET"], 0), window - 64)
        used = ~first_seg
    else:
        base = desc["PLACE_LAG"] - desc["PRE_OFFSET"]
        used = np.ones(npulses, dtype=bool)

    # Final CIR and first path
    cir_i = correlate(y_i, pos[used], pol[used], window)
    cir_q = correlate(y_q, pos[used], pol[used], window)
    fpr = first_path(cir_i, cir_q, desc, tpl0, tpl1)
    count = int(np.count_nonzero(used))
    resid_fine = resid_q10(int(resid[used].sum()), count)

    # Checker
    acc = checker_accumulate(y_i, y_q, pos[used], pol[used], base, desc["OVR_THR"])

    rec = {"SEQ": seq, "TAG": desc["TAG"], "FRAME_TS": frame_ts, "STROBES": strobes,
           "FLOOR": fpr["FLOOR"], "THR": fpr["THR"], "PEAK_LAG": fpr["PEAK_LAG"],
           "RESID_Q6": q10_to_q6(resid_fine), "SAT_CNT": sat_cnt}
    if fpr["NO_PATH"]:
        rec.update({"STATUS": fd.ST_NO_PATH, "PASS": 0, "REASON": 1 << fd.RSN_NO_PATH})
    else:
        met = checker_metrics(acc, desc, fpr["L"], base, count)

        # Span tests, off unless SPAN_EN is set
        span_beats = []
        if desc.get("SPAN_EN") and not met["REASON"] >> fd.RSN_OUTSIDE & 1:
            index = fpr["L"] - base
            if index + desc["CHK_SPAN"] > 63:
                met = {key: 0 for key in met}
                met["REASON"] = 1 << fd.RSN_OUTSIDE
            else:
                info = {"cir": (cir_i, cir_q), "pos": pos, "pol": pol, "used": used,
                        "resid": resid}
                reason, span_beats = span_check(desc, info, fpr, acc, base, count)
                met["REASON"] |= reason
        ts = timestamp_q6(frame_ts + desc["STS_OFFSET"], fpr["FP_Q10"], resid_fine)
        rec.update({"STATUS": fd.ST_OK, "PASS": int(met["REASON"] == 0), "TS_Q6": ts,
                    "FP_Q6": fpr["FP_Q6"], "N": count})
        rec.update(met)

    snapshot = [word32(int(cir_i[l])) | word32(int(cir_q[l])) << 32
                for l in range(window)]
    metrics = []
    for j in range(64):
        metrics.append(word32(int(acc["T_I"][j])) | word32(int(acc["T_Q"][j])) << 32)
        metrics.append(int(acc["E"][j]) | int(acc["CNT"][j]) << 32)
    if not fpr["NO_PATH"]:
        metrics.extend(span_beats)
    info = {"base": base, "fp": fpr, "pos": pos, "pol": pol, "resid": resid, "used": used,
            "resid_q10": resid_fine,
            "span_end": span_end, "acc": acc, "y_i": y_i, "y_q": y_q, "cir": (cir_i, cir_q),
            "x_i": x_i, "x_q": x_q}
    return rec, snapshot, metrics, info
