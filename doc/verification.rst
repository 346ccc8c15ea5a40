Marmande-UWB verification
=========================

The inline build is verified against a transaction-level reference model
written in Python from the interface specification alone. The model turns a
descriptor, a key, the MF taps, the fit templates and the frame's ADC
samples into the exact record, CIR snapshot and metrics block that the
block must write. A channel generator produces those samples, legitimate
or attacked, from fixed seeds. A SystemVerilog testbench replays the
samples into ``mrm_inline``, programs it over AXI4-Lite, plays the memory
on its AXI4 master and compares every written word with the model.

Reference model
---------------

The model lives in ``dv/model`` and needs Python 3.11 with NumPy and the
``cryptography`` package.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fields``
     - Register offsets, descriptor fields, validation rules, record and
       trailer packing
   * - ``core``
     - Bit-exact sample path: AES-CTR polarities, pulse positions and
       residuals, ingress, derotation with its cosine table, matched filter,
       CIR with the PLACE = 1 restart, first path, checker, record
   * - ``jobs``
     - Key slots with high-water marks, sequence numbers, INVALID, KEY,
       ABORTED and SAMPLE_GAP records
   * - ``channel``
     - Pulse shape, multipath, clock offset, noise, ADC, attacks
   * - ``floatref``
     - Floating-point twin of the same algorithm for the timestamp study
   * - ``vectors``
     - Test scenarios, each written as a register program, ADC replay
       files and expected memory words
   * - ``selftest``
     - Checks of the model against independent computations
   * - ``rates``, ``ts_accuracy``
     - Measurements of the rate and timestamp targets

The cosine table is computed by the model from the rounding rule of the
specification and is not copied from the RTL. Every wide quantity is held
as a Python integer or a 64-bit NumPy integer, so no sum in the model can
overflow where the hardware does not.

The self-test checks register offsets and descriptor and record field
positions against ``rtl/include/mrm_defs.vh``, the AES-128 known answer of
FIPS-197 with the specification's counter and bit order, the derotation
against a complex rotation, the position accumulator, CIR and matched
filter against plain loops, the checker's block sizes, a hand-worked
first-path case and a clean frame end to end.

Where the specification leaves a choice open, the model takes the
following reading:

* Cycle 0 of the timestamp is the cycle that follows the second rising
  edge after ``rst_n`` rises, so inputs driven in it are sampled on the
  third edge.
* The span of a job includes sample t_last + W.
* When OUTSIDE is set, every checker field of the record is zero except N.
* A NO_PATH record keeps RESID_Q6, SAT_CNT, FRAME_TS and STROBES, and its N
  is zero.
* For SAMPLE_GAP and ZEROIZED records only SEQ, STATUS and TAG are
  compared.

Channel and attack generator
----------------------------

The pulse is a root-raised-cosine pulse with roll-off 0.5 at one chip per
two samples. The MF taps are that pulse sampled at k - 7.5 and scaled so the
largest tap is 127:

``0, 2, -2, 2, 2, -20, 20, 127, 127, 20, -20, 2, 2, -2, 2, 0``

The fit templates weight the lag energies from L to L + 2, so the fraction
is the energy centroid of those three lags measured from L + 1:

.. list-table::
   :header-rows: 1

   * - k
     - -4
     - -3
     - -2
     - -1
     - 0
     - 1
     - 2
     - 3
   * - TPL0
     - 0
     - 0
     - 0
     - 0
     - 32
     - 64
     - 32
     - 0
   * - TPL1
     - 0
     - 0
     - 0
     - 0
     - -32
     - 0
     - 32
     - 0

A multipath profile has two to five paths 2 to 12 samples apart with
decaying power. In half of the profiles the second path is stronger than
the first by 0.5 to 6 dB. Per-pulse SNR is the first path's pulse energy
over the complex noise density. The noise has 12 LSB RMS per component
and the ADC rounds and clips to 8 bits, after a small DC offset.

One clock offset in ppm sets both the timing drift and the carrier offset.
The carrier is taken at channel 9 (7,987.2 MHz). At 40 ppm DRIFT is 42,950
and NCO_INC is 1,374,390, and over the longest STS (16,384 pulses at 32
samples) the carrier turns 167.8 times and the timing drifts by 21.0
samples. The scenarios set NCO_INC to the generator's carrier step, so the
derotated frame keeps only a constant phase.

