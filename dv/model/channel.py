"""Channel, clock offset and attack generator."""

import math

import numpy as np

from . import core

SAMPLE_RATE = 998.4e6
CARRIER = 7987.2e6
ROLLOFF = 0.5
CHIP = 2.0
PULSE_REACH = 12
ATTACK_SHIFT = 3.3
COMMIT_LATENCY = 1.0
ADC_PEAK = 127.0

# The first zero of the pulse, 1.747 samples from its peak, where the main lobe
# of a true pulse begins; no commit is made before it arrives
MAIN_LOBE = 1.7471671781211526

# MF output lag of a pulse's peak, from the tap centre
MF_CENTRE = 7.5

# Early-detect/late-commit variants
EDLC_VARIANTS = ("scaled", "raised", "commit_only")

# Delayed copies start at least this many samples after the true pulse, so that
# most of each copy lies after the commit time
COPY_LEAST = 8.0

# Far path: delay after the first path in samples and power against it in dB
FAR_DELAY = (65.0, 100.0)
FAR_POWER = (-6.0, -3.0)


def rrc(t):
    """Root-raised-cosine pulse at one chip per two samples, unit peak at 0."""
    x = np.asarray(t, dtype=np.float64) / CHIP
    x = np.where(np.abs(x) < 1e-9, 1e-9, x)
    x = np.where(np.abs(np.abs(x) - 1.0 / (4.0 * ROLLOFF)) < 1e-9, x + 1e-9, x)
    num = np.sin(math.pi * x * (1 - ROLLOFF)) + \
        4 * ROLLOFF * x * np.cos(math.pi * x * (1 + ROLLOFF))
    den = math.pi * x * (1 - (4 * ROLLOFF * x) ** 2)
    peak = (1 - ROLLOFF) + 4 * ROLLOFF / math.pi
    return num / den / peak


def mf_taps():
    """Signed 8-bit taps: the pulse sampled at k - 7.5, largest tap 127."""
    shape = rrc(np.arange(16) - 7.5)
    return [int(v) for v in np.round(127 * shape / np.max(np.abs(shape)))]


def reach_taps(taps, low=6, high=9):
    """Taps with every tap outside low to high cleared."""
    return [int(t) if low <= k <= high else 0 for k, t in enumerate(taps)]


def far_path(profile, rng):
    """The profile with one more path past the alias predictor's reach."""
    delays, gains = profile
    delay = delays[0] + rng.uniform(*FAR_DELAY)
    power = rng.uniform(*FAR_POWER)
    gain = abs(gains[0]) * 10 ** (power / 20) * np.exp(2j * math.pi * rng.random())
    return np.append(delays, delay), np.append(gains, gain)


def residual_fields(ppm, error_ppb):
    """DRIFT and NCO_INC of a host whose offset estimate is error_ppb off."""
    return ppm_fields(ppm + error_ppb * 1e-3)


def fit_templates():
    """Parabola through the anchor lag and its two neighbours."""
    tpl0 = [0, 0, 0, -62, 124, -62, 0, 0]
    tpl1 = [0, 0, 0, -31, 0, 31, 0, 0]
    return tpl0, tpl1


PULSE_ENERGY = float(np.sum(rrc(np.arange(-64, 64) + 0.25) ** 2))


def ppm_fields(ppm):
    """DRIFT and NCO_INC for a combined clock offset in ppm."""
    offset = ppm * 1e-6
    drift = int(round(offset * (1 << 30)))
    turns = offset * CARRIER / SAMPLE_RATE
    inc = int(round(turns * (1 << 32)))
    return drift, inc


def multipath_profile(rng, strongest_first=None):
    """A few paths with decaying power; the first path is not always the strongest."""
    count = int(rng.integers(2, 6))
    delays = [0.0]
    for _ in range(count - 1):
        delays.append(delays[-1] + rng.uniform(2.0, 12.0))
    delays = np.array(delays)
    power_db = -delays * rng.uniform(0.2, 0.6)
    if strongest_first is None:
        strongest_first = rng.random() < 0.5
    if not strongest_first:
        power_db[1] = rng.uniform(0.5, 6.0)
    gains = 10 ** (power_db / 20) * np.exp(2j * math.pi * rng.random(count))
    gains /= np.abs(gains[0])
    return delays, gains


