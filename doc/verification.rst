Marmande-UWB verification
=========================

Both builds are verified against one transaction-level reference model
written in Python from the interface specification alone. The model turns a
descriptor, a key, the MF taps, the fit templates and the frame's ADC
samples into the exact record, CIR snapshot and metrics block that the
block must write. A channel generator produces those samples, legitimate
or attacked, from fixed seeds. A SystemVerilog testbench replays the
samples into ``mrm_inline``, programs it over AXI4-Lite, plays the memory
on its AXI4 master and compares every written word with the model. A
second testbench does the same for ``mrm_verify`` through its stream port.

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
   * - ``N addr``
     - Drop the recorded write response at an address, so that a later
       ``T`` waits for a new write there
   * - ``I level``
     - Check that ``irq`` is at that level
   * - ``Z``
     - End

Every job of a scenario measures its verdict latency. ``run_top.py``
prints each frame's latency with its configuration (spacing, W, segments,
PLACE, blocks, pulses, SB_SPAN, NF_LOG2 and checker base) and names the
worst, and a frame whose verdict never comes is an error.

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
   * - ``top_checks_noise``
     - Six jobs with E_NOISE set so that coherence and the early-lag test
       each pass and fail, ES clamped at zero, the largest E_NOISE
     - Records and metrics bit-exact
   * - ``top_attack_seg1``
     - Attacker in segment 1 only, previous-segment placement
     - Records and metrics bit-exact
   * - ``top_rand_init_seed4``
     - Noisy W = 512 frame, seed 4
     - Record bit-exact from another initial state
   * - ``top_long_s{4_w512,8_w1024,16_w1024}_{pos,neg}``
     - Four 4,096-pulse segments (16,384 pulses) at +40 or -40 ppm,
       snapshot and metrics on, AXI backpressure, one gap chosen so that
       the position slips at it (the scenario fails unless the model
       confirms the slip)
     - Record, snapshot, metrics, trailers, latency
   * - ``top_short_s4_w256_nogap``, ``top_short_s4_w256_maxgap``
     - Spacing 4, W = 256, four 64-pulse segments, no gaps at -40 ppm, or
       gaps of 65,535 chips with PLACE = 1 at +40 ppm
     - Records and metrics bit-exact
   * - ``top_heavy_s4_w512``, ``top_heavy_s8_w1024``
     - One correlator task per cycle: four 4,096-pulse segments, no gaps,
       -40 ppm, PLACE = 1
     - Status OK (no OVERRUN) and every CIR word
   * - ``top_base448_reg``, ``top_base448_prev``
     - Spacing 4, W = 512, 16,384 pulses, checker base 448 by PLACE_LAG
       and by segment 1
     - Records and metrics bit-exact; the scenario fails unless the model
       gives base 448 with the first path inside the checked lags
   * - ``top_error_table``
     - INVALID, KEY (empty slot and a range below the mark), ABORTED,
       ZEROIZED and SAMPLE_GAP after binding, NO_PATH with both blocks,
       DMA_ERR on metrics data and on a record, MISSED with a two-slot ring
     - Records, IRQ_STATUS and ``irq`` after each, with every source
       enabled
   * - ``top_latency_sweep``
     - 60 back-to-back jobs with AXI backpressure over spacing, W, one or
       four segments, PLACE, blocks on and off, and the checker base at
       W - 64 with SB_SPAN 15 and 1,023
     - Verdict latency of each; the worst is printed
   * - ``model_ts_accuracy``
     - 2,000 frames across configurations, -10 to +5 dB
     - Timestamp target
   * - ``model_rates``
     - 500 frames of each kind across configurations
     - False-alarm and detection targets

Verify build testbench
----------------------

The verify build is tested at its own top level by ``dv/tb_verify``, which
reuses the interface, AXI4-Lite host, memory model and scoreboard of the
inline testbench. The model's verify mode (``dv/model/verify.py``) walks the
stream beat by beat with the binding, discard and error rules of the
specification, and forms each job's record and metrics block from the
samples the job bound to. Its self-test (``model_verify_selftest``) checks the
binding at every sample of a beat and across the 2^48 wrap, every SAMPLE_GAP
case, the drop rules, and the checker fields against the inline model with
PLACE_LAG set to the inline build's first path.