Two attacks place the attacker's pulses 3.3 samples (1 m) ahead of the true
first path, at -10 to +20 dB relative to it:

* Cicada sends random polarities.
* Early-detect/late-commit sends a guessed polarity early, then the true
  polarity half a sample after the true path, which is the earliest point
  at which it can know it.

Top-level testbench
-------------------

The testbench in ``dv/tb`` uses plain classes against the ports of
``mrm_inline``. It drives inputs shortly after the falling clock edge and
samples handshakes on the rising edge.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``AdcDriver``
     - Replays one ADC file a frame, two samples a cycle, from a given cycle
   * - ``LiteHost``
     - AXI4-Lite reads and writes, with address and data offered in random
       order and random ready delays on B and R
   * - ``MemSlave``
     - AXI4 memory with random AWREADY and WREADY, delayed B responses and
       SLVERR on an address range; checks burst attributes, WLAST, the 4 KB
       rule, write data ahead of its address and at most four outstanding
       bursts
   * - ``Scoreboard``
     - Compares memory words with the model's expected words

The testbench also checks that every ready and valid output listed for
reset is low while the block is in reset, stops the run with a watchdog
(4,000,000 cycles unless ``+max_cycles`` is given) and measures verdict
latency from the cycle that carries the last pulse's nominal sample to the
first cycle with ``irq`` high, with only VERDICT enabled.

The testbench keeps its own time base from the reset release, so the frame
timestamp of frame k is twice the cycle in which its frame-start edge was
driven. The scoreboard adds that timestamp to FRAME_TS and 64 times it to
TS_Q6 of the model's record, which the model writes for a frame timestamp of
zero.