# Pulse shape at each tap offset for 1,024 steps of the fractional delay, so
# add_pulses interpolates in a table rather than evaluating rrc per sample
SHAPE_STEPS = 1024
SHAPE_OFFSETS = np.arange(-PULSE_REACH, PULSE_REACH + 1)
SHAPE_TABLE = rrc(SHAPE_OFFSETS[None, :] - np.arange(SHAPE_STEPS + 1)[:, None] / SHAPE_STEPS)


def pulse_shape(times):
    """Sample index and pulse value at every tap offset around each time."""
    base = np.floor(times).astype(np.int64)
    index = base[:, None] + SHAPE_OFFSETS[None, :]
    position = (times - base) * SHAPE_STEPS
    step = np.minimum(position.astype(np.int64), SHAPE_STEPS - 1)
    weight = (position - step)[:, None]
    shape = SHAPE_TABLE[step] * (1.0 - weight) + SHAPE_TABLE[step + 1] * weight
    return index, shape


def add_samples(signal, index, values):
    """Add complex values at sample indices, dropping those outside the signal."""
    valid = (index >= 0) & (index < len(signal))
    values = values[valid]
    where = index[valid]
    size = len(signal)
    signal += np.bincount(where, weights=values.real, minlength=size)[:size]
    signal += 1j * np.bincount(where, weights=values.imag, minlength=size)[:size]


def add_pulses(signal, times, amplitudes):
    """Add amplitude * rrc(n - time) around each time."""
    index, shape = pulse_shape(times)
    add_samples(signal, index, np.broadcast_to(amplitudes[:, None], shape.shape) * shape)


def commit_times(true_times, latency):
    """Earliest sample time at which the attacker can know each true polarity."""
    return true_times - MAIN_LOBE + latency


def edlc_waveform(length, true_times, amplitude, guess, pol, shift=ATTACK_SHIFT,
                  latency=COMMIT_LATENCY, variant="scaled", commit_raise=0.0, taps=None):
    """Early-detect/late-commit waveform for pulses whose true first path is at true_times.

    Every attacker sample at or after a pulse's commit time may carry that
    pulse's true polarity, and no sample before it does.
    """
    signal = np.zeros(length, dtype=np.complex128)
    commit = commit_times(true_times, latency)
    times = true_times - shift

    # Send only the committed samples, shaped to the far MF taps at the advanced lag
    if variant == "commit_only":
        taps = np.array(mf_taps() if taps is None else taps, dtype=np.float64)
        target = np.floor(times + MF_CENTRE + 0.5).astype(np.int64)
        offset = np.arange(len(taps))
        index = target[:, None] - offset[None, :]
        shape = np.where(index >= commit[:, None], taps[None, :], 0.0)
        energy = np.sum(shape * shape, axis=1)
        scale = np.zeros(len(times))
        scale[energy > 0] = math.sqrt(PULSE_ENERGY) / np.sqrt(energy[energy > 0])
        add_samples(signal, index, (amplitude * pol * scale)[:, None] * shape)
        return signal

    index, shape = pulse_shape(times)
    late = index >= commit[:, None]

    # Raise each committed part by a share, in dB, of the way to the ADC range
    committed = np.full(len(times), amplitude)
    if variant == "raised":
        peak = abs(amplitude) * np.max(np.where(late, np.abs(shape), 0.0), axis=1)
        room = np.ones(len(times))
        room[peak > 0] = np.maximum(1.0, ADC_PEAK / peak[peak > 0])
        committed = amplitude * room ** commit_raise
    elif variant != "scaled":
        raise ValueError(variant)

    # Switch each pulse from its guess to its true polarity at the commit time
    values = np.where(late, (committed * pol)[:, None], (amplitude * guess)[:, None]) * shape
    add_samples(signal, index, values)
    return signal


def copy_delays(period, advance, count):
    """Delays of count copies whose sidelobes land advance samples ahead of the true path.

    A copy d samples late puts sequence sidelobes at d - m P for every whole m,
    so delays of j P - advance all put them at the advanced lag.
    """
    first = int(math.ceil((COPY_LEAST + advance) / period))
    return np.array([(first + k) * period - advance for k in range(count)])