Because ``s_axis_tready`` stays low while no job is armed, the beats a job
sees do not depend on when it was armed, so the model needs no cycle timing.
The stream driver (``StreamDriver``) replays beat files with a given number
of idle cycles before each beat. A beat flagged as inside the span must be
accepted in the first cycle it is offered, and the beat with the span's
last sample starts the verdict latency measurement.

The verify scenarios add these commands to the program:

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``S file``
     - Queue a stream file on the driver
   * - ``E timeout``
     - Wait until the port has taken every queued beat
   * - ``U cycles``
     - Check that ``s_axis_tready`` stays low for that many cycles
   * - ``L limit``
     - Measure the verdict latency from the next beat that carries the
       span's last sample
   * - ``N addr beats``
     - Check that nothing was written at those addresses
   * - ``G addr value timeout``
     - Read until a counter register reaches the value

Every verify test ends with ``E``, so a beat that the model consumed but the
port never took fails the test, and with ``N`` over every snapshot address
and every metrics block of a job that did not end OK. The driver also fails
the test when the port takes beats in two cycles in a row.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``top_verify_random40``
     - 40 random frames: spacing 4, 8 and 16, one to four segments, W 256
       to 1,024, drift to 40 ppm, Cicada and early-detect/late-commit
       attacks, EARLIEST across the 2^48 wrap, random TVALID gaps, repeated
       tags, dropped captures, orphan beats, tag jumps before binding and
       after the span. At most 1,536 pulses a frame (4,096 in every tenth)
     - Every record and metrics word, CNT_SAT, verdict latency, no snapshot
       written
   * - ``top_verify_sample_gap``
     - Every SAMPLE_GAP case, wrap-safe, each followed by a job that runs
     - Records (FRAME_TS and SAT_CNT for bound jobs), next job bit-exact
   * - ``top_verify_short_capture``
     - A capture offered with no job armed, captures ending before EARLIEST,
       a capture whose TLAST beat ends at the span's last sample
     - ``s_axis_tready`` low, drops, CNT_FRAMES, records
   * - ``top_verify_armed_between``
     - The next job armed only after the previous capture ended
     - ``s_axis_tready`` low until armed, both records
   * - ``top_verify_full_rate``
     - 16,384 pulses at spacing 4, W 512, base 448, -40 ppm, one beat every
       two cycles, AXI backpressure
     - No stall in the span, verdict latency, record and metrics
   * - ``top_verify_latency_sweep``
     - Seven configurations over spacing, window and base at full rate
     - Verdict latency of each
   * - ``top_verify_long_gaps``
     - Four segments with gaps of up to 65,535 chips at +40 and -40 ppm
     - Records, metrics, latency, no stall in the span
   * - ``top_verify_bresp_error``
     - SLVERR on the metrics block, then on a record
     - Trailer error bit, DMA_ERR, DMA_ERR_INFO, RING_WR
   * - ``top_verify_queued``
     - Four jobs queued, four captures back to back
     - Records in order
   * - ``top_verify_abort``
     - Abort of an armed and a queued job, then of a bound job
     - ABORTED records, next job bit-exact
   * - ``top_verify_zeroize_mid_frame``
     - Zeroize of another slot, of the running job's slot, of an armed job's
       slot
     - ZEROIZED records, next job bit-exact
   * - ``top_verify_host_candidate``
     - A legitimate frame with the host's candidate, two frames of noise only
       (E_FLOOR above E, and E_NOISE above E) and an all-zero frame
     - PASS on the first, COHERENCE rejects on the others
   * - ``top_verify_jobs``
     - PLACE = 1, EARLY_EN clear, an empty key slot, a good job with SNAP_EN
     - INVALID, INVALID, KEY, OK with no snapshot
   * - ``top_verify_reset_mid_capture``, ``top_verify_reset_mid_burst``
     - Reset in mid-capture and in the metrics burst, then a register read
       and a tag beat in the first cycle after reset
     - Reset values, the capture held until a job is armed, next job
       bit-exact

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
   * - ``make rates``, false alarms
     - 17 of 1,902 legitimate frames with a path (0.89%), 98 of 2,000 with
       no path counted apart
     - at most 1%
   * - ``make rates``, Cicada
     - 1,680 of 2,000 counted (84.0%), 47,198 drawn
     - at least 99%
   * - ``make rates``, early-detect/late-commit
     - 479 of 2,000 counted (24.0%), 2,905 drawn
     - at least 99%
   * - ``model_ts_accuracy``, fixed-point against floating-point timestamp
     - 1,967 of 2,000 frames within 1/64 sample (98.35%), -10 to +5 dB
     - 99%