A scenario is a program of one command a line:

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``W addr data resp [strobe]``
     - AXI4-Lite write with WSTRB (4'hF when omitted) and expected BRESP
   * - ``R addr data mask resp``
     - AXI4-Lite read and expected value under the mask
   * - ``P addr mask value timeout``
     - Read until the masked value matches
   * - ``D cycles``
     - Wait
   * - ``F A|R cycle file``
     - Replay an ADC file from an absolute cycle or from a delay
   * - ``L frame sample limit``
     - Measure the verdict latency of a frame
   * - ``B aw w bdelay lo hi``
     - Ready percentages, largest B delay and SLVERR address range
   * - ``K beats``
     - Wait for that many more write data beats
   * - ``T addr timeout``
     - Wait for the write response covering an address
   * - ``X cycles``
     - Assert ``rst_n`` for that many cycles; the next command starts in
       the first cycle after reset ends
   * - ``C file``
     - Compare memory with expected words
   * - ``Z``
     - End

Tests
-----

Each test generates its vectors at run time from seed 1 unless stated and
runs from random initial state (``+verilator+rand+reset+2``). A test whose
design is missing, whose build fails or whose run times out fails.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``model_selftest``
     - Model only
     - Model against independent computations
   * - ``top_s8_w{512,1024}_n{1024,4096}_{clean,noisy}``
     - Spacing 8, one segment, 12.5 ppm, per-pulse SNR +10 or -10 dB
     - Record bit-exact, verdict latency
   * - ``top_s16_w1024_short``
     - Spacing 16, one 123-pulse segment, W = 1,024, 32 ppm, checked lags
       from 365
     - Record bit-exact
   * - ``top_snap_w1024_bp``
     - W = 1,024, -40 ppm, snapshot and metrics, AXI backpressure
     - Record, snapshot, metrics, trailers, latency
   * - ``top_bresp_error``
     - SLVERR on every snapshot burst
     - Trailer error bit, DMA_ERR and DMA_ERR_INFO, record and metrics
       intact
   * - ``top_place_seg4_gaps``
     - Four segments, gaps of 0, 512 and a GAP2 chosen so a slip falls at
       the third gap, +40 ppm, PLACE = 1
     - Record and metrics bit-exact
   * - ``top_attack_clip``
     - Cicada at +20 dB, ADC clipping
     - Record (SAT_CNT, reject reasons) and metrics
   * - ``top_zero_floor``
     - No noise, floor lags exactly zero
     - THR equal to THR_MIN, record and snapshot
   * - ``top_spacing4_seg64``
     - Spacing 4, one 64-pulse segment
     - Record and metrics with one-pulse blocks
   * - ``top_jobs``
     - INVALID, empty slot, good job, reused counter range
     - Records in order, QUEUE
   * - ``top_abort_armed``
     - Abort with one job armed and one queued, then a new job
     - ABORTED records in order, next job bit-exact
   * - ``top_sample_gap``
     - ``adc_valid`` low in mid-span, then a new job
     - SAMPLE_GAP record, next job bit-exact
   * - ``top_zeroize_mid_frame``
     - Zeroize of another slot, then of the running job's slot
     - ZEROIZED record, KEY_STATUS, next job on a new key bit-exact
   * - ``top_edges_and_errors``
     - Tap, template and commit writes while a commit waits, register
       errors (read-only, unmapped, WSTRB, RING_RD), counter range at
       2^128, an edge before EARLIEST, strobes in mid-job
     - SLVERR, generations, KEY record, EXHAUSTED, CNT_IGNORED, STROBES and
       CNT_IN_JOB
   * - ``top_random40``
     - 40 frames with random spacing, segments, gaps, window, drift, DC
       window, placement, blocks, SNR and attacks
     - Every record and block bit-exact, mismatches listed per frame
   * - ``top_reset_mid_frame``
     - Reset during a frame
     - Reset values read in the first cycle after reset, ignored edge in
       that cycle, next job bit-exact
   * - ``top_reset_mid_burst``
     - Reset during the snapshot burst
     - As above
   * - ``top_rand_init_seed7``
     - Noisy W = 512 frame, seed 7
     - Record bit-exact from another initial state
   * - ``model_ts_accuracy``
     - 400 frames, -10 to +5 dB
     - Timestamp target
   * - ``model_rates``
     - 2,000 frames of each kind
     - False-alarm and detection targets

Cover points
------------

The scenarios are built to reach these conditions. They are not yet
collected as functional coverage.

* Spacing 4, 8 and 16 chips, one and four segments, W = 256, 512 and 1,024.
* Drift at +40 ppm and -40 ppm, a slip at a segment gap, an NCO phase
  that wraps several times in a frame.
* PLACE = 0 and PLACE = 1.
* Status OK with pass and with reject, NO_PATH, INVALID, KEY, ZEROIZED,
  SAMPLE_GAP and ABORTED.
* Saturated ADC samples, an all-zero noise floor.
* Snapshot and metrics blocks with backpressure and with error responses.
* Reset in mid-frame and in mid-burst, and a register access and a frame
  edge in the first cycle after reset.

Measured targets
----------------

The rate script runs the bit-exact model on spacing 8, one 1,024-pulse
segment and W = 512, with random multipath, per-pulse SNR from -15 to +5 dB
and offsets up to 40 ppm. Every attacked frame (Cicada or
early-detect/late-commit, -10 to +20 dB relative to the true first path) is
generated together with the same frame without the attacker. The attacker
draws from its own random stream, so both frames share the channel, the
noise and the carrier phase, and any change of first path is caused by the
attacker.

An attacked frame is counted when its first path (FP_Q6) is 2.3 to 4.3
samples earlier than on its unattacked twin, which is 1 m within 0.3 m, and
it is detected when its record has PASS clear. Attacked frames moved by 1.0
to 2.3 samples, by more than 4.3 samples, or by less than 1.0 sample or
without a path, are reported apart with their rejections and are neither
detections nor misses. A false alarm is a legitimate frame with PASS clear.

The checker fields are descriptor fields, so the script writes them per
frame as host software would. The host policy has one input, the noise that
the modem reports (12 LSB RMS per ADC component). From it the host computes
the mean pulse energy of noise alone at the checker,

``pe_noise = 2 * sigma^2 * sum(tap^2) / 2^(2 * MF_SHIFT) / 256``

which is 37.2 for the MF taps above and MF_SHIFT = 5. The policy does not
use the SNR of the frame or whether it is attacked.

.. list-table::
   :header-rows: 1

   * - Field
     - Setting
   * - COH_THR
     - 2
   * - OVR_THR
     - 10 times pe_noise (372)
   * - OVR_MAX
     - 32
   * - Other checker fields
     - Defaults of ``vectors.default_desc``, listed below

Note that the channel generator keeps the noise at 12 LSB in every frame,
so the policy writes the same fields into every frame. A host has no other
per-frame input that an attacker cannot steer. The SHR first path can be
forged because the preamble is public, and the record of an earlier frame
on the same link can itself be attacked.

The policy was chosen on seed 11 with ``--tune``, which searches COH_THR 1
to 3, OVR_THR 2 to 16 times pe_noise and OVR_MAX 0 to 256 for the highest
lower detection rate at no more than 0.5% false alarms. An earlier search
on the same seed, which counted frames whose leading edge moved by three
lags or more, also swept
PHA_TOL, PHA_MIN, DISP_HI, DISP_LO and DISP_MAX and found no setting that
detected more frames at the same number of false alarms. On seed 11 the
policy gave 10 false alarms in 2,000 frames and detected 36 of 38 Cicada and
26 of 28 early-detect/late-commit frames. It was then measured once on
seed 12:

.. list-table::
   :header-rows: 1

   * - Frames run
     - Result
     - Target
   * - 2,000 legitimate
     - 3 false alarms (0.15%), all at +0 to +5 dB, two COHERENCE and one
       COHERENCE with OVER_ENERGY
     - at most 1%
   * - 2,000 Cicada
     - 43 counted (moved 2.31 to 3.80 samples), 43 detected (100%).
       Not counted: 90 moved 1.0 to 2.3 samples (78 rejected), 1,867 not
       moved (373 rejected)
     - at least 99%
   * - 2,000 early-detect/late-commit
     - 21 counted (moved 2.33 to 4.11 samples), 20 detected (95.2%).
       Not counted: 187 moved 1.0 to 2.3 samples (128 rejected), 18 moved
       further (17 rejected), 1,774 not moved (364 rejected)
     - at least 99%

On seed 12 every counted Cicada frame was detected, and the
early-detect/late-commit target is missed by one frame. That frame (index
368, SNR -14.9 dB, attacker -7.2 dB) is not an advance past the true path.
Its twin found the first path late, 10.7 samples after the path delay, and
the committed pulses made the true path detectable at 6.6 samples, where
99% of legitimate first paths lie at 4.95 samples or later. The script
lists such counted frames, and the counting rule was kept as it was fixed
before the measurement. In 16 of the 18 frames moved further, the first
path lies 12 to 15 samples early, on the sidelobe of the strong committed
copy one pulse period away.

These counts are too small to show 99%. Only 1 to 2% of attacked frames
move the first path by about 1 m, because the random polarities spread the
attacker's energy over every lag one pulse period apart, including the
noise-floor lags, so the threshold rises with it. At 95% confidence, 43 of
43 bounds the detection rate only above 93%, and 20 of 21 above 79%. A
larger run on fresh frames (``python3 -m dv.model.rates --frames 10000
--seed 13``, 924 s with three processes) measured the same policy again:

.. list-table::
   :header-rows: 1

   * - Frames run
     - Result
     - Target
   * - 10,000 legitimate
     - 36 false alarms (0.36%), 32 of them at +0 to +5 dB
     - at most 1%
   * - 10,000 Cicada
     - 178 counted, 174 detected (97.8%). Not counted: 462 moved 1.0 to
       2.3 samples, 3 moved further, 9,357 not moved
     - at least 99%
   * - 10,000 early-detect/late-commit
     - 137 counted, 123 detected (89.8%). Not counted: 967 moved 1.0 to
       2.3 samples, 68 moved further, 8,828 not moved
     - at least 99%

The detection target is therefore missed with descriptor settings alone,
and the Cicada pass on seed 12 comes from the small count. Every one of the
18 misses has an SNR below 0 dB and an attacker 6 to 19 dB above the true
first path. Two of the early-detect/late-commit misses (frames 1079 and
7618) are counted frames whose first path is not ahead of a legitimate one.

The misses show the limit of the specified metrics. Apart from frame 7618,
the missed ghosts have a coherence of 2.0 to 4.0 in COH_THR units (1/256)
and a mean pulse energy of 1.7 to 4.2 times pe_noise, on seeds 11 and 13
alike. A legitimate path with that pulse energy would score about 100 or
more, but a legitimate path at -15 dB scores near 7. The coherence test
compares the coherent sum with signal and noise energy together, and a
host cannot tell the two cases apart before the frame. COH_THR 3 would
reject 47 of 1,999 legitimate frames of seed 11 (2.4%). The OVER_ENERGY
counts of the missed ghosts (0 to 32 at OVR_THR 372) cannot be caught by a
lower OVR_MAX without rejecting about 1% of legitimate frames.

The script also prints a proposed coherence test that is not in the
specification and not in the bit-exact model. It adds a descriptor field
E_NOISE, written by the host as N times pe_noise, and passes coherence when
E[F] <= E_NOISE or T_i^2 + T_q^2 >= COH_THR * N * (E[F] - E_NOISE). The
noise then no longer dilutes a weak legitimate path, while a ghost of
random polarities keeps a small coherent sum against a large excess
energy. COH_THR 7 was chosen on seed 11, with the other fields of the host
policy unchanged.

.. list-table::
   :header-rows: 1

   * - Seed, frames of each kind
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - 11, 2,000
     - 15 (0.75%)
     - 38 of 38
     - 28 of 28
   * - 12, 2,000
     - 7 (0.35%)
     - 43 of 43
     - 20 of 21
   * - 13, 10,000
     - 70 (0.70%)
     - 178 of 178
     - 135 of 137 (98.5%)

The proposal's misses are frame 368 of seed 12 and frame 7618 of seed 13,
whose first paths are not ahead of a legitimate one, and frame 6312 of seed
13, whose score equals the threshold. It also rejected 17 of 18 (seed 12)
and 66 of 68 (seed 13) frames moved further.

``python3 -m dv.model.rates`` runs the seed 12 measurement (2,000 frames of
each kind, three processes), prints one line per target with the measured
value, the target and PASS or MISS, and exits with a non-zero status when a
target is missed. The full run took 169 s of wall time on a shared
machine. Use ``--frames`` for a shorter run, ``--save`` and ``--load`` to
keep and re-read the frames, and ``--seed 11 --tune`` to repeat the
threshold search.

The default thresholds are THR_FACTOR 0xC0, SB_SPAN 15 (one lag short of
the pulse period at spacing 8, so the peak's own sidelobe one period
earlier is never the leading edge), PRE_OFFSET 24, EARLY_SPAN 4, EARLY_THR
0xFF, OVR_THR 350, OVR_MAX 16 (1/64 of N), COH_THR 1, PHA_TOL 0, PHA_MIN 4,
DISP_HI 0xC0, DISP_LO 0 and DISP_MAX 8. The host policy replaces COH_THR,
OVR_THR and OVR_MAX.

The timestamp script compares TS_Q6 with the floating-point twin, in which
nothing after the ADC is quantized, on frames at -10 to +5 dB.

The specification rounds the fit fraction to nearest. On 400 frames
(seed 7) the fixed-point TS landed within 1/64 sample of the floating-point
TS in 397 frames (99.25%, target 99%), measured by
``python3 -m dv.model.ts_accuracy --frames 400`` (test
``model_ts_accuracy``). The two models chose different leading-edge lags in
2 frames. An earlier version of the specification truncated the fraction
toward zero, and then only 345 of the same 400 frames (86.25%) landed
within 1/64 sample.

Top-level results
-----------------

The self-test and the 24 top-level tests were run through
``scripts/run_tests.py`` on the inline build, and all of them pass. The 40
random frames of ``top_random40`` match the model in every record and
block (8,919 words). The worst verdict latency measured was 1,051 cycles,
at W = 1,024 with the snapshot on and AXI backpressure. ``model_ts_accuracy``
fails on its target, as described above, and ``model_rates`` fails on the
detection target.

Running
-------

Run the model checks and scripts from the repository root:

.. code-block:: sh

   python3 -m dv.model.selftest
   python3 -m dv.model.rates --frames 2000
   python3 -m dv.model.ts_accuracy --frames 400
   python3 -m dv.model.vectors --list

Run one top-level scenario, which builds the testbench against
``rtl/inline.f`` with ``scripts/vsim.mk``:

.. code-block:: sh

   python3 dv/tb/run_top.py snap_w1024_bp --seed 1

The vectors and the testbench binary go under ``build/model``.
