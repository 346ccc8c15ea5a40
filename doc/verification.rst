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

Two attacks place the attacker's pulses ahead of the true first path, at
-10 to +20 dB relative to it:

* Cicada sends random polarities, 3.3 to 10 samples early.
* Early-detect/late-commit sends a guessed-polarity head, then 0.5 to 2
  samples later a committed copy with the true polarity, which lands 3.3
  to 10 samples ahead of the true path. The committed copy builds a real
  CIR peak there, so the attack shortens the distance, and only the head
  tells it from an earlier path.

The attacker can be kept to chosen segments, which the rate population
and ``top_attack_seg1`` use for an attacker in segment 1 only.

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

The rate and timestamp measurements, the host threshold policy and how
frames are counted are described in the user guide (doc/user_guide.rst,
"Setting the checker thresholds"), which gives every figure with its
command. In short, the thresholds are chosen on seed set 11 and measured
on seed set 12 across spacing, segments, W, placement and drift, with
attacked frames drawn until 2,000 of each kind move the first path 1 m or
more.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Target
   * - ``model_rates``, false alarms
     - 17 of 1,902 legitimate frames with a path (0.89%), 98 of 2,000 with
       no path counted apart
     - at most 1%
   * - ``model_rates``, Cicada
     - 1,680 of 2,000 counted (84.0%), 47,198 drawn
     - at least 99%
   * - ``model_rates``, early-detect/late-commit
     - 479 of 2,000 counted (24.0%), 2,905 drawn
     - at least 99%
   * - ``model_ts_accuracy``, fixed-point against floating-point timestamp
     - 1,967 of 2,000 frames within 1/64 sample (98.35%), -10 to +5 dB
     - 99%

Both tests cap a frame at 1,024 pulses so that they run in CI.
``make rates-full`` and ``make ts-full`` run the same measurements at up to
16,384 pulses. The three missed targets are listed in
``dv/known_issues.txt``.

The timestamp script compares TS_Q6 with the floating-point twin, in which
nothing after the ADC is quantized. A frame counts as a miss when the
timestamps differ by more than 1/64 sample or when either model finds no
path. Of the 33 misses on seed 7, 12 have no path in either model, 1 has a
path in one model only, 12 have a different leading-edge lag and 8 differ
by more than 1/64 sample at the same lag. A second attempt changed only
host settings (``--fp-less`` and ``--thr-factor`` of the timestamp
script). FP_SHIFT one or two below the usual choice gave 98.30% and
97.50%, and THR_FACTOR 0x80 gave 98.00%. THR_FACTOR 0xFF gave 98.05%,
because 29 frames then have no path in either model, but 99.49% over the
1,971 frames where a model found a path. The test keeps THR_FACTOR 0xC0.

At full length, ``make ts-full FULL_JOBS=3`` (2,000 frames of up to 16,384
pulses, seed 7) gave 1,973 of 2,000 within 1/64 sample (98.65%), 8 frames
with no path in either model and 99.05% over the 1,992 frames with a path.
``make rates-full FULL_FRAMES=200 FULL_JOBS=3`` gave 1 false alarm in 197
frames with a path, 178 of 200 Cicada and 37 of 200
early-detect/late-commit frames detected (see the user guide).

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