Both tests cap a frame at 1,024 pulses so that they run in CI, and the
CI test ``model_rates`` counts 500 frames of each kind (0.42% false alarms,
84.2% Cicada and 23.4% early-detect/late-commit detection).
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

Every test of ``dv/tests.txt`` runs in ``make ci``. On the inline build the
40 random frames of ``top_random40`` match the model in every record and
block (8,919 words), and the worst verdict latency of the sweep
``top_latency_sweep`` is 1,356 cycles, at spacing 16, W = 1,024, four
segments, PLACE = 1 and a checker base of 960. The checker base sets the
latency (about B / 2 cycles more than at a low base), while backpressure
and the snapshot do not. The 16,384-pulse frames give 913 to 1,102 cycles.
On the verify build the 40 random frames of ``top_verify_random40`` match
in every record and metrics word (2,384 words), and the worst latency is
204 cycles, with the checker base at W - 64. ``model_rates`` and
``model_ts_accuracy`` miss their targets and are listed in
``dv/known_issues.txt``.

Gate-level simulation
---------------------

A routed unit netlist is checked in two ways by ``make gls UNIT=<unit>``
(``scripts/gls.sh``), after its layout has run. The unit's own testbench
runs in Verilator on ``6_final.v`` from random initial state, as in the unit
tests, with cell models that Yosys builds from the typical-corner liberty
files. Verilator 5.052 builds the platform's own cell models, but on them
the derotator testbench reported 1,833,567 errors against none on the
liberty models, so the platform models are used only in Icarus. The bound
checkers are left out, because they probe RTL signals that the netlist does
not have. Icarus then starts the same netlist from X with the platform's own
cell models, holds every input but the clock and reset low, asserts reset
for four cycles and requires every single-bit output (the valid, ready, done
and interrupt signals) to be known two cycles after reset is released. The
check fails if no output is X before reset, because then the cells did not
start from X. Wider outputs are data and are only counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Testbench on the routed netlist
     - Reset from X
     - Measured by
   * - ``mrm_derot``
     - ``mrm_derot_tb`` passes: 27 frames, 1,472,280 samples, 0 errors
     - Passes, with every output known after reset
     - ``make gls UNIT=mrm_derot``

Only ``mrm_derot`` is set up in ``scripts/gls.sh`` so far. The testbenches
of ``mrm_regs``, ``mrm_sched``, ``mrm_corr`` and ``mrm_stsgen`` read
internal signals of the RTL, so they cannot run on a netlist as they are.

Running
-------

Run the model checks and scripts from the repository root:

.. code-block:: sh

   python3 -m dv.model.selftest
   python3 -m dv.model.rates --frames 2000 --seed 12
   python3 -m dv.model.ts_accuracy --frames 2000 --seed 7
   python3 -m dv.model.vectors --list

Run one top-level scenario, which builds the testbench against
``rtl/inline.f`` with ``scripts/vsim.mk``:

.. code-block:: sh

   python3 dv/tb/run_top.py snap_w1024_bp --seed 1

The vectors and the testbench binary go under ``build/model``.