def delayed_waveform(length, true_times, amplitude, pol, delays, latency=COMMIT_LATENCY):
    """Copies of every pulse with its true polarity, each delays[k] samples late.

    Samples of a copy before its pulse's commit time are not sent, because the
    attacker does not know the polarity yet.
    """
    signal = np.zeros(length, dtype=np.complex128)
    commit = commit_times(true_times, latency)
    for delay in delays:
        index, shape = pulse_shape(true_times + delay)
        late = index >= commit[:, None]
        add_samples(signal, index, np.where(late, (amplitude * pol)[:, None], 0.0) * shape)
    return signal


class Frame:
    """One received frame, frame-relative from n = 0."""

    def __init__(self, desc, key, rng, snr_db=0.0, ppm=0.0, path_lag=100.0, profile=None,
                 noise_sigma=12.0, dc=(3.0, -2.0), attack=None, attack_db=0.0, tail=64,
                 amplitude=None, attack_rng=None, attack_shift=ATTACK_SHIFT,
                 commit_latency=COMMIT_LATENCY, attack_segments=None, edlc_variant="scaled",
                 commit_raise=0.0, attack_taps=None, delays=None):
        self.desc = desc
        pos, resid, segment = core.pulse_positions(desc)
        self.exact = pos + resid / float(1 << 30)
        npulses = len(pos)
        pol = core.polarities(key, desc["SEED"], npulses)
        length = int(pos[-1]) + desc["WINDOW"] + tail
        self.length = length
        if profile is None:
            profile = multipath_profile(rng)
        delays, gains = profile
        if amplitude is None:
            amplitude = math.sqrt(10 ** (snr_db / 10) * 2 * noise_sigma ** 2 / PULSE_ENERGY)
        signal = np.zeros(length, dtype=np.complex128)
        for delay, gain in zip(delays, gains):
            add_pulses(signal, self.exact + path_lag + delay, amplitude * gain * pol)
        self.first_lag = path_lag
        self.attack = attack
        if attack is not None:
            # Draw the attacker from attack_rng when given, so the frame keeps the
            # noise and phase of its unattacked twin and any move is the attacker's.
            draw = rng if attack_rng is None else attack_rng
            attack_amp = amplitude * 10 ** (attack_db / 20) * np.exp(2j * math.pi * draw.random())
            times = self.exact + path_lag - attack_shift
            guess = 1 - 2 * draw.integers(0, 2, npulses)

            # Keep the attacker to the given segments only
            active = np.ones(npulses, dtype=bool)
            if attack_segments is not None:
                active = np.isin(segment, list(attack_segments))
            if attack == "cicada":
                add_pulses(signal, times[active], attack_amp * guess[active])
            elif attack == "edlc":
                signal += edlc_waveform(length, (self.exact + path_lag)[active], attack_amp,
                                        guess[active], pol[active], attack_shift,
                                        commit_latency, edlc_variant, commit_raise, attack_taps)
            elif attack == "delayed":
                signal += delayed_waveform(length, (self.exact + path_lag)[active], attack_amp,
                                           pol[active], delays, commit_latency)
            else:
                raise ValueError(attack)

        # Carrier offset and noise
        n = np.arange(length)
        phase0 = rng.random()
        turns = ppm * 1e-6 * CARRIER / SAMPLE_RATE
        signal *= np.exp(2j * math.pi * (phase0 + turns * n))
        noise = rng.normal(0.0, noise_sigma, (2, length))
        x_i = np.clip(np.round(signal.real + noise[0] + dc[0]), -128, 127).astype(np.int64)
        x_q = np.clip(np.round(signal.imag + noise[1] + dc[1]), -128, 127).astype(np.int64)
        self.x_i = x_i
        self.x_q = x_q
        self.phase0 = phase0
        self.ppm = ppm
        self.true_phase_turns = turns


def nco_fields(frame):
    """NCO_INC and NCO_PHASE0 that a tracking loop would hand over."""
    inc = int(round(frame.true_phase_turns * (1 << 32)))
    phase = int(round(frame.phase0 * (1 << 32))) & 0xFFFFFFFF
    return inc, phase
