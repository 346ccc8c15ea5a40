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
   * - ``vectors``, ``span_vectors``, ``job_end_vectors``
     - Test scenarios, each written as a register program, ADC replay
       files and expected memory words (``span_vectors`` holds those of
       the span check, and ``job_end_vectors`` the job ends timed to the
       cycle in both builds)
   * - ``selftest``
     - Checks of the model against independent computations
   * - ``rates``, ``ts_accuracy``
     - Measurements of the rate and timestamp targets
   * - ``fp_error``
     - First-path error against the true path delay, and the search-back
       and peak-relative threshold studies

The cosine table is computed by the model from the rounding rule of the
specification and is not copied from the RTL. Every wide quantity is held
as a Python integer or a 64-bit NumPy integer, so no sum in the model can
overflow where the hardware does not.

The self-test checks register offsets and descriptor and record field
positions against ``rtl/include/mrm_defs.vh``, the AES-128 known answer of
FIPS-197 with the specification's counter and bit order, the derotation
against a complex rotation, the position accumulator, CIR and matched
filter against plain loops, the checker's block sizes, hand-worked
first-path cases (search-back, fit anchor and parabola, PK_LOG2, amplitude
rounding and the saturated FLOOR and THR), the first path of 300 random
CIRs against plain loops with four template pairs, and a clean frame end
to end.

Where the specification leaves a choice open, the model takes the
following reading:

* Cycle 0 of the timestamp is the cycle that follows the second rising
  edge after ``rst_n`` rises, so inputs driven in it are sampled on the
  third edge.
* The span of a job includes sample t_last + W.
* When OUTSIDE is set, every checker field of the record is zero except N.
* A NO_PATH record keeps RESID_Q6, SAT_CNT, FRAME_TS and STROBES, and its N
  is zero.
* How far SAT_CNT counts in a job that ends early is not fixed, because
  the specification gives no latency from an abort or zeroize write to
  the job end. The tests compare SAT_CNT of such a record with the rise of
  CNT_SAT over the job, which counts the same samples, and where they know
  the cycle of the write they hold it between the saturated samples that
  reached the port 64 cycles before the write and 64 cycles after it.
  Other inline tests end such jobs on frames with no saturated sample and
  compare the whole record.
* Whether an abort within a few cycles of the binding ends the job bound or
  unbound is not fixed either. The tests read the outcome from the record
  (FRAME_TS present or not) and check that CNT_FRAMES, CNT_IGNORED and the
  table generations follow it.
* An abort or a zeroize that meets the end of a job is decided by the cycle
  in which the record is handed to the DMA, which the ports show only as
  the VERDICT interrupt up to three cycles later. A zeroize takes effect
  within 16 cycles of its handshake. The specification gives no bound for an
  abort, and the tests hold an abort to the same one. An end taken 20 or more
  cycles before the VERDICT interrupt that the job raises without it must
  give the ABORTED or ZEROIZED record.
  A later end may give that record or the job's full result, and the tests
  accept whichever of the two memory matches whole.

Channel and attack generator
----------------------------

The pulse is a root-raised-cosine pulse with roll-off 0.5 at one chip per
two samples. The MF taps are that pulse sampled at k - 7.5 and scaled so the
largest tap is 127:

``0, 2, -2, 2, 2, -20, 20, 127, 127, 20, -20, 2, 2, -2, 2, 0``

The fit templates fit a parabola through the energies of the fit anchor A
and its two neighbours, so the fraction is the vertex of that parabola
measured from A:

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
     - -62
     - 124
     - -62
     - 0
     - 0
   * - TPL1
     - 0
     - 0
     - 0
     - -31
     - 0
     - 31
     - 0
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
-10 to +20 dB relative to it. Cicada sends random polarities 3.3 to 10
samples early.

Early-detect/late-commit is modelled as an attack that can be built. The
attacker learns a pulse's polarity only from the true pulse itself, so it
cannot commit before the main lobe of that pulse arrives. The main lobe
begins at the first zero of the pulse, 1.747 samples before its peak, and
the attacker needs a further detection latency of 0.5 to 2 samples. For
each pulse it sends one pulse advanced by 3.3 to 10 samples. The part of
that pulse before the commit time carries a guessed polarity and the part
from the commit time on carries the true polarity. Because the commit time
is at least 2.05 samples after the peak of the advanced pulse, only its
tail can be correct, and the coherent energy that it builds at the advanced
lag reaches the CIR through the outer MF taps. The drawn frames are split
into three variants in equal shares:

.. list-table::
   :header-rows: 1

   * - Variant
     - Head (before the commit time)
     - Committed part
   * - Head and commit at one scale
     - Guessed polarity at the attack power
     - True polarity at the attack power
   * - Commit raised
     - Guessed polarity at the attack power
     - True polarity, raised by a random share (0 to 1, in dB) of the way
       from the attack power to an ADC peak of 127 LSB
   * - Commit only
     - Nothing
     - True polarity, the MF taps reversed about the advanced lag and cut
       at the commit time, with the attack power per pulse

The commit-only waveform puts all of its energy where the far taps h[0]
to h[5] carry it to the advanced lag. When the commit time falls after
the last sample that any tap can carry there (shift plus latency above
9.75 samples), the attacker sends nothing.

The test ``model_attack_causal`` checks each variant at spacings of 4, 8
and 16 chips. It flips or redraws the true polarities of every pulse from
one pulse on and requires the waveform before that pulse's commit time to
be identical, flips single pulses and requires the first changed sample to
be at or after their commit time, and checks that the commit time lies 0.5
to 2 samples into the main lobe and that only the commit-only variant sends
nothing before it.

A third attack resends every pulse with its true polarity several times,
each copy j P - a samples late for whole j (P the pulse period), so that
the sequence sidelobes of all copies land a samples ahead of the true
path. A copy's samples before its pulse's commit time are not sent. The
same test checks it at spacings of 4, 8 and 16 chips with five copies
(11, 19, 27, 35 and 43 samples late at spacing 4 and a = 5): flips of the
true polarities from one pulse on leave every earlier sample before that
pulse's commit time unchanged, a single flip moves no sample before its
commit time, and every copy lies on the advanced lag's residue class.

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
       order and random ready delays on B and R, and writes timed to a
       cycle with address and data offered together
   * - ``MemSlave``
     - AXI4 memory with random AWREADY and WREADY, delayed B responses with
       a random BID, SLVERR or DECERR on an address range and OKAY or EXOKAY
       elsewhere; checks burst attributes, WLAST, the 4 KB rule, write data
       ahead of its address and at most four outstanding bursts
   * - ``Scoreboard``
     - Compares memory words with the model's expected words

The testbench also checks that every ready and valid output listed for
reset is low while the block is in reset and that the ready outputs are
still low in cycle 0, stops the run with a watchdog
(4,000,000 cycles unless ``+max_cycles`` is given) and measures verdict
latency from the cycle that carries the last pulse's nominal sample to the
first cycle with ``irq`` high, with only VERDICT enabled. A measured job
whose verdict has not come 2,048 cycles after that sample fails the test at
once, so a hung block fails in the time of one job rather than at the
watchdog. The verify testbench measures from the last sample of the span in
the same way.

The testbench keeps its own time base from the reset release, so the frame
timestamp of frame k is twice the cycle in which its frame-start edge was
driven. The scoreboard adds that timestamp to FRAME_TS and 64 times it to
TS_Q6 of the model's record, which the model writes for a frame timestamp of
zero.

The scoreboard fails a line of an expected file that does not parse and a
file that compares no word under a nonzero mask. When the program ends,
every word in the memory model must lie at an address that some expected
file named since the last reset, and it must not have been written again
after its last compare. An extra record, a word written twice, a block
written past its trailer or a block from a job that must write none
therefore fails the test. No burst may still owe write data at that point. Every program command must carry all of its
fields, and a line of an ADC or stream file that does not parse fails the
test instead of ending the replay early.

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
     - Read until the masked value matches. A read that is not OKAY fails.
   * - ``D cycles``
     - Wait
   * - ``F A|R|P cycle file``
     - Replay an ADC file from an absolute cycle, from a delay or from a
       delay after the last push
   * - ``L frame sample limit``
     - Measure the verdict latency of a frame (the limit must be 2,048)
   * - ``B aw w bdelay lo hi``
     - Ready percentages, largest B delay and error address range
   * - ``K beats``
     - Wait for that many more write data beats
   * - ``T addr timeout``
     - Wait for the write response covering an address
   * - ``X cycles``
     - Assert ``rst_n`` for that many cycles; the next command starts in
       the first cycle after reset ends
   * - ``C file [when]``
     - Compare memory with expected words, only when the condition holds
       if one is given
   * - ``V name addr lsb width``
     - Read a register and keep a field of it as a named value
   * - ``M name addr lsb width``
     - Keep a field of a written memory word as a named value
   * - ``Q left op right add when``
     - Check that the value ``left`` is ``eq``, ``le`` or ``ge`` to
       ``right`` plus ``add``, when the condition holds
   * - ``A name ref offset addr data resp``
     - AXI4-Lite write with address and data offered together in cycle
       ``ref`` plus ``offset``, which fails unless the port takes it in
       that cycle; the cycle is kept as ``name``
   * - ``N addr``
     - Drop the recorded write response at an address, so that a later
       ``T`` waits for a new write there
   * - ``I level``
     - Check that ``irq`` is at that level
   * - ``H timeout``
     - Wait for ``irq`` to rise and keep its cycle, counted from the last
       push. ``irq`` high when the command starts fails the test.
   * - ``Y P|H offset addr data resp``
     - AXI4-Lite write whose address and data are both taken in the cycle
       offset after the last push (``P``), or offset after the cycle that
       ``H`` kept, counted from the last push (``H``). A write taken in
       any other cycle fails the test.
   * - ``O file file [lead]``
     - Compare memory with the first expected file that it matches whole,
       or report the mismatches of the first. With lead, only the second
       file may match when the last ``Y`` write came lead cycles or more
       before the cycle that ``H`` kept.
   * - ``Z``
     - End. A program that has no ``Z`` line fails.

A term of ``Q`` and ``A`` is a number (decimal, or hexadecimal after
``0x``) or a named value written ``$name``, and a condition is ``-``
(always), ``$name`` (the value is not zero) or ``!$name`` (it is zero).
The testbench keeps the cycle in which the last DESC_PUSH write was taken
as ``push`` and, in the inline build, the cycle of the frame-start edge of
the last ``F`` command as ``edge``. Every ``Q`` prints the values it
compares, and the run ends with the count of checks and failures.

Every job of a scenario measures its verdict latency. ``run_top.py``
prints each frame's latency with its configuration (spacing, W, segments,
PLACE, blocks, pulses, SB_SPAN, NF_LOG2 and checker base) and names the
worst, and a frame whose verdict never comes is an error.

Tests
-----

Each test generates its vectors at run time from seed 1 unless stated and
runs from random initial state (``+verilator+rand+reset+2``). A test whose
design is missing, whose build fails or whose run times out fails.

A test listed in ``dv/known_issues.txt`` is reported as a known issue only
when it ends by itself with its own TEST FAILED line. ``run_top.py`` and
``run_verify.py`` end a run that a failed assertion stops with TEST FAILED. If a listed test times
out, is killed by a signal, cannot start or prints no verdict, it fails the
run like any other test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``model_selftest``
     - Model only
     - Model against independent computations
   * - ``model_attack_causal``
     - Attack generator only, three variants at three spacings
     - No true polarity reaches a sample before its commit time
   * - ``model_span_alias``
     - Model only, spacing 4, W = 512, 1,024 pulses, a +5 dB path and a
       +11 dB path 8 samples later, with and without a guessed head
     - Alias pair sums against a direct count, the span candidate's
       predictor within 4 noise deviations, the head rejected, the
       over-energy count passing a stronger path inside the span and
       failing a guessed head, and the predictor's bias and spread on 45
       legitimate frames
   * - ``model_span_review``
     - Model only, the span check's review cases: a guessed head before a
       late twin, delayed copies, a verify candidate on noise, far paths
       at up to 16,384 pulses, a 60 ppb carrier residual, a noise-free
       frame, N = 64 at spacing 4, and F at both ends of the checked lags
     - One descriptor per validation rule, overflow towards a failing lag,
       JITTER and RECIP against floating point, the predictor against an
       exact floating-point solve, and the REASON bits of each case
   * - ``model_span_narrow``
     - Model only, the width test: single noise-free paths at 64 fractions
       through taps 6 to 9, hand-worked cases at the limit and the gate,
       and four noise-free frames at spacing 8
     - The in-phase neighbour share of one path above NARROW_FRAC / 16,
       the bit-exact decision against floating point, the field placement
       and validation, and SPAN clear on the frames
   * - ``model_span_cases``
     - Model only, the span check's corner cases: a weak first path 2
       samples ahead of a path 8 dB stronger, a dense tail of weak paths
       33 to 199 samples after the first at spacing 4, a -3 dB path past
       the tested reach, a +6 dB path 2 samples late at the 60 ppb residual
       bound, the generator's delayed copies, a zero noise estimate,
       attackers at +20 and +28 dB that clip the ADC, equal residuals and
       64-pulse frames at every spacing
     - Legitimate frames pass and no attacked frame passes 1 m ahead, the
       host's depth rule, a zero estimate raised to the noise floor and
       valid in both builds, JITTER of equal residuals zero, RECIP of
       N = 64 within 16 bits, and placement from one 64-pulse segment
       INVALID. The test is listed in ``dv/known_issues.txt``, because the
       dense tail of design review row T2 fails SPAN and PRE on legitimate
       frames
   * - ``model_verify_span``
     - Model only, the verify build's span check: a noise-free single-path
       CIR correlated by hand, the frame of design review row Q4 (N =
       4,096, true path at -5 dB, commit-only attacker at +20 dB) with its
       legitimate twin, and one legitimate frame scored by the rate script
     - The host's sidelobe-free energy against the hand-summed values and
       its verdict on a sidelobe and on the path, the Q4 candidate 5
       samples early rejected and the one on the true peak passing, and
       the rate script's verdict independent of the block's own first
       path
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
   * - ``top_abort_sat``
     - 48 bound jobs with a saturated sample every 3 to 6 samples, ended
       alternately by CTRL.ABORT and by a zeroize of their slot 140 to 989
       cycles after the frame-start edge (every phase of four cycles, 184
       to 1,033 cycles after the push), each followed by a job on the same
       slot
     - ABORTED and ZEROIZED records with FRAME_TS, SAT_CNT equal to the
       rise of CNT_SAT and within the samples sent, next jobs bit-exact
   * - ``top_abort_bind``
     - New MF taps and fit templates committed before each of 13 jobs, and
       CTRL.ABORT taken from 4 cycles before to 8 cycles after the job's
       frame-start edge, then a job that needs the same generations
     - The record bound or not, and CNT_FRAMES, CNT_IGNORED, MF_COMMIT,
       FP_COMMIT and STATUS pending bits agreeing with it, before and
       after the next job arms; the next job swaps the sets and is
       bit-exact
   * - ``top_sample_gap``
     - ``adc_valid`` low in mid-span, then a new job
     - SAMPLE_GAP record, next job bit-exact
   * - ``top_zeroize_mid_frame``
     - Zeroize of another slot, then of the running job's slot
     - ZEROIZED record, KEY_STATUS, next job on a new key bit-exact
   * - ``top_abort_chk_done``, ``top_zeroize_chk_done``
     - W = 256, 96 pulses at spacing 8, with the span check on at
       ALIAS_DEPTH 0 and off. The job is run to its end once to keep the
       cycle of its VERDICT interrupt, then replayed on the same frame and
       key with CTRL.ABORT in each cycle from 16 to 1 before that cycle, or
       KEY_CMD.ZEROIZE of its slot from 28 to 1 before it, then a job on
       another frame
     - Each record ABORTED or ZEROIZED, or the full result with its
       metrics block as the model gives it when the end came too late,
       following jobs bit-exact, no assertion fired
   * - ``top_abort_chk_eval``, ``top_zeroize_chk_eval``
     - The jobs of ``top_abort_chk_done`` ended in each cycle from 400
       before the VERDICT interrupt up to the first cycle of that test,
       over the checker's evaluation at F and the span check
     - As ``top_abort_chk_done``
   * - ``top_edges_and_errors``
     - Tap, template and commit writes while a commit waits, register
       errors (read-only, unmapped, WSTRB, RING_RD), counter range at
       2^128, an edge before EARLIEST, strobes in mid-job
     - SLVERR, generations, KEY record, EXHAUSTED, CNT_IGNORED, STROBES and
       CNT_IN_JOB
   * - ``top_random40``
     - 40 frames with random spacing, segments, gaps, window, drift, DC
       window, placement, blocks, SNR and attacks. The span fields are
       drawn from a generator of their own, so the frames stay as they
       were. The span check is off in about a quarter of the jobs and at
       the host policy or at random legal values in the rest
     - Every record and block bit-exact, mismatches listed per frame,
       CNT_FRAMES and CNT_SAT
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
   * - ``top_ring_tight_2``, ``top_ring_tight_3``
     - About 195 short jobs each on a record ring of two or three slots.
       The next job is pushed at every cycle from 28 cycles before to 4
       after the REC_WRITTEN interrupt of the record that fills the ring,
       the host's release is placed at every cycle from 40 cycles before
       to 8 after the BLOCK_DONE interrupt of a job with a metrics block,
       and a push and a release follow each other 3 to 14 cycles apart in
       both orders
     - Records bit-exact in slot order and RING_WR after each. The memory
       model of both testbenches fails a record burst into a slot that
       RING_RD has not released or out of slot order. While the ring is
       held full: STATUS and QUEUE show the job waiting and not armed, an
       edge counts in CNT_MISSED and raises IRQ MISSED (in CNT_IGNORED
       with no job queued), and all four edge counters match the edges
       sent
   * - ``top_latency_sweep``
     - 60 back-to-back jobs with AXI backpressure over spacing, W, one or
       four segments, PLACE, blocks on and off, and the checker base at
       W - 64 with SB_SPAN 15 and 1,023. The span check is on at its most
       tested lags and the largest depth that N allows
     - Verdict latency of each; the worst is printed
   * - ``model_ts_accuracy``, ``model_ts_accuracy_seed8``,
       ``model_ts_accuracy_seed9``
     - 2,000 frames across configurations, -10 to +5 dB, on seed sets 7,
       8 and 9
     - Timestamp target
   * - ``model_rates``
     - 500 frames of each target attack and 500 legitimate frames across
       configurations, seed set 12, inline build, with the shipped checker
       and the span check at the host policy
     - No more false alarms or misses than the committed model gave on the
       same frames (a regression check of the span check; ``make rates``
       decides the targets)
   * - ``model_rates_no_span``
     - The same frames with the span check off and all 16 MF taps, so only
       the tests at F decide
     - The same regression for the tests at F alone
   * - ``model_rates_selftest``
     - Hand-made attacked frames for each counting condition, the 95%
       intervals against textbook values, the far-path, carrier-error and
       delayed-copy draws and the regression limits
     - Counting and reporting of the rate script

Three tests run every attack kind and variant at the top level.
``top_attack_variants`` replays twelve inline frames of Cicada and of each
early-detect/late-commit variant at spacings of 4, 8 and 16 chips, from -10
to +20 dB over the true path and with 64 to 4,096 checked pulses, under the
host policy. ``top_verify_attack_variants`` runs the same cases in the
verify build with the attacked frame's first path in the inline model as
the host's candidate. Each frame is drawn with its unattacked twin, and the
generator stops unless the attacker moves the first path 3.3 samples
earlier inside the checked lags (one sample for the raised frame at -10 dB)
and unless that frame and the Cicada frame at +20 dB clip the ADC where the
twin does not. The commit-only frame at 4,096 pulses takes PK_LOG2 = 0, so
the far MF taps can carry its energy to earlier lags. ``top_alias_s4`` runs
three legitimate frames at spacing 4. Two have paths up to 48 and 32
samples late (the second with 64 pulses), and the generator stops unless
they at least double E at the first path. The third has a weak first path
2.5 samples ahead of a path 6 dB stronger, which must be reported. The note
lines of each program give the model's verdict. Every record, snapshot and
metrics word of the three tests matches the model (``python3
scripts/run_tests.py -j 2 top_attack_variants top_alias_s4
top_verify_attack_variants``). In the inline run the model passes five of
the twelve attacked frames (Cicada at 0 dB, the raised frame at -10 dB and
the three commit-only frames) and rejects both late-path frames of
``top_alias_s4`` for over-energy, although they are legitimate.

First-path tests
~~~~~~~~~~~~~~~~

The tests below run the first path at the top level in the cases that the
other tests do not reach. Apart from the sweep, each scenario stops at
generation unless the model confirms the case it is built for (the
checker base, the saturated field, the anchor at lag 0, the fraction that
the initial term moves), so a change to the model cannot turn one of them
into an ordinary frame unnoticed. Fields not named are those of the host policy (THR_FACTOR
0xC0, THR_MIN 1,024, PK_LOG2 4 and SB_SPAN 31).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``top_worst_place_pk4``, ``top_worst_place_pk1``
     - W = 1,024, four segments with GAP0 = 0, PLACE = 1, SB_SPAN = 1,023
       and PK_LOG2 4 or 1, at spacing 8 (-40 ppm) and 16 (+40 ppm). The
       first path is near lag 21 and a path 1.6 dB stronger 980 samples
       later puts the peak near lag 1,001, so both searches run back over
       almost the whole window, and segment 1 places the checker base at 0
     - Record, snapshot and metrics bit-exact (status OK, so no OVERRUN),
       verdict latency against 2,048 cycles
   * - ``top_latency_sweep_fp``
     - The grid of ``top_latency_sweep`` with PK_LOG2 = 1 and
       SB_SPAN = 1,023 on every job, the checker base at W - 64, a first
       path near lag 21 with the peak at W - 22, and the span check on as
       in ``top_latency_sweep``
     - Verdict latency of each of the 60 jobs, records and blocks
       bit-exact
   * - ``top_record_saturation``
     - Strong frames at FP_SHIFT = 0: THR from the floor above 2^32 - 1
       with FLOOR below it, FLOOR and THR both above it at THR_FACTOR 0x10,
       and THR from the peak above it at PK_LOG2 = 1
     - FLOOR and THR read 0xFFFFFFFF where they exceed 2^32 - 1, FP_Q6,
       verdict and metrics bit-exact
   * - ``top_fp_lag0``
     - Matched-filter peak centred on lag 0, NF_LOG2 = 8,
       PLACE_LAG = PRE_OFFSET = EARLY_SPAN = 0
     - Leading edge and fit anchor at lag 0 with e[-1] taken as zero, the
       checker at lag 0, record and metrics bit-exact
   * - ``top_fp_tpl_offset``
     - Templates TPL1 = (0, 0, 0, 0, -127, 0, 0, 0) and TPL0 = (0, 0, 0,
       -127, 127, 0, 0, 0), whose words do not sum to zero. A frame with
       the anchor at lag 0 and THR_FACTOR = 0, then a frame with THR_MIN
       chosen so that the fraction (-904 in 1/1024) and FP_Q6 (7,176)
       would change (to -905 and 7,175) if the initial term were added
       instead of subtracted
     - FP_Q6 of -64 (0xFFFFFFC0) and its TS_Q6, then the second record,
       both bit-exact
   * - ``top_thr_zero``
     - Noise-free frame whose floor lags hold exactly zero, THR_MIN = 0,
       with PK_LOG2 = 0 (THR = 0) and PK_LOG2 = 4
     - Records and metrics bit-exact. With THR = 0 every lag of the
       search-back range has some energy, so the first path is the start
       of the range, 31 lags ahead of the peak. With PK_LOG2 = 4 the first
       path of the same frame moves from lag 82 to lag 112, next to the
       peak

Note that the shipped templates never give a negative FP_Q6. At A = 0
the fit takes ``u[-1] = -THR``, which is at most ``u[1]``, so NUM is not negative,
and a negative FP_Q6 needs templates of your own. Note also that lag 0 is
a floor lag, so F is at least e[0] / 2^NF_LOG2. With THR_FACTOR 0xC0 a
first path at lag 0 therefore needs NF_LOG2 of 4 or more, and
``top_fp_lag0`` uses 8.

All seven tests pass, with ``top_random40`` and ``top_latency_sweep``
also passing in the same run
(``python3 scripts/run_tests.py -j 3 top_build top_worst_place_pk4
top_worst_place_pk1 top_latency_sweep_fp top_record_saturation
top_fp_lag0 top_fp_tpl_offset top_thr_zero top_random40
top_latency_sweep``). The worst placement gives 1,094 cycles at spacing 8
and 1,093 cycles at spacing 16 with either PK_LOG2. The worst latency of
``top_latency_sweep_fp`` is 1,356 cycles at spacing 16, W = 1,024, four
segments, PLACE = 0 and a checker base of 960, the same as
``top_latency_sweep``. The first 48 jobs of the two sweeps replay the
same frames, and on them PK_LOG2 = 1 and SB_SPAN = 1,023 add at most
8 cycles. These latencies were measured before the sweeps ran the span
check (see Top-level results).

Span check scenarios
~~~~~~~~~~~~~~~~~~~~

The span check has scenarios of its own in both builds, written in
``dv/model/span_vectors.py`` and ``dv/model/span_verify_vectors.py``. Each
scenario commits MF taps 6 to 9 only, as the span check requires, and sets
the span fields by the host policy of the user guide unless a case needs
other values. A case that must show a verdict is drawn until the model's
record of the frame meets its condition, and the generator stops when no
draw does or when the replayed frame gives another record. It also stops
when no frame of the scenario sets the reason bits named below, so a
change of the model cannot turn these cases into ordinary frames
unnoticed. Every record and metrics word, the span beats included, is
compared with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``top_span_attacks``
     - Cicada and every early-detect/late-commit variant of
       ``top_attack_variants``, with the span check on
     - Bit-exact, SPAN and PRE each set by some frame
   * - ``top_span_review``
     - A late twin moved back onto the true path with a raised commit,
       sidelobes of delayed true-polarity copies ahead of a -5 dB path
       (N = 128, spacing 4), the generator's delayed-copy attack with
       copies past the alias depth (N = 64, spacing 8), a legitimate first
       path with a stronger class path 16 samples later, a +11 dB path
       aliased onto a +5 dB first path at spacing 4 and depth 8, and 64
       pulses at spacing 4 with a strong ghost
     - Bit-exact, SPAN, PRE and WEAK each set by some frame
   * - ``top_span_channels``
     - A -3 dB path 72 samples later at N = 4,096 and spacing 4, a +6 dB
       path 2 samples after the first with a 60 ppb carrier residual at
       N = 16,384 (spacing 8 and spacing 4), and floor lags exactly zero
       under the span fields of a working modem's noise estimate and of an
       estimate of zero, with AXI backpressure
     - Bit-exact, every frame with status OK. Status OK does not mean PASS,
       and the model gives PRE on the residual frame at spacing 4. If the
       fields from the zero estimate fail validation, that job is run as an
       INVALID record instead
   * - ``top_span_lags``
     - F + CHK_SPAN at checked lag 63 and one lag past it, on an attacked
       and on a legitimate frame, F five lags after the checker base with
       PRE_SPAN = 10, the width test on a single path at PK_LOG2 = 1 with
       each neighbour left out in turn, and a raised commit that leaves a
       narrow first path
     - Bit-exact, SPAN and OUTSIDE each set by some frame
   * - ``top_span_invalid``
     - A span job while taps outside 6 to 9 are active, then every
       validation rule of the span fields once, then jobs at the legal
       limit of each bounded field
     - INVALID records, then the jobs at the limits bit-exact
   * - ``top_span_zeroize``
     - Zeroize of another slot, then of the running span job's slot in
       mid-frame, then a clean job
     - KEY_STATUS, the ZEROIZED record, next job bit-exact
   * - ``top_span_abort_alias``, ``top_span_zeroize_alias``
     - A span job of 64 pulses at spacing 8, W = 256, with descriptor
       words 30 and 31 of 0x76949327 and 0x02450349 (ALIAS_DEPTH 2), ended
       by CTRL.ABORT or by KEY_CMD.ZEROIZE of its slot in each cycle from
       1,670 to 1,700 after its push, while the alias engine gives its
       results, then the same job at ALIAS_DEPTH 0 ended in each cycle
       from 140 to 90 before its VERDICT interrupt, each group followed by
       a clean job. The frame-start edge comes 48 cycles after the push
     - Records and the next jobs as in ``top_abort_chk_done``, no
       assertion fired
   * - ``top_span_off_depth``
     - Seven jobs with SPAN_EN clear and ALIAS_DEPTH 9 to 15, the other
       span fields at the host policy, 64, 256 and 1,024 pulses
     - Records and metrics bit-exact, and equal in the model to those with
       every span field cleared
   * - ``top_span_reset``
     - Reset in mid-frame and 1,300 cycles after the last pulse, while the
       first path and the checker finish, each followed by register reads
       from the first cycle after reset and a clean span job
     - Reset values, next job bit-exact

The random and sweep scenarios of both builds (``top_random40``,
``top_verify_random40``, ``top_latency_sweep``, ``top_latency_sweep_fp``
and ``top_verify_latency_sweep``) also run the span check, as their rows
state. ``run_top.py`` prints ALIAS_DEPTH, PRE_SPAN and CHK_SPAN with the
configuration of every job that has the span check on. The verify
scenarios are listed with the verify build testbench below.

Correlator write-back spacing test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``corr_wb_space`` runs the correlator testbench ``mrm_corr_tb`` at full size
(LANES = 128, W = 1,024) in the build of ``corr_full``, with the scenario
``wb_space``. Its expected sums are the testbench's direct sums over the
pulses and samples it drives. In every correlator test the testbench fails
any write-back row that comes less than LANES / MRM_FP_PAR cycles after the
row before, across job ends too, and the bound checker asserts the same
(``a_wb_spacing``).

.. list-table::
   :header-rows: 1

   * - Frame
     - Stimulus
     - Checked
   * - Write-back burst
     - Segment 1 of 72 pulses, the first 64 two samples apart, far above
       one task per cycle, the rest at the full-load spacing of 16 samples,
       then a gap of 2,048 samples and a segment 2 of 4 pulses, PLACE = 1.
       The backlog delays the lower rows of segment 1's last pulse, while
       its upper rows are ready on time
     - Every write-back row and every row read after the frame equal to
       the direct sums, no OVERRUN, the hold met at least once, and the
       closest rows exactly 32 cycles apart, because the held row is then
       the oldest ready task
   * - Write-back flood
     - Two segments of 32 pulses at the full-load spacing, PLACE = 1, with
       SEG1_LAST on every pulse of segment 1. Every task of segment 1 is
       then a write-back task, and only one can issue per 32 cycles
     - OVERRUN, and no two write-back rows closer than 32 cycles
   * - Placed after flood
     - A legal placed frame
     - Write-back rows and every row equal to the direct sums
   * - Write-back every pulse, lead 4, 16 and 64
     - Three frames at W = 256, PLACE = 1, SEG1_LAST on every pulse of
       segment 1, pulses 128 to 256 samples apart, and each event offered
       only 4, 16 or 64 samples ahead of its pulse, so rows wait on the
       event bus and take the write-back flag from it
     - No OVERRUN, every row written back once for each of its pulses
       that writes back, the n-th write-back of a row equal to the sum
       over the pulses up to the n-th that writes back, and every row read
       after the frame
   * - Write-back every fourth pulse
     - W = 512, PLACE = 1, SEG1_LAST on every fourth pulse of segment 1,
       pulses 64 to 80 samples apart, so younger rows with ordinary tasks
       are ready while an older write-back row is held
     - As above, and at least one task issued past an older held row
       (``c_wb_hold_passed``). The checker asserts that a task issues
       whenever a row that is not held is ready (``a_issue_when_ready``)
   * - Two segments unplaced
     - The same frame with PLACE = 0
     - No write-back row, every row equal to the direct sums

The correlator before the hold was added fails the first frame, with two
write-back rows 9 cycles apart and no OVERRUN, which is the overlap that
the fp reader cannot take. It was run once on a copy of the tree with the
correlator and its checker from commit 3cec069 and this testbench, without
the check on the hold, which reads a counter of the new checker.

Checker unit tests
~~~~~~~~~~~~~~~~~~

The ``chk_`` tests run ``mrm_chk`` alone in ``dv/units/chk/tb_chk.sv``.
For each test, ``dv/units/chk/chk_vectors.py`` writes a few jobs, each with
its descriptor, matched-filter samples, scheduler pulse events and
first-path strobes, and ``dv/units/chk/run.py`` builds the testbench and
replays them. The testbench drives the events with random stalls and reads
the metrics block in random order with random gaps.

The expected values come from the reference model. The pulse positions,
the block split, the per-lag and block sums and the metrics and tests are
computed by ``core.pulse_positions``, ``core.block_index``,
``core.checker_accumulate`` and ``core.checker_metrics``. The record fields
are then read back from the model's record packing (``fields.pack_record``)
at the widths of the checker's ports, so EARLY saturates as in the record
and T is compared in its 26 bits. The test itself adds only the checker base
of the specification's Checker section and the beat layout of the metrics
block. The noise energy and the thresholds of a job are placed at or next
to their boundaries from the model's metrics of that job.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``chk_seg64_sp4``
     - One segment of 64 pulses at spacing 4, W = 512, one clean job and
       one whose path polarities are flipped at random
   * - ``chk_sp8_4096``, ``chk_sp4_4096``
     - 4,096 pulses at spacing 8 (W = 1,024) and at spacing 4 with
       -40 ppm drift (W = 512), the checker base at W - 64
   * - ``chk_n_odd``
     - 177 and 195 checked pulses in two and three segments at +-40 ppm,
       so the blocks differ in size
   * - ``chk_outside``
     - First path at offsets 64, 70, -3, -1, EARLY_SPAN - 1, EARLY_SPAN
       and 63 from the base
   * - ``chk_efloor``
     - Weak paths with E_FLOOR equal to ES, one below it and 0xFFFF either
       side of it
   * - ``chk_place1``
     - PLACE = 1 with the placing lag inside the window, below PRE_OFFSET,
       near W and after the first checked pulse has reached the checker,
       and with segment 1 without a path
   * - ``chk_noise``, ``chk_noise_max``
     - E_NOISE at the clamp boundaries of ES and EX, a strong path inside
       the early span, EARLY_SPAN = 0 with the correction on, and clipped
       noise over 4,096 pulses with EARLY_SPAN = 63, so the exact EARLY is
       above 2^32 - 1 and E_NOISE reaches 2^32 - 1
   * - ``chk_zero_block``
     - Blocks whose sum at F shifts to zero, so z_r = 0 and the block must
       not agree
   * - ``chk_no_path``
     - ``fp_no_path`` set with ``fp_done``
   * - ``chk_verify``
     - DELAY_EN = 0 at spacings 4, 8 and 16, with F = PLACE_LAG
   * - ``chk_seq_end``, ``chk_reset``
     - Jobs ended by ``seq_end`` or by reset while samples arrive, while the
       metrics are evaluated and in the middle of a lag group, each followed
       by a normal job, armed in the first cycle after a reset
   * - ``chk_overrun``
     - Events held until the checked samples have left the window, then a
       normal job
   * - ``chk_random_1`` to ``chk_random_3``
     - Four jobs each with random spacing, W, one to three segments,
       attacks and noise correction
   * - ``chk_span_verify_jobs``
     - DELAY_EN = 0 with span fields that pass the verify build's
       validation, at spacings 4, 8 and 16, three of the jobs with
       PRE_OFFSET of 59 to 63 so that the span check meets the OUTSIDE rule
       past lag 63
   * - ``chk_span_outside_jobs``
     - Inline jobs whose tested lags pass lag 63 (F at 60 to 63 from the
       base with CHK_SPAN 4 down to 1), a NO_PATH job and a job whose F
       lies outside the checked lags
   * - ``chk_end_at_done``, ``chk_verify_end_at_done``
     - Jobs ended by ``seq_end`` in the cycle in which the done is due,
       with SPAN_EN clear and with the span check on, each followed by a
       normal job
   * - ``chk_end_at_overrun``
     - Jobs ended in the cycle of the overrun and in the cycle of the task
       that overruns, each followed by a normal job
   * - ``chk_end_at_alias``
     - Inline span jobs at ALIAS_DEPTH 2 and 0, with span beats streamed
       into the alias engine, ended in the cycle of its first result, each
       followed by a normal job
   * - ``chk_span_off_depth``
     - SPAN_EN clear with ALIAS_DEPTH 9, 15 and between, and the other span
       fields anywhere in their widths

Every job that completes is checked for one ``chk_done`` pulse and for its
ten record fields against the model, once at ``chk_done`` and again after
the metrics read, and every metrics beat is compared with the model. An
ended job must give neither ``chk_done`` nor ``chk_overrun``. Each job prints
its comparisons and mismatches, and the test ends with the count of fields
compared with the model and of mismatches before TEST PASSED or TEST FAILED.
A test that compares no field fails.

The span fields of every job are packed by the model's own field table,
and the testbench reads the span beats after the 128 metrics beats with
the same random gaps. Every inline span job that completes is built to
meet the OUTSIDE rule or to have no path. The jobs of ``chk_end_at_alias``
stream span beats into the alias engine but end before any span result,
so below the top level no alias result is compared inside the checker,
and only the engine's own unit tests and the top-level tests compare
them. The testbench binds the checkers of the span path, the polarity
sums, the alias engine and the span unit as well as the checker's own.

For a NO_PATH job, ``chk_n`` is compared with the number of checked
pulses, ``chk_base`` with the base and the other fields with zero, because
the specification has the checker sum every checked pulse whatever the
first path. The model's NO_PATH record has N zero, and that record is
compared at the top level.

All 18 tests pass (``python3 scripts/run_tests.py -j 2 'chk_*'``), with
1,300 record field and 8,320 metrics beat comparisons over 65 completed
jobs and no mismatch. The vector files, expected values included, are the
same byte for byte as those written before the tests took the model, when
a separate Python reference in ``dv/units/chk`` gave the expected values.
The two also agreed on seeds 4 to 43 of the random scenario and on seeds 2
to 4 of ``outside``, ``efloor``, ``place1``, ``noise``, ``noise_max`` and
``zero_block``, a comparison that was run once and is not in the suite.
These counts were taken before the span check and its two jobs tests were
added.

The 35 rows of ``dv/mutants/mutants.tsv`` whose test is a ``chk_`` test
were run with the model's expected values (``make mutants MUTANT_JOBS=2
MUTANT_IDS="..."``). 31 are killed and none survives. The other 4 (m032,
m259, m264 and m333) pass their test and stay equivalent by the eqy proofs
named in the table, which were not run again. 25 of the kills fail
on field or beat mismatches against the model (m173 and m174 also reach
the testbench's job time-out), and 6 (m012, m233, m236,
m240, m250 and m403) stop first at an assertion of the bound checker.

Polarity sum unit tests
~~~~~~~~~~~~~~~~~~~~~~~

The ``chk_pairs_*`` tests drive ``mrm_chk_pairs`` alone with the events
that the checker would take. ``dv/units/chk_pairs/pairs_vectors.py`` writes
each job's positions, polarities and checked flags, and the expected value
of every read address from ``core.alias_pairs`` and
``core.sequence_correlation``. Positions come from ``core.pulse_positions``
except in one directed job. The testbench sends checked events four to
eight cycles apart (four in 30% of them), unchecked ones every cycle in 30%
of them and otherwise with gaps of one to five cycles. It sets the unused
event bits at random and changes ``spacing`` and ``alias_depth`` after the
job start. After ``done`` it checks the flat outputs ``pair_sums`` and
``corr_sums`` at all 256 read addresses of the model's layout, from a random
first one and holes included, and each correlation sum C(d) together with
its mirror C(-d). Every sum must be zero in reset and in the cycle after a
job end.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``chk_pairs_random``
     - Two jobs at each of D = 0, 1, 4 and 8, with random spacing, one to
       four segments of 64 to 400 pulses, gaps of 0, 1, 2 or up to 400
       chips, drift within +-40 ppm, and PLACE = 1 in about half of them
   * - ``chk_pairs_gap``
     - Four segments at three spacings with gaps of 0 (exact partners
       across the boundary), 1, 2, 3, 5 and 37 chips, all pulses checked
       and segment 1 unchecked
   * - ``chk_pairs_slip``
     - Drift of +2^21, -2^21 and +2^23 in Q.30, far beyond the
       specification's limit so that a slip falls every few dozen pulses,
       4,096 pulses at +-40 ppm, and a directed job whose slips of +1 and
       -1 sample cancel, so pairs across both are exact again
   * - ``chk_pairs_short``
     - 64 pulses at each spacing, and 64 checked pulses after 64 unchecked
       ones
   * - ``chk_pairs_full``
     - 16,384 pulses at D = 8 with random polarities, with equal
       polarities (sums near +N) and with alternating ones (odd offsets
       near -N)
   * - ``chk_pairs_back``
     - Eight jobs, three of them ended by ``job_end`` after 5 pulses, in
       mid-stream and while the history drains
   * - ``chk_pairs_reset``
     - Reset in mid-stream and while the history drains, each followed by
       a read or by the next job start in the first cycle after reset

Every checked job must raise ``done`` within 72 cycles of its last event
and hold it until the job end, and ``done`` must fall in the cycle after
the job end. The next job starts in the cycle after the job end, except
that after every other ended job the testbench first checks for 42 cycles
that ``done`` stays low. Where a read follows a reset, every address must
read zero. All seven tests passed (``make test JOBS=3
TESTS='chk_pairs_*'``). Seeds 2 to 11 of the ``random``, ``back``,
``reset``, ``gap``, ``short`` and ``slip`` cases, with the same seed for
the testbench, also passed in a run outside the suite. The longest time
from the last event to ``done`` was 72 cycles in every test. Note that
these results were recorded while the unit still had its read port, before
it was connected in the checker with flat outputs.

Planted faults, each applied to a copy of the unit and run against the
tests named, were all caught: the exact-partner compare forced true
(``gap``, ``slip``, ``random``), a drain one step short (``short``,
``random``, by ``a_done_complete``), the sign of the pair products
dropped (``random``, ``short``), a later partner taken as exact whenever
it is present (``gap``, ``slip``), the correlation mask taken from D
instead of 2 D (``random``), the checked flag ignored (``gap``, ``short``,
``back``), a job end that clears only the running flag (``back``,
``reset``),
the sums not cleared at a job start (``back``, ``random``, by
``a_start_clears``), every counter of an adder written in every phase
(``random``, ``short``), a drain that steps every cycle (``random``,
``short``, by ``a_anchor_pace``) and ``done`` raised in the first counter
phase (``random``, ``short``, ``back``, by ``a_done_complete``). A
testbench copy that sends checked events one or two cycles apart stops at
``a_checked_pace``. These faults are not rows of
``dv/mutants/mutants.tsv``.

Span check unit tests
~~~~~~~~~~~~~~~~~~~~~

Each unit of the span check has its own testbench, and the expected values
come from the reference model unless stated. The lag results, alias
results and residual sums that a unit takes from its neighbours are
driven by the testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
   * - ``sched_jitter``
     - ``mrm_sched_tb`` on the build of ``sched_unit``, with directed and
       random jobs from ``dv/units/sched/jitter_cases.py``
     - S1 and S2 of the pulse residuals over the checked pulses against
       the testbench's own sums, as in every ``sched_unit`` job, and those
       against ``core.pulse_positions``, no valid sums after a job that
       ended early, and no sums of the previous job left valid after a
       start
   * - ``fp_span``
     - ``mrm_fp`` in ``mrm_fp_span_tb`` with generated CIRs (a path and
       its copies on the residue class under a noise floor) and row reads
       answered after a fixed latency with DMA answers between. The cases
       are the full window at the largest depth and span, the smallest
       window, first paths at the window's ends, class lags at exactly W
       and at -1, short and long stalls, SPAN_EN clear and no path, job
       ends in the scan and in the stream, a reset in mid-stream,
       back-to-back jobs, previous-segment placement, THR below FLOOR,
       clamped amplitudes and 24 random CIRs
     - Every span beat (first, last, end, inside, class amplitudes, tail
       and slope) against the model by ``dv/units/fp/check_span.py``, row
       reads only inside a job with ``fp_busy`` high and never in the
       placement pass, outputs cleared in reset and silent after a job
       end, and the last beat within 512 cycles of ``fp_done``, which
       leaves the checker's span arithmetic inside the 2,048-cycle verdict
       limit
   * - ``chk_mul_random``
     - ``mrm_chk_mul`` at seven operand width pairs from 5 x 2 to 72 x 16,
       signed and unsigned, and ``mrm_chk_dot`` at four, random operands
       for 40,000 cycles, with a reset in mid-traffic and one held for
       two cycles
     - Every product and dot product against the simulator's own
       arithmetic. A harness that checks fewer than 1,000 products fails
   * - ``chk_alias_*``
     - ``mrm_chk_alias`` alone. ``dv/units/chk_alias/alias_vectors.py``
       gives each job's values, C(d) and the pair sums R as the polarity
       sums unit lays them out, then the class amplitudes of every tested
       lag
     - ALIAS, slope and centre energy of every lag in stream order
       against ``remove_sidelobes``, ``class_alias``, ``per_pulse`` and
       ``recip_field``, or ``inline_alias`` for jobs built from a CIR, every
       result within its bound of the job's last beat, and nothing out
       after a dropped job
   * - ``chk_span_*``, ``chk_span_verify_*``
     - ``mrm_chk_span`` with its lag datapath, RECIP and JITTER units.
       ``dv/units/chk_span/span_vectors.py`` gives the lag values, ALIAS,
       SLOPE and residual sums, and the testbench answers the lag port and
       streams the alias results with random gaps. The verify tests build
       the unit with ALIAS_EN = 0
     - RECIP, the bit length of N, OUTSIDE, the SPAN, PRE and WEAK reason
       bits, the span beat count and every span beat against
       ``recip_field``, ``jitter_field``, ``checker_span``,
       ``weak_first_path``, ``narrow_peak`` and ``span_beats``, and JITTER
       in the inline build when the check runs. Some jobs are aborted part
       way and then run again whole
   * - ``seq_unit``, ``seq_unit_seed3``, ``seq_unit_verify``
     - One descriptor for each rule of the span fields on each side of its
       boundary, from ``dv/units/seq/span_cases.py``, pushed on a committed
       tap set, some in the first cycle of a tap build, with uncommitted
       tap writes after every commit
     - INVALID exactly where the model's validation gives it. Because tap
       writes follow every commit, a job that took the reach of the
       written taps instead of the committed ones fails
   * - ``dma_full_lat1``, ``dma_full_lat3``, ``dma_small``
     - Metrics blocks with none up to 16 span beats after the 128 metrics
       beats
     - Every beat of the block written and none read past its length. The
       scoreboard fails the test unless it saw blocks with span beats and
       blocks of 144 beats

The cases of the alias engine tests are these:

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``chk_alias_random``, ``chk_alias_random_2``
     - 60 random jobs on seeds 1 and 2
   * - ``chk_alias_edges``
     - Four jobs at every depth with a window edge cutting off either end
       of the inside mask
   * - ``chk_alias_clamp``
     - Clamped terms at every depth, at FP_SHIFT = 10 and past the
       validation limit of 10, where terms outgrow their fields and the
       engine must flag them
   * - ``chk_alias_real``
     - Two jobs at every depth from a random CIR and a real polarity
       sequence with a gap and a slip
   * - ``chk_alias_timing``
     - D = 8 with 15 lags and the stream at full rate, the latency from the
       last beat to the last result measured against its bound
   * - ``chk_alias_stall``, ``chk_alias_back``
     - Stalls of 30 to 90 cycles, and back-to-back jobs 0 to 5 cycles apart
   * - ``chk_alias_abort``, ``chk_alias_reset``
     - A job dropped or reset at a random beat, each followed by a clean
       job
   * - ``chk_alias_small``
     - 40 jobs with small values

The cases of the span check tests, in both builds, are these:

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``random``
     - 40 random cases mixed with a few of each edge case below, and a
       width test at lag 30 with a strong later neighbour followed by one at
       lag 63, which has none, so a neighbour kept from the first case
       would change the second
   * - ``boundary``
     - U exactly at its limit and one unit either side of it at every
       tested lag
   * - ``cut``
     - Every PRE_SPAN with F at, just below and just past the checker base
   * - ``spans``
     - Every pair of CHK_SPAN and PRE_SPAN
   * - ``overflow``
     - ALIAS at its 80-bit extremes or flagged as too wide (inline), and E
       and T at their extremes (verify)
   * - ``outside``
     - F + CHK_SPAN at, and one and more lags past, lag 63
   * - ``weak``
     - \|T(F)\|^2 just below, at and just above the COH_MIN limit, and the
       centre energy at the SLF_FRAC limit
   * - ``narrow``
     - An in-phase neighbour at the NARROW_FRAC limit, with F at 0, 1, 31
       and at the end of the checker's lags, and the stale-neighbour pair of
       ``random``
   * - ``jitter``
     - Residual sums at five scales from 1 to 2^29

The margin beat of a lag whose ALIAS is too wide for its 80 bits is left
out of the comparison. Such a lag fails in the RTL as in the model, but the
RTL forms its margin from the 80-bit ALIAS that the alias engine carries,
so the beat differs from the model's. ``dv/known_issues.txt`` records this.

The bound checkers below come with the span check. They run in every unit
test that builds their unit and in every top-level test.

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertions
   * - ``mrm_chk_span_checker``
     - Outputs quiet in reset and known after it, an alias result taken
       only when ready, no start while a check runs, at most the bounded
       number of lag items in flight and no result without one, one-cycle
       ``done`` within its bound of the last lag, idle after an abort,
       results held until the next job, the span beat count in range, and
       no span result with OUTSIDE. Cover properties for OUTSIDE, all
       three span reason bits at once and an abort while busy
   * - ``mrm_chk_span_lag_checker``
     - U and LIMIT always fit their 84 bits (``a_u_fits``,
       ``a_limit_fits``)
   * - ``mrm_chk_span_path_checker``
     - No alias result of a running job refused by the queue, none kept
       across a job start or end, the alias engine started once a job, and
       no span beat taken before it starts
   * - ``mrm_chk_alias_checker``
     - The count length of N, the polarity sums within N, no ready
       without a job, FIRST and LAST on the right beats, valid held until
       taken, the amplitude buffers, lag ring and holds never overfilled,
       each pass started only with room or work, results in order and
       never just after a start or abort, and a bound on the cycles
       without a result while lags are held. Four cover properties: both
       amplitude buffers full with a beat offered, every hold in use, and
       each pass started in the last cycle of the one before
   * - ``mrm_chk_pairs_checker``
     - Outputs quiet in reset and known after it, a legal depth, events only
       inside a job, the pace of checked events and anchors, the job size
       and history bound, ``done`` within its bound, complete and held, the
       final counts, sums cleared at a job start and every pair and
       correlation sum within range
   * - ``mrm_fp_span_checker``
     - The stream quiet in reset, valid held and data stable while
       stalled, FIRST and LAST on the right beats of each lag, END only on
       the last beat of the last lag and no beat after it, no slot issued
       before its lag and sums or during the scan, no push into a full tag,
       beat or lag FIFO, every last beat with its lag word, and bounds on
       the reserved lags and beats and the reads in flight. Cover
       properties for a stall, a full FIFO and an end

These checkers of the existing units gained span rules:

.. list-table::
   :header-rows: 1

   * - Checker
     - New assertions
   * - ``mrm_sched_checker``
     - The residual sums hold once final (``a_jit_hold``), stay within
       the bounds that N residuals of at most half a sample allow
       (``a_jit_bound``), and S1^2 never exceeds N S2 (``a_jit_spread``)
   * - ``mrm_seq_checker``
     - REASON bits 9 to 7 and span beats only with status OK
       (``a_span_status_ok``), the span beat count in range
       (``a_span_beats_range``), and PASS only with all ten REASON bits
       clear (``a_pass_needs_no_reason``)
   * - ``mrm_fp_checker``
     - Every row read with ``fp_busy`` high, the final pass's reader and
       the span pass never reading together, and ``fp_done`` once the final
       pass's reader is finished, because the span pass may still read the
       CIR
   * - ``mrm_dma_checker``
     - A metrics block of 128 to 144 beats, every requested index below the
       block's length, no metrics beat without a request and at most 8
       outstanding requests

Event buffer read-back
~~~~~~~~~~~~~~~~~~~~~~

``sched_unit`` runs a second event buffer (``evbuf_alone``) at its full
size, so its RAM is two rows of the 128 x 64 register file macro, as in
both builds. The RAM models hold their read data through cycles without a
read, as the macros do, so a stale word stays visible at a row's output.
The case ``evbuf_row_leak`` fills the buffer with 256 events that both
readers take, ends the job and starts a job that writes 127 events while
its readers are held. The readers are released before the scrub reaches
entry 128 and take the port in every cycle of the second half of the
scrub. Once the scrub has written its last entry, the test reads the
output of both macro rows and fails on an unknown word or on any of the
256 events of the ended job. On the RTL before the read-back it failed
with the row of entries 128 to 255 holding event 255 of the ended job (NEG
set). The test also checks that ``ROW_DEPTH`` of both buffers matches the
depth of the macro that the wrapper picks.

The bound checker ``mrm_sched_evbuf_checker`` follows the word at each
row's output from the reads that reach the macro, using its own shadow of
the entries that still hold an ended job's event.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_row_due``
     - A row that the buffer counts as read back holds no ended job's event
   * - ``a_row_early``
     - Both rows hold no ended job's event from the fourth cycle after a
       job end
   * - ``a_first_write_late``
     - The next job's first event reaches the buffer no earlier than the
       third cycle after the job end
   * - ``a_row_clean``
     - When the scrub reports done, no entry and no row output holds an
       ended job's event
   * - ``a_scrub_done_bound``
     - The scrub reports done within 512 cycles of a job end and 772
       cycles of a reset
   * - ``a_no_collision`` (``mrm_ram_tiles_checker``)
     - A two-port macro never reads the word that is written at the same
       edge

RAM wrapper tests
~~~~~~~~~~~~~~~~~

``common_wrappers`` drives random reads and writes into both RAM wrappers,
in flops and on each macro tiling, and checks every read in the cycle after
it against a reference array. The bound ``mrm_ram_checker`` checks the same
rule on its own. Every harness, flop or macro, also samples the read data
in every cycle that does not follow a read, once a read has been seen.
Such a late sample must differ from the word held since the last read,
because the simulation poisons it (architecture, RAM wrappers). In a word
wider than one bit, two late samples in a row must also differ at least
once, because the mask changes. A one-bit word can only be inverted. A
harness that saw no late sample, or no change above one bit, fails as
incomplete. A reset starts the held word afresh in the two-port harness,
because it clears the forwarding flag of the macro form. In the
single-port macro form a write leaves the macro output unknown, so late
samples after a write are not compared until the next read.

.. list-table::
   :header-rows: 1

   * - Harness
     - Shows
   * - ``ram_1r1w_64x32_flops``, ``ram_sp_128x16_flops``
     - Late samples of a typical flop array
   * - ``ram_1r1w_16x100_flops``, ``ram_sp_16x100_flops``
     - The mask repeated across a word wider than 32 bits
   * - ``ram_1r1w_64x1_flops``, ``ram_sp_64x1_flops``
     - Bit 0 inverted in every late sample
   * - ``ram_1r1w_1280x24_regfile128x64``, ``ram_1r1w_48x100_regfile64x64``,
       ``ram_1r1w_20x300_regfile32x46``, ``ram_1r1w_16x24_forced_regfile32x46``
     - Late samples of the two-port macro form, after tile reads and after
       forwarded reads
   * - ``ram_sp_256x640_sram256x256``, ``ram_sp_1000x20_sram256x32``,
       ``ram_sp_64x70_sram64x25``, ``ram_sp_32x20_forced_sram64x21``
     - Late samples of the single-port macro form

``common_wrappers_synth`` builds the same testbench with SYNTHESIS
defined, so it simulates the synthesized wrappers. It checks every read in
its valid cycle, and every late sample must keep the held word, as the
flop register and the macro output latch do. It is the only test that runs
the read lines that synthesis keeps, and it kills the mutants on them.

``common_ram_form`` places both wrappers at six sizes around the
4,096-bit flop limit, with and without FORCE_MACROS, and checks that each
takes the form that the sizing rule gives. It then writes one word, reads
it back and checks that every instance returns it in the cycle after the
read and a different word in each of the four cycles after that, in either
form.

The poison was checked against synthesis by hand, for the flop and macro
forms of both wrappers. Yosys (``read_slang -D SYNTHESIS``, then
``synth -flatten``) gave the same ``stat`` before and after the poison was
moved into ``mrm_ram_poison`` and added to the macro form, for the two-port
wrapper at 64 x 32 (flops), 1280 x 24 and 16 x 24 with FORCE_MACROS (macros)
and the single-port wrapper at 128 x 16 (flops), 1000 x 20 and 32 x 20 with
FORCE_MACROS (macros). The written netlists were the same byte for byte
except for 1280 x 24, where ABC mapped the forwarding compare to a
different but equally large set of cells. With ``synth -flatten -noabc``,
as the flow runs it, that netlist differs only in the numbering of two
internal nets. ``make elab`` and ``make lint`` pass on both builds.

The same six wrapper sizes were checked again when both forms of each
wrapper were given one held word and one poison instance, and the sizing
rule moved to ``rtl/include/mrm_ram_macros.vh``. Yosys (``read_slang``
with SYNTHESIS defined, then ``synth -flatten -noabc``) gave the same
cells, by type and in total, before and after. ``equiv_make`` and
``equiv_induct`` then proved each new netlist equivalent to the one before,
with the new ``forward`` output left out of the two-port compare. The
flop-form netlists now also carry unconnected wires named after the local
variables of the include's constant functions, as the macro-form netlists
did before, and no cell reads them. The event buffer at 256 entries went
from 1,787 to 1,758 cells, because its own copy of the write stage
address (8 flops) and its address compare are gone.

At the sizes of the shipped builds, the flop form is used only by the
correlator's 128 sample window banks in ``mrm_inline``. Every wrapper of
``mrm_verify`` and every wrapper of the checker, first path and scheduler
is in macro form, and so are those of the ``chk_``, ``fp_unit`` and
``sched_unit`` tests. The poison covers both forms, so each of these
tests fails if its unit samples a wrapper late.

With the poison on both forms, every test of ``dv/tests.txt`` that builds
a RAM wrapper passed (``make test JOBS=3 REMOVE_BUILDS=1
TEST_TIMEOUT=3000 TESTS='...'``, run in batches): the wrapper tests
``common_wrappers``, ``common_wrappers_synth`` and ``common_ram_form``,
the unit tests ``sched_unit``, ``fp_unit``, the four ``corr_`` tests and
the 19 ``chk_`` tests, the three ``dma_`` tests (whose FIFOs are in flops
and build no wrapper), and all 74 top-level entries, 54 inline and 20
verify, each count with its testbench build. No late consumer was found.
The unit tests of ingress, derotation, matched filter, keystream,
registers and sequencer build no wrapper and were not run again.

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
last sample starts the verdict latency measurement. The driver also tells
the program the cycle from which a beat flagged as holding EARLIEST is
offered, so that a write can be timed from it.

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
       span's last sample (a limit above 2,048 fails)
   * - ``J name timeout``
     - Wait until the driver loads the next beat flagged as holding
       EARLIEST, and keep the cycle from which it is offered as ``name``
   * - ``N addr beats``
     - Check that nothing was written at those addresses
   * - ``G addr value timeout``
     - Read until a counter register reaches the value. A read that is not
       OKAY fails.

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
       after the span. At most 1,536 pulses a frame (4,096 in every tenth).
       The span fields are drawn as in ``top_random40``, by the verify
       build's rules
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
     - Seven configurations over spacing, window and base at full rate,
       with the span check on at its most tested lags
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
   * - ``top_verify_ring_tight``, ``top_verify_ring_tight_seed2``
     - 73 short jobs on record rings of two and three slots that the host
       holds full and frees one slot at a time by a RING_RD write. With
       three slots the write lands from 10 cycles before to 5 after the
       last record's address handshake and from 4 before to 8 after its
       write response, with two slots from 0 to 10 cycles after the write
       response, and with a job pushed into a full ring from 8 to 4 cycles
       before and from 4 to 12 cycles after the push
     - Records bit-exact in slot order and RING_WR after each, the memory
       model's ring checks as in ``top_ring_tight_2``, and in every verify
       test ``s_axis_tready`` low while the next record has no slot and no
       capture is open. While the ring is held full for 600
       cycles: ``s_axis_tready`` low, STATUS and QUEUE show the job waiting
       and not armed, CNT_FRAMES unchanged, CNT_MISSED, CNT_IGNORED and
       CNT_IN_JOB zero
   * - ``top_verify_abort``
     - Abort of an armed and a queued job, then of a bound job on a capture
       with saturated samples
     - ABORTED records, SAT_CNT against the rise of CNT_SAT, next job
       bit-exact
   * - ``top_verify_zeroize_mid_frame``
     - Zeroize of another slot, of the running job's slot on a capture
       with saturated samples, of an armed job's slot
     - ZEROIZED records, SAT_CNT against the rise of CNT_SAT, next job
       bit-exact
   * - ``top_verify_abort_sat``
     - As ``top_abort_sat``, at full rate, with the job ends 140 to 989
       cycles after the beat that holds EARLIEST (165 to 1,014 cycles after
       the push)
     - As ``top_abort_sat``, and no stall of the span before the write
   * - ``top_verify_abort_bind``
     - As ``top_abort_bind``, with CTRL.ABORT taken from 4 cycles before to
       8 cycles after the cycle in which the beat that holds EARLIEST is
       offered, after 12 idle cycles
     - As ``top_abort_bind``, with CNT_IGNORED at zero, and that beat taken
       in the cycle it is offered when the abort comes in that cycle or later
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
   * - ``top_verify_span_attacks``
     - Every attack kind and variant with the host's candidate on the
       inline model's first path of the attacked frame, a candidate on the
       sidelobes of delayed true-polarity copies, the frame of design
       review row Q4 (commit-only attacker at +20 dB, candidate 5 samples
       early) with its legitimate twin, the candidate on the true peak and
       on noise lags below COH_MIN, a late twin moved back onto the true
       path and the generator's delayed copies
     - Records and metrics bit-exact, SPAN, PRE and WEAK each set by some
       frame
   * - ``top_verify_span_cases``
     - F + CHK_SPAN at the last checked lag and one past it on an attacked
       frame, a far path, a carrier 60 ppb off over 16,384 pulses and 64
       pulses at spacing 4, streamed at one beat every two cycles, and a
       noise-free frame with the floor and E at the candidate zero
     - Records and metrics bit-exact, OUTSIDE and WEAK each set by some
       frame
   * - ``top_verify_span_invalid``
     - A span job while taps outside 6 to 9 are active, every validation
       rule of the span fields once, then jobs at the legal limits
     - INVALID records, then the jobs at the limits bit-exact
   * - ``top_verify_span_zeroize``
     - Zeroize of another slot, then of the running span job's slot on a
       capture with saturated samples, then a clean job
     - ZEROIZED record (SAT_CNT against the rise of CNT_SAT), next job
       bit-exact
   * - ``top_verify_abort_chk_done``, ``top_verify_zeroize_chk_done``
     - ``top_abort_chk_done`` and ``top_zeroize_chk_done`` in the verify
       build, with the capture queued before each push at one beat every
       two cycles
     - As inline, with SAT_CNT compared on a span with no saturated sample
   * - ``top_verify_abort_chk_eval``, ``top_verify_zeroize_chk_eval``
     - ``top_abort_chk_eval`` and ``top_zeroize_chk_eval`` in the verify
       build
     - As inline
   * - ``top_verify_span_off_depth``
     - Seven jobs with SPAN_EN clear and ALIAS_DEPTH 9 to 15
     - As inline
   * - ``top_verify_span_reset``
     - Reset in mid-capture and 20 cycles after the last beat of the span,
       while the checker finishes, each followed by accesses in the first
       cycles after reset and a clean span job
     - Reset values, next job bit-exact

Functional coverage
-------------------

Both top-level testbenches take their clock, time base, watchdog, reset
task and the program commands they share from ``dv/tb/mrm_tb_common.svh``.
The include also follows the register program. It keeps its own copy of
the descriptor staging words, gives every accepted DESC_PUSH the next
sequence number and tracks RING_BASE and RING_SIZE. When a ``C`` command
compares beat 0 of a ring slot, the job with that record's SEQ is sampled
once, with its descriptor and the STATUS and REASON of the record that was
just checked. A reset in the program clears this state, as it clears the
block's. The covergroups are ``inline_job_cg`` in ``mrm_tb_top`` and
``verify_job_cg`` in ``mrm_tbv_top``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Jobs counted
   * - ``cp_spacing``
     - 4, 8 and 16 chips
     - With a verdict
   * - ``cp_segments``
     - 1, 2, 3 and 4 segments
     - With a verdict
   * - ``cp_window``
     - W from 256 to 1,024 lags in steps of 128
     - With a verdict
   * - ``cp_place`` (inline only)
     - PLACE = 0 and PLACE = 1
     - With a verdict
   * - ``cp_drift``
     - DRIFT = -42,950, negative, zero, positive and +42,950 (the 40 ppm
       limit)
     - With a verdict
   * - ``cp_gap``
     - Longest gap between used segments: zero, short (1 to 511 chips) and
       long (512 chips or more)
     - With a verdict and two or more segments
   * - ``cp_status``
     - Every status code (NO_PATH only in the inline build)
     - All
   * - ``cp_coherence`` to ``cp_no_path``
     - Each reason bit set (NO_PATH only in the inline build)
     - All
   * - ``cp_span``, ``cp_pre``, ``cp_weak``
     - The span check's reason bits SPAN, PRE and WEAK (REASON bits 7 to 9)
       set, in both builds
     - All
   * - ``x_spacing_window``
     - Spacing crossed with W
     - With a verdict
   * - ``x_segments_place`` (inline only)
     - Segments crossed with PLACE
     - With a verdict
   * - ``x_drift_gap``
     - Drift crossed with the longest gap
     - With a verdict and two or more segments

A job has a verdict when its status is OK or NO_PATH, so a configuration bin
is only hit by a job that ran to its end. A long gap lasts at least as long
as the largest window (1,024 lags, 512 chips), so the correlator work of
the previous segment can drain inside it.

Verilator returns 0 from ``get_coverage()``, so ``scripts/coverage.py``
reads the bins from the coverage database. It prints the bins hit, missed
and excluded per covergroup and lists every missed bin in
``build/coverage/missed_bins.txt``. A missed bin fails the run. Verilator
ignores ``binsof``, so the bins that no legal job can reach stay in the
covergroups and the script excludes them:

.. list-table::
   :header-rows: 1

   * - Bins
     - Reason
   * - ``x_spacing_window``, spacing 4 with W from 640 to 1,024
     - W above 128 times the spacing in chips is invalid
   * - ``x_segments_place``, one segment with PLACE = 1
     - Previous-segment placement needs two or more segments
   * - ``cp_status.overrun``
     - No descriptor that passes validation can cause OVERRUN, and the
       top-level tests force no internal signal. The correlator and checker
       unit tests raise it.
   * - ``verify_job_cg.cp_outside``
     - The verify build checks at F = PLACE_LAG, so i = PRE_OFFSET, which
       validation keeps at or above EARLY_SPAN and the 6-bit field keeps at
       or below 63

The covergroups are collected by ``make coverage`` together with the code
coverage below. To collect them alone, run

.. code-block:: sh

   make coverage COVERAGE_MODE=functional

which runs only the top-level tests, built with ``--coverage-user`` and no
line or branch coverage, at nearly the plain speed. Run it after the code
coverage and any ``TESTS=`` rerun, because it writes over the coverage
files of the top-level tests. A later ``make coverage TESTS=<glob>`` would
merge top-level files that have no line or branch points.

The three span cover points were added with the span check, after the run
below, so its bin counts do not include them and no coverage run on the RTL
with the span check is recorded here. The span scenarios
(``top_span_attacks``, ``top_span_review``, ``top_span_lags``,
``top_verify_span_attacks`` and ``top_verify_span_cases``) are built so
that the model sets these bits, as listed with the tests above. The
include now samples REASON at its full ten bits.

On the RTL of commit 350082a, ``make coverage COVERAGE_MODE=functional
COVERAGE_JOBS=3`` ran the 72 top-level tests and their two testbench
builds in 20 minutes, all passing, and hit every bin that is not
excluded. The code coverage run of the next section, which also collects the
covergroups, gave the same bins.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
     - Bins missed
     - Bins excluded
   * - ``inline_job_cg``
     - 77
     - 0
     - 6
   * - ``verify_job_cg``
     - 65
     - 0
     - 6

Many bins are hit by one test alone, so removing a test can lose them.
In the run above these were the tests with such bins:

.. list-table::
   :header-rows: 1

   * - Test
     - Bins hit by no other test
   * - ``top_random40``
     - 12, most of the W and spacing-by-W bins and three segments with
       PLACE = 0
   * - ``top_verify_random40``
     - 16, most of the W and spacing-by-W bins, three segments and the
       short and long gaps at nonzero drift
   * - ``top_cover_mix``, ``top_verify_cover_mix``
     - 7 each, the phase and dispersion rejects and drift crossed with the
       gap
   * - ``top_base448_reg``, ``top_latency_sweep``,
       ``top_verify_long_gaps``, ``top_verify_queued``,
       ``top_verify_sample_gap``, ``top_verify_zeroize_mid_frame``
     - 1 each

``top_cover_mix`` runs an inline job that fails block phase agreement (PHA_MIN = 64 at -8 dB), one
that fails dispersion (DISP_MAX = 0) and seven two-segment jobs over drift
(-20, 0, +25 and +40 ppm) and the gap after segment 1 (0, 100 and 600
chips). ``top_verify_cover_mix`` does the same in the verify build with a
dispersion reject and six two-segment jobs. Their scenarios are in
``dv/tb/cover_scenarios.py`` and ``dv/tb_verify/cover_scenarios.py``, and the
generator stops with an error when the model gives a job another status or
no reason bit that the job is meant to reach.

Code coverage
-------------

``make coverage`` runs every test of ``dv/tests.txt`` with Verilator line
and branch coverage, except the tests that simulate no RTL (``lint``,
``elab``, ``formal``, ``regs_header`` and the model tests ``model_*``) and
``mutants``, whose runs simulate changed copies of the RTL. Each test gets
``COVERAGE_TIMEOUT`` seconds (5,400 by default) instead of
``TEST_TIMEOUT``, because the instrumented top-level tests run far longer
than the plain ones. A limit that a test sets in ``dv/tests.txt`` only
raises this one, so the 30-minute limit of the two testbench builds does
not apply. The line coverage builds of the two top-level testbenches are
compiled without optimization, because the compiler's optimization level
changes no coverage point and the instrumented inline build at ``-Os``
took 5,003.5 s at commit 786ab24. ``COVERAGE_JOBS`` sets the number
of tests run at once. A test that fails, times out or fails as a known
issue under coverage is named in the report and fails the run, because its
coverage file is missing or partial. ``make coverage TESTS=<glob>`` runs
only the named tests and merges their files with those left by the last
full run.

``scripts/coverage.py`` sums every point over instances and reports each
unit (one folder of ``rtl/``, with ``common`` for the shared wrappers and
``top`` for the two build tops) and the total. The goal is 90% of lines and
90% of branches in every unit. Verilator counts a line point per statement
block and a branch point per ``if``, ``else`` and ``case`` arm, so the totals
are smaller than the line counts of the files. The annotated sources are
written to ``build/coverage/annotated`` and the uncovered points to
``build/coverage/misses.txt``.

The figures below were measured with ``make coverage COVERAGE_JOBS=3
COVERAGE_TIMEOUT=12000`` on the RTL of commit 350082a, and all 116 tests
passed under coverage. The run started from an empty build folder and took
1 hour 26 minutes on three cores of a machine shared with layout and
synthesis runs, at a load of 15 to 50 on eight cores. Its tests used 114
CPU-minutes. The inline coverage build (``top_build``) took 522 s at
``-O0``, and the longest test, ``top_latency_sweep``, 985 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points hit
     - Lines
     - Branch points hit
     - Branches
   * - chk
     - 130 of 130
     - 100.0%
     - 129 of 130
     - 99.2%
   * - common
     - 19 of 19
     - 100.0%
     - 42 of 42
     - 100.0%
   * - corr
     - 38 of 38
     - 100.0%
     - 76 of 76
     - 100.0%
   * - derot
     - 280 of 281
     - 99.6%
     - 10 of 10
     - 100.0%
   * - dma
     - 53 of 54
     - 98.1%
     - 66 of 66
     - 100.0%
   * - fp
     - 202 of 206
     - 98.1%
     - 252 of 252
     - 100.0%
   * - ingress
     - 95 of 95
     - 100.0%
     - 122 of 122
     - 100.0%
   * - mf
     - 42 of 42
     - 100.0%
     - 44 of 44
     - 100.0%
   * - regs
     - 68 of 68
     - 100.0%
     - 58 of 58
     - 100.0%
   * - sched
     - 66 of 66
     - 100.0%
     - 84 of 84
     - 100.0%
   * - seq
     - 62 of 63
     - 98.4%
     - 96 of 96
     - 100.0%
   * - stsgen
     - 326 of 327
     - 99.7%
     - 51 of 52
     - 98.1%
   * - top
     - 3 of 3
     - 100.0%
     - 2 of 2
     - 100.0%
   * - Total
     - 1,384 of 1,392
     - 99.4%
     - 1,032 of 1,034
     - 99.8%

Every unit meets the goal. Every point is hit except the nine excluded
points and the one uncovered point below. These tests were added for
points that the rest of the list missed:

.. list-table::
   :header-rows: 1

   * - Test
     - Point
     - Stimulus
   * - ``top_sat_count_limit``
     - ``mrm_ingress_core``, SAT_CNT held at its 16-bit limit
     - Inline frame of 8,192 pulses clipped almost everywhere, record
       compared with the model, CNT_SAT past 2^16 and CNT_FRAMES
   * - ``top_verify_abort_sweep``
     - ``mrm_ingress_stream``, a data beat of an open capture after its job
       has ended
     - Aborts of a bound verify job at four cycle offsets in a full-rate
       capture with saturated samples, SAT_CNT against the rise of
       CNT_SAT, then a normal job
   * - ``seq_unit`` (new case)
     - ``mrm_seq``, an abort while the key check is in flight
     - Abort one cycle after the key request, checked against the unit
       test's own record model
   * - ``fp_unit`` (new case ``placement_full_rate``)
     - ``mrm_fp_reader_checker`` cover property ``c_read_back_to_back``, a row
       loaded while the row before it still shifts out
     - Segment 1's rows of a placed job at W = 1,024 written back every 32
       cycles, the row buffer's full rate, placement and final first path
       compared with the model

The excluded points cannot be reached after reset. They stay in the
figures, and ``scripts/coverage.py`` reports them apart from the misses.
Every test starts from random initial state, so a default arm of a state
register can run once before the first reset when the register starts at
an unused value. Whether it does depends on the build, so such an arm can
be hit in one run and missed in the next. The run above missed all nine:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``mrm_chk_eval``, ST_WAIT, the branch that waits
     - The coherence test and the early-lag sum start at ST_FETCH and end
       within about 80 cycles, while the two block passes before ST_WAIT
       take over 128, so ST_WAIT never waits
   * - ``mrm_dma``, ``mrm_seq``, ``mrm_fp_divider``, ``mrm_fp_edge`` and
       ``mrm_fp_fit``, the default state
     - After reset the state register only holds the named states
   * - ``mrm_stsgen_check``, the step branch past STEP_DECIDE
     - After reset the step register counts up to STEP_DECIDE and never
       past it
   * - ``mrm_derot_cos_table``, the default entry
     - The table index never exceeds 256
   * - ``mrm_stsgen_aes``, the default round constant
     - After reset the round constant is only looked up for rounds 1 to 10

One line point is uncovered and not excluded, so the run lists it in
``build/coverage/misses.txt``:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
     - Reachable by a test
   * - ``rtl/fp/mrm_fp.v:334``, the default arm of the first-path
       sequence's state case
     - The sequence has seven named states in a 3-bit register, and the
       default arm sends the unused code back to ST_IDLE. No transition
       after reset leads to the unused code.
     - No. Like the excluded default arms above, it can only run from
       random initial state before the first reset.

At commit 786ab24 this arm also held ST_IDLE and ST_HOLD, so it was hit.
Those states now have their own arm.

Each exclusion in ``scripts/coverage.py`` names the file, the kind of point,
the arm (``if``, ``else`` or ``case``) and the text of the line, so it never
hides the other arm of the same line. The run fails when an excluded line is
no longer in its file, and the run above found all nine lines in the RTL
of commit 350082a.

The files ``mrm_inline.v``, ``mrm_verify.v``, ``mrm_core.v`` and
``mrm_ingress.v`` hold instances and assigns alone, so they have no line or
branch points. The ``top`` unit is the span hold block of
``mrm_core_frame.v``, which only the verify build has.

The script also counts the cover properties of the bound checkers, summed
over instances, and fails the run when one is never hit. The run above hit
all 10. Two of them are hit by ``fp_unit`` alone. ``c_clear_busy`` of
``mrm_fp_clear_checker``, bound to the fit, its divider and the search, is
a clear at a job end that finds one of them busy. That test forces it by
ending two jobs inside the fit. No
top-level test hits ``c_read_back_to_back``, because in the
inline build segment 1's rows are written back about 64 cycles apart (128
lags a row at two samples a cycle) and a row leaves the buffer in 32
cycles, and a row read is requested on the last group at the earliest, so
its data arrives after the buffer has emptied. The ``fp_unit`` case above
reaches it.

The figures of this section were measured before the span check was
added, so they cover neither its units (``mrm_chk_span`` and its lag
datapath, ``mrm_chk_alias`` with its passes, ``mrm_chk_mul``,
``mrm_chk_dot``, ``mrm_chk_pairs``, ``mrm_fp_span`` and
``mrm_sched_jitter``) nor the ten cover properties that their checkers add
(three in ``mrm_chk_span_checker``, three in ``mrm_fp_span_checker`` and
four in ``mrm_chk_alias_checker``). ``make coverage`` measures both.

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
     - 13 of 1,902 legitimate frames with a path (0.68%), 98 of 2,000 with
       no path counted apart
     - at most 1%
   * - ``make rates``, Cicada
     - 1,733 of 2,000 counted (86.65%), 37,195 drawn
     - at least 99%
   * - ``make rates``, early-detect/late-commit
     - 1,455 of 2,000 counted (72.75%), 47,683 drawn
     - at least 99%
   * - ``model_ts_accuracy``, fixed-point against floating-point timestamp
     - 1,982 of the 1,988 frames where either model finds a path within
       1/64 sample (99.70%), -10 to +5 dB, 12 with no path counted apart
     - 99%
   * - ``model_ts_accuracy_seed8``, the same on seed set 8
     - 1,980 of 1,986 (99.70%), 14 with no path counted apart
     - 99%
   * - ``model_ts_accuracy_seed9``, the same on seed set 9
     - 1,983 of 1,990 (99.65%), 10 with no path counted apart
     - 99%

Both tests cap a frame at 1,024 pulses so that they run in CI, and the
CI test ``model_rates`` counts 500 frames of each kind. The rate figures
come from one ``make rates`` run (``FULL_JOBS=5``) with the current
first-path fields and the causal early-detect/late-commit model.
``make rates-full`` and ``make ts-full`` run the same measurements at up to
16,384 pulses. The two missed detection targets are listed in
``dv/known_issues.txt``.

The rate figures above were measured before the span check. Neither
``make rates`` nor ``make rates-full`` has finished on the shipped checker
with the span check, so neither rate target has been decided on it, and
``dv/known_issues.txt`` says so. ``model_rates`` checks the span check
against the counts of the committed model on 500 frames of each kind, and
``model_rates_no_span`` checks the tests at F alone on the same frames.
Their limits and the counts they were taken from are given in
``dv/tests.txt``.

The timestamp script compares TS_Q6 with the floating-point twin, in which
nothing after the ADC is quantized and every first-path rule is the same,
with THR_FACTOR, THR_MIN, PK_LOG2, SB_SPAN and the templates at the
shipped policy. Its denominator is every frame in which either model
finds a path, so a path in one model only is a miss, and frames with no
path in either model are counted apart. Counting only the frames where
the floating-point model finds a path would let a higher threshold pass
with no change to the estimator. The script splits the misses into a path
in one model only, a different leading-edge lag, the same lag with a
different fit anchor and the same anchor more than 1/64 sample apart, and
gives the share within by SNR, N and configuration. The user guide
("Timestamp accuracy") gives the breakdown.

At full length, ``make ts-full FULL_JOBS=3`` (2,000 frames of up to
16,384 pulses, seed 7) gave 1,991 of the 1,992 frames where either model
finds a path within 1/64 sample (99.95%), with 8 frames with no path in
either model counted apart.

``make fp-error`` measures FP_Q10 - RESID_Q10, rounded to 1/64 as in
TS_Q6, against the true first-path delay on 2,000 legitimate frames of up to 16,384 pulses (seed 21), over a
grid of PK_LOG2 and SB_SPAN, and the cost of PK_LOG2 to a weak first path
ahead of a strong one. With the shipped policy the bias is +0.05 sample,
the median +0.002 sample and 2.3% of frames are more than a sample off
(0.3% early, 2.0% late). With PK_LOG2 = 0 and SB_SPAN one lag short of the
pulse period, the policy before this change, 26.5% are (18.2% early and
8.3% late). The user guide ("Setting the first-path fields") gives the
figures by SNR, N and spacing.
``make rates-full FULL_FRAMES=200 FULL_JOBS=3`` gave 1 false alarm in 197
frames with a path and 178 of 200 Cicada frames detected (see the user
guide). It has not been repeated with the causal early-detect/late-commit
model.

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
204 cycles, with the checker base at W - 64. The detection targets are
missed (``make rates``) and listed in ``dv/known_issues.txt``.

These figures were measured before the span check. The sweeps
``top_latency_sweep``, ``top_latency_sweep_fp`` and
``top_verify_latency_sweep`` now run it on every job at its most tested
lags, so they measure the worst verdict latency with the span check on,
and the architecture gives that figure with the span check's timing.

Formal proofs
-------------

The proofs in ``dv/formal`` run with SymbiYosys at reduced sizes, and
``make formal`` runs every task of every ``.sby`` file, each in its own
work folder. A task passes only when its status is PASS. Yosys proves
immediate assertions, so each proved property is written as a
one-expression assertion with helper registers in the proof harness, and
the same property is kept as a concurrent assertion in a bound ``mrm_``
checker that runs in every simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Size and depth
   * - ``mrm_corr_accum``
     - Every sample updates exactly the right CIR accumulator once
     - LANES = 2, WMAX = 8, BMC depth 20, six cycles past a whole frame
   * - ``mrm_stsgen_keystream`` (range)
     - A reserved counter range starts at or above the slot's mark and never
       wraps
     - 2 key slots, 2 AES rounds, BMC depth 21
   * - ``mrm_stsgen_keystream`` (counter)
     - Block i encrypts SEED + i with i below the block count, in order, so
       no keystream block is used twice
     - 2 key slots, 2 AES rounds, BMC depth 28
   * - ``mrm_stsgen_keystream`` (isolation)
     - Two copies with different keys show identical non-keystream outputs,
       so no key or keystream bit reaches the bus
     - k-induction depth 4, unbounded
   * - ``mrm_stsgen_zeroize``
     - Every covered slot, the staging words and the job state are zero
       from the cycle after the command
     - 8 slots, BMC depth 24
   * - ``mrm_mf_swap``
     - The MF tables swap only at the binding of a job that needs the new
       generation, taps hold while a set waits, a build ends within 16
       cycles
     - k-induction depth 4, unbounded
   * - ``mrm_fp_swap``
     - The fp templates change only at a swap at a binding, the shadow
       templates hold while a set waits, a build ends within 130 cycles
     - k-induction depth 4, unbounded
   * - ``mrm_seq_desc``
     - The job descriptor and table generations that every unit reads hold
       from the key request until the job's record is taken
     - PDR, unbounded
   * - ``mrm_sched_evbuf``
     - The event buffer gives every event exactly once and in order to each
       of its two readers and never overwrites one a reader still needs. A
       RAM row leaves the read-back only after a read that reaches it, and
       the read-back reads a row's first entry only once it was written
       after the job end
     - DEPTH = 8 with the RAM in flops, split into two rows of 4
       (FLOP_ROWS = 2), k-induction depth 4, unbounded
   * - ``mrm_sched_pos``
     - Pulse positions follow the specification's Q.30 accumulator, events
       are written in pulse order inside the frame, and each step is the
       drifted spacing plus gap within one sample
     - Segments of one or two pulses, gaps below 16 chips, drift up to
       2^25, event buffer and gap multiplier cut, BMC depth 13, which holds
       two whole segments with a slip at the gap between them
   * - ``mrm_sched_gapmul``
     - The gap step multiplier gives S * R + 2 * GAP * R of the operands
       taken at its start whenever it is ready
     - Gaps below 16 chips, one task per gap lane, k-induction depth 1,
       unbounded
   * - ``mrm_seq_order``
     - Every job yields one record, in push order, within a bound
     - BMC depth 40
   * - ``mrm_fifo``
     - Shared FIFO handshakes
     - BMC depth 24
   * - ``mrm_fp_rows``
     - A row never lands on a busy row buffer of the fp reader, no row read
       is requested in a cycle that takes a row, and the reader requests
       none while its own read is outstanding. The reader and the span pass
       never request in the same cycle or take each other's answers
     - LANES = 128, WMAX = 1,024, energy RAM, edge search, fit and
       templates cut, PDR, unbounded
   * - ``mrm_corr_answer``
     - The correlator answers an fp row read only two cycles after fp's
       request, with the requested row
     - LANES = 2, WMAX = 8, k-induction depth 5, unbounded
   * - ``mrm_corr_wb_space``
     - Two write-back rows of the correlator are never closer than
       LANES / MRM_FP_PAR cycles, whatever the event stream
     - LANES = 16 with WMAX = 64 (4 cycles, four rows) and LANES = 128
       with WMAX = 256 (32 cycles, two rows), sample window and CIR banks
       cut, PDR, unbounded

At the size of ``mrm_corr_accum`` the correlator has one CIR bank of four
104-bit words, which the RAM wrapper keeps in flops. The proof therefore
does not cover the wrapper's macro form, with its write stage and
forwarding. That form is built from 16 lanes and 8 rows up, so only
``corr_full`` and the top-level tests run it.

The event buffer's proof has the same limit. At a depth of 8 its RAM is in
flops, where the wrapper forwards no read, so the proof shows the row
read-back with ``forward`` low in every cycle (``a_row_flops``). The reads
that the macro form forwards are covered in simulation only, by
``sched_unit`` and the assertions ``a_row_due``, ``a_row_early`` and
``a_forward_flag``.

The position proof is bounded. It runs the scheduler from reset with a
descriptor whose segments have one or two pulses and whose gaps are below
16 chips. Because such a frame is short, the drift is allowed up to 2^25
(3.1%) instead of the specification's limit, so that a slip can fall
within it. The event buffer's room is a free input in every cycle, which
the buffer's own proof covers. The gap step multiplier is also cut from the
design. Its ready can rise in any cycle, and its steps are assumed equal to
S * R + 2 * GAP * R while it is ready, which ``mrm_sched_gapmul`` proves
without a bound. The cut lets a gap be crossed a few cycles after setup
instead of 32, so within 13 cycles the reach task finds a slip at a gap
and the end of a second segment after it (step 11, one-pulse segments).
Step 13 did not finish within two minutes with either yices or abc bmc3,
and an inductive proof of the same property with helper invariants had
not finished after 11 minutes, so the bound stops at 13.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - CPU time
   * - ``mrm_sched_pos`` prove
     - PASS
     - 23 s
   * - ``mrm_sched_pos`` reach
     - PASS, both cover points at step 11
     - 1 s
   * - ``mrm_sched_gapmul`` lane0, lane1, lane2
     - PASS, PASS, PASS
     - 69 s, 231 s, 48 s
   * - ``mrm_sched_gapmul`` reach
     - PASS, a whole multiplication at step 34
     - 1 s

The figures come from one run of each task with ``sby`` on a machine
shared with other jobs. The gap multiplier's property has no concurrent
twin in a bound checker. In simulation its steps are checked through the
positions that ``mrm_sched_pos_checker`` compares after every gap.

The two sequencer harnesses share their environment, the ``mrm_seq``
instance with its tied-off data inputs and the reset assumption, through
``mrm_seq_formal_env.svh``.

The row proof (``mrm_fp_rows``) runs the whole ``mrm_fp`` at full size
with its pass sequencing, row reader, energy lanes, floor, peak tracker
and span pass. The energy RAM, the edge search, the fit and the templates
are cut out (``cutpoint -blackbox``), so their outputs are free in every
cycle and an edge search or a fit can end at any time. The energy lanes,
the floor and the peak tracker are kept, because a pass ends on their last
word and the span scan ends on the last word of the lanes. With their
outputs free, a pass could end with its last words still in the lanes, or
the scan could end before the reader had its last row. The span pass would
then request while a reader read was still outstanding, which no job can
do. The row data are tied to zero, because no control signal reads them.
``cor_done`` and every reset after the first cycle are free. The harness
asserts on the unit's own signals (``reader_rd_req``, ``span_rd_req``, the
reader's ``rd_take`` and the span pass's ``take``) and notes which of the
two requested each read. Four rules constrain the inputs:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Where it is guaranteed
   * - Two write-back rows come at least LANES / MRM_FP_PAR = 32 cycles
       apart, across job ends too, and a reset frees the next row
     - The correlator's issue logic holds a write-back task until the one
       before is that old. ``mrm_corr_wb_space`` proves the spacing with
       every correlator input free, at LANES = 16. Its concurrent twin is
       ``a_wb_spacing`` in the correlator checker, which runs in every
       correlator test and every top-level test
   * - A row answer with tag 0 comes two cycles after fp's request, with
       the requested row, or not at all. Answers with tag 1 are free
     - Proved by ``mrm_corr_answer`` with every correlator input free. The
       answer path is two registers whose width does not depend on LANES.
       Its concurrent twin is ``a_fp_answer_requested`` in the correlator
       checker.
   * - ``seq_arm`` rises only for a descriptor whose WINDOW is a multiple
       of 128 from 256 to 1,024
     - The sequencer ends a job with an INVALID WINDOW in its check state,
       before it arms
   * - The descriptor holds while ``seq_arm`` is high, and ``seq_arm``
       falls only with ``seq_end``, which never comes with ``seq_arm``
     - The job signal rules of the sequencer. ``mrm_seq_desc`` proves the
       descriptor frozen through a job

The proved rules ``a_row_free``, ``a_one_read`` and
``a_no_request_at_load`` are those of the fp reader checker, which runs in
``fp_unit`` and every top-level test, and ``a_one_requester`` is
``a_read_one_source`` of the fp checker. The rules ``a_reader_own_answer``
and ``a_span_own_answer`` are proved only here. PDR closes the row proof
without helper invariants. Before the span pass, ``a_one_read`` was stated
on ``fp_rd_req``. It now covers the reader's own requests, as its twin in
the reader checker does. The stronger rule that the span pass never
requests while a reader read is outstanding is left out, because PDR had
not decided it after 15 minutes. The mixing of answers that it would guard
against is covered by ``a_reader_own_answer`` and ``a_span_own_answer``.
The reach task loads a write-back row in the last group cycle of the row
before (step 35, rows exactly 32 cycles apart) and a second read row of a
final pass (step 41). It does not reach a span read, which needs about 100
steps.

Three faults planted in a copy each make a BMC run of the proof (depth 45)
fail at ``a_row_free``: the assumed spacing cut to 31 cycles (step 33), a
reader that requests the next row while the second group is shifted out
(step 10), and a busy flag that never clears (step 35). In the answer
proof, a copy whose DMA answers carry tag 0 fails in step 3 of the base
case.

The spacing proof (``mrm_corr_wb_space``) runs the whole ``mrm_corr`` with
its issue logic, task pipeline and lanes. The sample window and the CIR
banks are cut out, and every input is free, so the event stream can break
every rule of the specification (SEG1_LAST on many pulses, pulses closer
than the window allows, late events, job ends and resets at any time). The
harness counts the cycles since the last ``cor_wb_valid`` and asserts that
the next one comes no sooner than LANES / MRM_FP_PAR cycles after it. PDR
proves it without helper invariants at LANES = 16 with four rows (task
``prove``) and at LANES = 128 with two rows, which gives the full 32
cycles (task ``prove_l128``). With the full eight rows at LANES = 128, PDR
had not finished after 15 minutes (frame 39) and was stopped. The hold
logic is written for any LANES and ROWS, and the full size runs it in
``corr_wb_space`` and the top-level tests. The reach task finds the hold
meeting a ready write-back task in step 13, and a held row written back
exactly 4 cycles after the row before in step 21. Two faults planted in a
copy each make the ``prove`` task fail at ``a_wb_spaced``: no hold at all
(step 17), and a hold that lets go one cycle early (step 22).

In the tests with a legal event stream the hold never met a ready
write-back task, as the correlator checker reports for each job. The
closest write-back rows were 64 cycles apart in ``corr_full``,
``top_random40`` and ``top_place_seg1_entry0``, and 65 cycles apart in
``top_latency_sweep``, ``top_latency_sweep_fp``, ``top_place_seg4_gaps``
and ``top_heavy_s8_w1024``. ``a_wb_hold_idle`` asserts this wherever the
backlog bound leaves at least 32 cycles between rows, which at LANES = 128
is every legal job. At the 4 and 8 lanes of ``corr_sweep`` the bound
leaves less, so there the assertion does not apply, although the hold
never acted there either.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - CPU time
   * - ``mrm_fp_rows`` prove
     - PASS
     - 29 s
   * - ``mrm_fp_rows`` reach
     - PASS, both cover points
     - 57 s
   * - ``mrm_corr_answer`` prove
     - PASS
     - 1.2 s
   * - ``mrm_corr_answer`` reach
     - PASS, an answer at step 4
     - 1.1 s
   * - ``mrm_corr_wb_space`` prove
     - PASS
     - 1.4 s
   * - ``mrm_corr_wb_space`` prove_l128
     - PASS
     - 11.2 s
   * - ``mrm_corr_wb_space`` reach
     - PASS, the hold at step 13, a held row at step 21
     - 3.0 s

The times are the user and system time of one run of each task with
``sby`` under ``/usr/bin/time``, on a machine shared with other jobs.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults as
old text, new text and the unit test that should catch each one.
``scripts/mutants_draw.py`` draws the lines with ``shuf`` from a fixed
random source, half from control logic and half from the data path, and
picks each fault from its fixed list of operators. Rows are only appended,
and a row is removed only when it does not build or its line is gone.
``make mutants`` (``scripts/mutants.py``) applies each row to a copy of the
repository under ``build/mutants`` and runs its test there. A mutant is
killed when the test fails. A wall-clock time-out or a build error is no
kill, and the cycle watchdog of a testbench is one. A survivor needs a new
test or an equivalence proof with ``scripts/mutants_eqy.py``, and at most
two rows can be waived.

The seventh column of a row holds its note. A row proved equivalent reads
``equivalent:`` with the proof, and a waived row gives its reason. A
survivor that no test reaches and no proof decides reads ``open:`` with the
reason. It is reported apart and does not fail the run, and the README
lists every open row as a known issue, because each one breaks the sign-off
rule. A run of the whole table, and the CI run below, skip the test of
every row with a note, because that test cannot change the row's outcome.
Naming the rows
(``scripts/mutants.py m259 m302``) runs their tests, which is how a proof
or a listing is checked again. A row proved with a miter
(``--method miter``, below) is proved again in every run, whole or named, and counts as
equivalent only when that proof passes, because the proof takes about a
minute and a later change of the RTL can break it. A mutant whose
simulation hangs is stopped at three times the unchanged run of its test,
and never before ten minutes.

CI does not run the whole table, which took 155.8 CPU-minutes in the run
that the record below holds (on a machine loaded with layouts and other
tests), more than two cores can give within an hour beside the other tests.

``make mutants`` without row ids decides every row and then writes
``dv/mutants/last_run.tsv``, a generated file that is committed after the
run. It holds the commit that the run started from, a SHA-256 fingerprint
of each unit's RTL, the outcome counts and the outcome of every row. A unit
is a folder of ``rtl/`` (``chk``, ``common``, ``corr`` and so on), and its
fingerprint covers the unit's own files and every file that they include,
so a change of ``rtl/include/mrm_defs.vh`` changes the fingerprint of every
unit that includes it. The fingerprints need no git, so a clean clone or
an unpacked copy compares them the same way. A run from a tree with
uncommitted changes stops at once, because its record could not be
compared with any commit later. ``MUTANT_RECORD=force`` writes the record
anyway, with ``+changes`` after the commit, and ``MUTANT_RECORD=0`` runs
the table without writing one.

The ``mutants`` test of ``dv/tests.txt`` runs ``make mutants MUTANT_CI=1``.
It always runs the sign-off set, which is the first 30 rows of the table
(m001 to m032), and adds:

- every row of a unit whose fingerprint differs from the record, or whose
  folder is gone,
- every row that the record does not hold or holds with other cells,
- every row whose recorded outcome fails the sign-off,
- every row of a file outside the unit folders.

It prints the units that differ and the number of rows that each adds, so
a change to a unit is always tried against that unit's own rows. A missing
or unreadable record fails the test, as do a survivor, a build error, a
time-out and a row that cannot run. Note that the rows of a unit test only
the RTL of their own unit, so a change to ``rtl/common`` runs the rows of
``rtl/common`` and not those of the units that instantiate it.

The sign-off set holds the rows of the first draw across the units. That
draw gave m001 to m030. m016 and m025 did not build and were removed, and
m031 and m032 were drawn in their place, so the first 30 rows in table
order are that draw. The outcome of the last whole-table run is the one
that ``dv/mutants/last_run.tsv`` records, and the README quotes it.

The first 30 rows were drawn across the units, 8 more over the verify-only
stream front end, and rows m041 to m050 over the RTL lines changed since
that draw (``mutants_draw.py --changed-since 4df8a6c``). That last draw
leaves out ``rtl/fp``, ``rtl/chk`` and ``rtl/top``, which were drawn
after their changes landed: rows m051 to m058 over ``rtl/fp`` and m059 to
m061 over the shared core (``--changed-since 9cb179a``). No line of
``rtl/chk`` has changed since the first draw. The draw over the other
units drew 10 of the 86 lines that could be drawn (63 in control logic and
23 in the data path), and its rows were run with
``scripts/mutants.py -j 1 m041 ... m050``, after their tests had passed on
an unchanged copy.

Rows m062 to m119 cover the other 76 of those lines, except the 18 of
``rtl/corr``, which is drawn again once its rewrite lands. The remaining 58
lines (43 control and 15 data) were all drawn with a count of 86, because
the script draws half of the count from each class:

.. code-block:: sh

   python3 scripts/mutants_draw.py --changed-since 4df8a6c --exclude rtl/fp \
       --exclude rtl/chk --exclude rtl/top --exclude rtl/corr --count 86

The rows were run with ``scripts/mutants.py -j 2 m062 ... m119``. Their
tests took 7,545 s in all, measured from the start and end of each row's
log, on a machine with a load of about 25 on 8 cores
(24 ``seq_unit`` rows 5,300 s, 23 ``dma_small`` rows 1,467 s, 4
``regs_unit`` rows 448 s, 6 ``stsgen_unit`` rows 269 s and one
``sched_unit`` row 62 s). Nearly all of a ``seq_unit`` run is the Verilator
build, because the simulation itself takes well under a second.

Rows m170 to m174 were drawn over the lines of ``rtl/chk`` that changed
when the sample-window banks moved to macros (``--changed-since 35fdea1``),
and rows m180 to m197 over the 18 lines of ``rtl/corr`` changed since the
stream ingress draw, after its rewrite landed.
Of the correlator rows, m180, m184 and m193 raise a generate loop's bound
by one, which slang rejects as an out-of-range select, and m190 makes a
generate loop endless, so the four were removed. m183 changes the copy
offset of the task start, which only the full-size correlator has more
than one of, so ``corr_full`` runs it. m185 drops the valid from the
write-back enable. The flag that asks for a write-back is read in every
cycle that issues no task, so the fault writes back rows that no task
finished whenever the last pulse of segment 1 sits in entry 0 of the
correlator's pulse table, and the placement pass sees rows out of order.
``corr_reset`` ends a job while that pulse is in flight, and the top-level
scenario ``top_place_seg1_entry0`` places by a segment 1 of 129 and of 257
pulses. Both kill m185, and its row names both tests (a row may list
several tests, separated by commas, and is killed when any of them fails).
Since the write-back flag is carried from the issue, it is set only for an
issued task, and the fault then shows only for a task that a job end has
cleared. ``corr_reset`` still kills m185, and ``top_place_seg1_entry0`` no
longer does (``make mutants MUTANT_IDS=m185``).

Three rows close the lines that had none. m198 is written by hand for
line 75 of ``mrm_stsgen_keystore.v`` (key stage word 0 written to the
slice of word 1), because both operators that the draw gives that line
fail to build or to lint. m199 and m200 change the ``FORCE_MACROS``
condition of the two RAM wrappers with the operators that the draw's seed
rule picks for those lines, although the draw leaves out ``rtl/common``.
The wrapper test ``common_wrappers`` names the macro form of its instances
and so cannot build when a fault moves one to flops, which is no kill.
The test ``common_ram_form`` places both wrappers at six sizes with and
without ``FORCE_MACROS`` and checks, through a probe bound into the macro
tiles, that each instance takes flops up to 4,096 bits and macros above
that or whenever ``FORCE_MACROS`` is set. It kills both.

Rows m201 to m232 were drawn over the lines of ``rtl/fp`` that the review
fixes changed: the row reader's move to ``mrm_fp_reader.v``, the split of
the lag-energy squares over two stages and the job-end clear of the fit,
its divider and the searches.

.. code-block:: sh

   python3 scripts/mutants_draw.py --changed-since d301ac9 --count 37

Of the 37 lines that can be drawn, 23 are control and 14 are data, so the
draw took 18 control lines and every data line. Five control lines have no
row (``mrm_fp.v`` 247, ``mrm_fp_edge.v`` 192 and ``mrm_fp_reader.v`` 91, 111
and 131). Every row runs ``fp_unit``, and the rows were run with
``scripts/mutants.py -j 2``. The test of a row that builds took 17 to
148 s, and the run of the 32 drawn rows took 11 min 23 s and 17.5
CPU-minutes in all.

Eleven rows were removed. m206, m219 and m228 do not build, because they
put a part-select on a literal, assign to a literal and give a replication
a negative count. The other eight fail ``make lint`` on the inline build,
run on a copy with the row applied, although the simulation build accepts
them. m202 raises the bound of the ``g_magnitude`` loop past the last tap,
which Verilator ``-Wall`` reports as an out-of-range select. m220, m222,
m226, m227, m229, m230 and m232 widen or shorten a zero or sign padding so
that it no longer matches its target, which Verilator ``-Wall`` reports as
a width mismatch. Rows m301 to m311 replace them. m302 and m311 take the
draw's next operator for their lines. The others are written by hand,
because every operator that the draw gives their lines fails to build or
lint. m301 reverses the taps in the body of the ``g_magnitude`` loop, since
no one-line change of the loop header both lints and changes the netlist.

.. list-table::
   :header-rows: 1

   * - Row
     - Replaces
     - Line
     - Fault
     - Result
   * - m301
     - m202
     - ``mrm_fp_fit.v`` 181
     - Tap magnitudes in reverse order (by hand)
     - Killed
   * - m302
     - m206
     - ``mrm_fp_peak.v`` 191
     - ``&&`` to ``||`` in the block end, so every valid word ends a block
     - Killed by ``a_block_written``
   * - m303
     - m219
     - ``mrm_fp_energy.v`` 178
     - Energy lanes in reverse order (by hand)
     - Killed
   * - m304
     - m220
     - ``mrm_fp.v`` 248
     - Row count reset to all ones (by hand)
     - Survived, proved equivalent with a miter
   * - m305
     - m222
     - ``mrm_fp_energy.v`` 158
     - Q cross product extended with the sign of the I product (by hand)
     - Killed
   * - m306
     - m226
     - ``mrm_fp_floor.v`` 157
     - THR_MIN sign-extended instead of zero-extended (by hand)
     - Killed by the THR_MIN case
   * - m307
     - m227
     - ``mrm_fp_reader.v`` 96
     - Next row reset to all ones (by hand)
     - Survived, proved equivalent with a miter
   * - m308
     - m228
     - ``mrm_fp_energy.v`` 156
     - I cross product zero-extended (by hand)
     - Killed
   * - m309
     - m229
     - ``mrm_fp_reader.v`` 102
     - Row count cleared to 1 (by hand)
     - Killed by the ``fp_busy`` check
   * - m310
     - m230
     - ``mrm_fp_reader.v`` 100
     - Next row cleared to 1 (by hand)
     - Killed
   * - m311
     - m232
     - ``mrm_fp_fit.v`` 389
     - One bit less of zero padding of the anchor in FP_Q6
     - Survived, proved equivalent with Yosys equivalence passes

m201 and m214 survived ``fp_unit`` at first. m201 counts the reader's rows
in every cycle without a row instead of every cycle with one, and m214
inverts the compare that ends ``fp_busy``. The test checked ``fp_busy``
only after ``fp_done`` and after a job end. It now checks in every cycle of
a final pass that ``fp_busy`` stays high from the first row request until
the last row of the window has been returned, because the sequencer admits
the next job once ``fp_busy`` falls. The check kills m201, m214 and m309,
which had also survived without it.
m306 sign-extends THR_MIN, and every THR_MIN of the test lay below 2^31,
so the test ends with a job whose THR_MIN is 0x90000000, where the model
puts the threshold at THR_MIN and finds the path. Both additions run after
every earlier job and leave the earlier stimulus unchanged, so the rows
killed before them were not run again. m311 shortens a zero padding that
the add extends back to the FP_Q6 width, and ``scripts/mutants_eqy.py
--method equiv m311`` proved it equivalent in 79 s (48 s of CPU time),
with 3,475 matched signal pairs.

Three more rows survived, and no check of the unit's ports could reach
them. m302 makes every valid word end a block, and every invalid word in
the last slot of a block too, because ``==`` binds tighter than ``||``. The
peak tracker then writes a partial maximum after each word of a block and
the full one after its last word, before the edge search reads it, so no
result of the test changed. The peak tracker's checker now asserts that a
block maximum changes only three cycles after the last valid word of its
block leaves stage 5 (``a_block_written``), a rule that the architecture
states, and ``fp_unit`` kills m302 with it 59 ns into the test, at a valid
word of block 0 before its last. m304 and m307 change the reset value of the
window's row count and of the next row to request. A job's start loads the
row count and clears the next row before either is read, so no port shows
m304, and only ``fp_rd_row`` shows m307, in the cycles after reset while
``fp_rd_req`` is low. ``scripts/mutants_eqy.py --method equiv`` proved
neither m302 nor m307. For m302 one signal pair stayed unproven after
``equiv_simple``, and ``equiv_induct`` stopped at a memory that it cannot
model. For m307 the next row and ``fp_rd_row`` stayed unproven, because
they differ after reset, and both methods of the script compare every
output in every cycle from any state. m304 and m307 are now proved
equivalent from reset with a miter.

The miter method (``scripts/mutants_eqy.py --method miter <id>``) reads the
top module that the rules file ``dv/mutants/miter/<id>.sv`` names twice,
once from the source tree and once from a copy with the row applied, at the
parameters that the file gives. The submodules that the file lists are cut
out: both copies share their outputs, and their inputs are compared like
outputs. This is sound because a cut submodule that sees equal inputs from
one state gives equal outputs, and ``make elab`` finds no combinational
loop through it. Yosys makes every remaining register an output
(``expose -dff``), and the generated miter starts both copies in reset
from one arbitrary state. In every later cycle it asserts that every
register pair, every output and every input of a cut submodule are equal,
except the registers and outputs that the file frees. For those the file
gives its own assertions, which tie the mutated register to the control
state or compare an output only while its valid strobe is high. SymbiYosys
proves the miter by k-induction at depth 2 with Yices. The pairwise
assertions make the induction close, so the proof holds for every cycle
from reset and is not a bounded check.

.. list-table::
   :header-rows: 1

   * - Row
     - Miter
     - Rules
     - Result
   * - m304
     - ``mrm_fp`` at LANES = 8, with the energy lanes, the energy RAM, the
       floor, the peak tracker, the edge search, the fit and the templates
       cut out, 33 register pairs and 118 compared signals
     - The row counts are equal, or the unit is idle
     - Proved in 47 s, 18 s of it process time in ``sby``
   * - m307
     - The same, with 117 compared signals
     - The next rows are equal, or the unit is idle, and ``fp_rd_row`` is
       equal while ``fp_rd_req`` is high
     - Proved in 53 s, 23 s of it process time in ``sby``

The times are those of ``make mutants MUTANT_IDS="m302 m304 m307 m404"``,
on a machine shared with other jobs. WMAX stays at 1,024, because
``mrm_fp`` needs at least ten lag bits for the search-back span, and
LANES = 8 narrows the row buffer of the reader. Neither rule depends on the size.
Three runs show that the proofs are not vacuous. With the row-count rule
replaced by plain equality, the m304 miter fails in step 1 of the base
case, and so does the m307 miter when ``fp_rd_row`` is compared in every
cycle. m310, which ``fp_unit`` kills, is not proved by the same miter with
no register freed. SymbiYosys also checks in every step of the base case
that the assumptions can be met.

Every mutant copy builds its testbench without optimization and shares
compiled objects with the other copies through ccache, because the build
takes nearly all of a unit test's time. The figures above for m062 to
m119 were measured before that change.

You can restrict a later draw to the lines changed since a commit with ``--changed-since`` and leave folders out with
``--exclude``. To run some rows alone, give their ids:

.. code-block:: sh

   python3 scripts/mutants.py -j 2 m052 m053
   python3 scripts/mutants_eqy.py m020

.. list-table::
   :header-rows: 1

   * - Rows
     - Drawn over
     - Killed
     - Equivalent
     - Waived
     - Removed
   * - m001 to m040 (38 rows)
     - Every unit
     - 30
     - 6
     - 2
     - 2
   * - m041 to m050
     - Lines changed outside ``rtl/fp``, ``rtl/chk`` and ``rtl/top``
     - 7
     - 3
     - 0
     - 0
   * - m051 to m058
     - ``rtl/fp`` lines changed by the 36-bit revision
     - 6
     - 0
     - 0
     - 2
   * - m059 to m061
     - New lines of ``rtl/top/mrm_core_frame.v``
     - 3
     - 0
     - 0
     - 0
   * - m062 to m119
     - The other lines changed outside ``rtl/fp``, ``rtl/chk``, ``rtl/top`` and ``rtl/corr``
     - 42
     - 12
     - 0
     - 4
   * - m150 to m155
     - ``rtl/corr`` lines changed by the move of the CIR sums to RAM
     - 2
     - 0
     - 0
     - 4
   * - m170 to m174
     - Lines of ``rtl/chk`` changed by the move of the window to macros
     - 5
     - 0
     - 0
     - 0
   * - m180 to m197
     - The 18 lines of ``rtl/corr`` changed since the stream ingress draw
     - 14
     - 0
     - 0
     - 4
   * - m198 to m200
     - Key stage word 0 (by hand) and the ``FORCE_MACROS`` condition of both RAM wrappers
     - 3
     - 0
     - 0
     - 0
   * - m201 to m311 (32 drawn, 11 replacing removed rows)
     - ``rtl/fp`` lines changed by the review fixes
     - 29
     - 2
     - 0
     - 12
   * - m312 to m316 (by hand)
     - The five changed ``rtl/fp`` control lines for which the draw found no operator
     - 5
     - 0
     - 0
     - 0
   * - m233 to m269 and m330 to m337 (37 rows)
     - Lines of ``rtl/chk``, ``rtl/mf``, ``rtl/corr`` and ``rtl/dma`` changed by the review fixes, and the FIFO's pointer wrap (m267 to m269 by hand, m330 to m337 in place of removed rows)
     - 34
     - 3
     - 0
     - 8
   * - m270 to m296
     - Lines of ``rtl/regs`` and ``rtl/seq`` changed by the review fixes
     - 27
     - 0
     - 0
     - 0
   * - m400 to m417 (by hand)
     - Changed logic lines of ``rtl/chk``, ``rtl/corr``, ``rtl/dma``, ``rtl/mf`` and ``rtl/regs`` for which the draw found no operator
     - 18
     - 0
     - 0
     - 0
   * - m420 to m439 (by hand)
     - The event buffer scrub, the scheduler's polarity clears and the FIFO's data clear
     - 19
     - 0
     - 0
     - 1
   * - m440 to m465 (by hand)
     - The correlator's per-bank read enables and the checker's descriptor register
     - 26
     - 0
     - 0
     - 0
   * - m470 to m479 (by hand)
     - The polarity clears of the correlator's open-pulse table and the checker's event registers
     - 10
     - 0
     - 0
     - 0
   * - m500 to m517 (by hand)
     - The event buffer's macro row read-back and the two-port wrapper's read enable
     - 17
     - 1
     - 0
     - 0
   * - m550 to m588 (13 drawn, 17 by hand, 9 replacing removed rows)
     - Lines changed to carry the fraction and the residual at 1/1024 and round TS_Q6 once
     - 30
     - 0
     - 0
     - 9
   * - m520 to m536 (by hand)
     - The simulation-only read data poison of both RAM wrappers and their synthesized read lines
     - 2
     - 0
     - 0
     - 15
   * - m600 to m619 (by hand)
     - The poison module ``mrm_ram_poison`` and the wrapper lines that feed it in both forms
     - 20
     - 0
     - 0
     - 0
   * - m700 to m733 (by hand)
     - The correlator's write-back hold, its flag pipeline and MRM_FP_PAR
     - 34
     - 0
     - 0
     - 0
   * - m740 to m758 (by hand)
     - The shared RAM sizing include, the wrappers' single poison instance and ``forward``
       output, and the event buffer's use of both
     - 17
     - 2
     - 0
     - 0

The macro row read-back replaced the line of m430, the scrub's trailing
read address, so the row was removed. m429, m431 and m432 keep their faults
on the changed lines of the read enable, the write enable and the write
address. m510, which keeps the row-written flags over a job end, is proved
equivalent by a miter from reset at DEPTH = 8 in two rows (FLOP_ROWS = 2,
``dv/mutants/miter/m510.sv``). The second row's first entry is written in
the job end cycle, so that row is read back first, and entry 0 is written in
the next cycle, before the first row can be read.

The rows of m041 to m050 are these:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m041
     - ``mrm_stsgen_keystore.v`` 77
     - Key stage word 2 written on select 3
     - ``stsgen_unit``
     - Killed
   * - m042
     - ``mrm_corr_lanes.v`` 140
     - ``&&`` to ``||`` in the forward select
     - ``corr_sweep``
     - Killed (``a_lag_sum``)
   * - m043
     - ``mrm_seq_validate.v`` 177
     - ``>`` to ``>=`` in the positive drift limit, low half
     - ``seq_unit``
     - Killed
   * - m044
     - ``mrm_dma.v`` 236
     - ``+`` to ``-`` in the ring index wrap
     - ``dma_small``
     - Killed (``mrm_dma_ring_range``)
   * - m045
     - ``mrm_seq_validate.v`` 176
     - ``!=`` to ``==`` in the positive drift limit, high half
     - ``seq_unit``
     - Killed
   * - m046
     - ``mrm_seq_record.v`` 131
     - One bit less of zero padding in TS_Q6
     - ``seq_unit``
     - Survived, proved equivalent with eqy
   * - m047
     - ``mrm_corr_lanes.v`` 169
     - ``&`` to ``|`` in the bank read select
     - ``corr_sweep``
     - Killed (``a_lag_sum``)
   * - m048
     - ``mrm_dma_fetch.v`` 153
     - Wider sign extension of a CIR word
     - ``dma_small``
     - Survived, proved equivalent with eqy
   * - m049
     - ``mrm_regs.v`` 240
     - ``VERIFY[0]`` to ``VERIFY[1]`` in CONFIG
     - ``regs_unit_verify``
     - Killed
   * - m050
     - ``mrm_dma.v`` 341
     - Wider zero padding of the block beat count
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes

m048 and m050 widen a replication that is then cut to the target width,
and m046 shortens a concatenation that its 64-bit target extends with a
zero again, so none of them changes the netlist. The first run of m046
timed out in its build on the loaded machine, and a second run survived.
eqy proved m046 in 2.5 minutes (83 s of CPU time) and m048 in 3.5 minutes
(85 s of CPU time). For m050 eqy split ``mrm_dma`` into 8,235 partitions
and was stopped after 15 minutes, so ``mutants_eqy.py --method equiv``
proved it instead, in about 2 minutes. That method matches the 10,170
signals of the flattened gold and gate modules by name and proves every
pair with ``equiv_simple`` and ``equiv_induct``.

The rows of m062 to m119 are these:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m062
     - ``mrm_regs.v`` 601
     - DMA_ERR read with its valid bit stuck at 1
     - ``regs_unit``
     - Killed
   * - m063
     - ``mrm_seq_validate.v`` 175
     - ``<`` to ``<=`` in the negative drift limit, low half
     - ``seq_unit``
     - Killed
   * - m064
     - ``mrm_dma_burst.v`` 178
     - ``-`` to ``+`` in the beats left after a burst
     - ``dma_small``
     - Killed
   * - m065
     - ``mrm_seq_validate.v`` 174
     - ``!=`` to ``==`` in the negative drift limit, high half
     - ``seq_unit``
     - Killed
   * - m066
     - ``mrm_dma_fetch.v`` 96
     - ``&&`` to ``||`` in the fetch issue, so the room is ignored
     - ``dma_small``
     - Killed
   * - m067
     - ``mrm_dma_fetch.v`` 97
     - ``!=`` to ``==`` in the fetch busy flag
     - ``dma_small``
     - Killed
   * - m068
     - ``mrm_seq_validate.v`` 187
     - MET_EN stuck at 1 in the address rule
     - ``seq_unit``
     - Killed by the unaligned address case
   * - m069
     - ``mrm_dma.v`` 271
     - Record take condition inverted
     - ``dma_small``
     - Killed
   * - m070
     - ``mrm_stsgen_check.v`` 131
     - Third segment length summed only with four segments
     - ``stsgen_unit``
     - Killed
   * - m071
     - ``mrm_seq.v`` 595
     - ``&&`` to ``||`` in the snapshot request
     - ``seq_unit``
     - Killed
   * - m072
     - ``mrm_seq_validate.v`` 168
     - ``==`` to ``!=`` in the spacing rule
     - ``seq_unit``
     - Killed
   * - m073
     - ``mrm_seq_validate.v`` 140
     - Segment length rule skips segment 0
     - ``seq_unit``
     - Killed
   * - m074
     - ``mrm_dma.v`` 391
     - ``==`` to ``!=`` in the second ring index after a clear
     - ``dma_small``
     - Killed
   * - m075
     - ``mrm_seq.v`` 502
     - Strobe count condition inverted
     - ``seq_unit``
     - Killed
   * - m076
     - ``mrm_seq_record.v`` 167
     - ``+`` to ``-`` in the high slice of TS_Q6
     - ``seq_unit``
     - Killed
   * - m077
     - ``mrm_dma_burst.v`` 145
     - ``&&`` to ``||`` in the burst issue limits
     - ``dma_small``
     - Killed
   * - m078
     - ``mrm_seq_validate.v`` 185
     - ``&&`` to ``||`` in the EARLY_EN rule
     - ``seq_unit``
     - Killed
   * - m079
     - ``mrm_seq.v`` 334
     - Inversion dropped from the FP table build wait
     - ``seq_unit``
     - Killed
   * - m080
     - ``mrm_seq_validate.v`` 184
     - ``==`` to ``!=`` in the PLACE rule's segment count
     - ``seq_unit``
     - Killed
   * - m081
     - ``mrm_stsgen_keystore.v`` 136
     - Key slot select inverted
     - ``stsgen_unit``
     - Killed
   * - m082
     - ``mrm_stsgen_check.v`` 132
     - ``==`` to ``!=`` in the fourth segment's share of the length sum
     - ``stsgen_unit``
     - Killed
   * - m083
     - ``mrm_seq_validate.v`` 169
     - ``<`` to ``<=`` in the window minimum
     - ``seq_unit``
     - Killed
   * - m084
     - ``mrm_seq_validate.v`` 186
     - SNAP_EN stuck at 0 in the address rule
     - ``seq_unit``
     - Killed
   * - m085
     - ``mrm_dma.v`` 208
     - Reset of the record port's ready flop inverted
     - ``dma_small``
     - Killed
   * - m086
     - ``mrm_regs.v`` 405
     - ``&&`` to ``||`` in the ring idle flag
     - ``regs_unit``
     - Killed
   * - m087
     - ``mrm_regs.v`` 429
     - ``||`` to ``&&`` in the key commit refusal
     - ``regs_unit``
     - Killed
   * - m088
     - ``mrm_seq.v`` 596
     - ``&&`` to ``||`` in the metrics request
     - ``seq_unit``
     - Killed
   * - m089
     - ``mrm_dma.v`` 215
     - ``&&`` to ``||`` in the record port ready
     - ``dma_small``
     - Killed
   * - m090
     - ``mrm_seq.v`` 289
     - Reset of the running job's descriptor copy inverted
     - ``seq_unit``
     - Killed
   * - m091
     - ``mrm_dma_burst.v`` 134
     - ``<=`` to ``<`` in the page room limit of a burst
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m092
     - ``mrm_seq.v`` 333
     - ``&&`` to ``||`` in the MF table build wait
     - ``seq_unit``
     - Killed
   * - m093
     - ``mrm_dma_burst.v`` 231
     - Inversion dropped from the block done pulse
     - ``dma_small``
     - Killed
   * - m094
     - ``mrm_dma_burst.v`` 133
     - ``&&`` to ``||`` in the burst size choice
     - ``dma_small``
     - Killed
   * - m095
     - ``mrm_dma_burst.v`` 144
     - ``!=`` to ``==`` in the burst issue's beats left
     - ``dma_small``
     - Killed
   * - m096
     - ``mrm_stsgen_keystore.v`` 75
     - Key stage write turned into a ``<`` expression
     - ``stsgen_unit``
     - Removed, does not build
   * - m097
     - ``mrm_regs.v`` 600
     - IRQ_ENABLE read as 1
     - ``regs_unit``
     - Killed
   * - m098
     - ``mrm_sched.v`` 418
     - ``&&`` to ``||`` in the event buffer write
     - ``sched_unit``
     - Killed
   * - m099
     - ``mrm_dma.v`` 242
     - ``==`` to ``!=`` in the trailer's beat count select
     - ``dma_small``
     - Killed
   * - m100
     - ``mrm_dma_burst.v`` 136
     - Wider zero padding of the largest burst in the page room compare
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m101
     - ``mrm_stsgen_keystore.v`` 76
     - Key stage word 1 written on select 2
     - ``stsgen_unit``
     - Killed
   * - m102
     - ``mrm_seq_validate.v`` 207
     - Wider zero padding of PRE_OFFSET in the PLACE_LAG rule
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m103
     - ``mrm_dma_fetch.v`` 95
     - ``+`` to ``-`` in the fetch room sum
     - ``dma_small``
     - Killed
   * - m104
     - ``mrm_stsgen_check.v`` 130
     - ``+`` to ``-`` in the first pair sum of segment lengths
     - ``stsgen_unit``
     - Killed
   * - m105
     - ``mrm_dma.v`` 291
     - Wider zero padding of the slot offset
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m106
     - ``mrm_dma_burst.v`` 139
     - Shorter zero padding of the burst length in the page address
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m107
     - ``mrm_seq_record.v`` 222
     - Wider sign extension of T_Q
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m108
     - ``mrm_dma.v`` 302
     - ``+`` to ``-`` in the carry into the top slice of the slot address
     - ``dma_small``
     - Killed by the ring across a 2^52 boundary
   * - m109
     - ``mrm_dma_fetch.v`` 152
     - Wider sign extension of a CIR I word
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m110
     - ``mrm_seq_record.v`` 153
     - Wider sign extension of RESID_Q6 in the TS_Q6 difference
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m111
     - ``mrm_seq_record.v`` 204
     - Wider sign extension of FP_Q6
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m112
     - ``mrm_dma.v`` 237
     - ``+`` to ``-`` in the ring index after the next
     - ``dma_small``
     - Killed
   * - m113
     - ``mrm_seq_record.v`` 136
     - Wider sign extension of the TS_Q6 difference
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m114
     - ``mrm_dma_burst.v`` 132
     - ``-`` to ``+`` in the page room
     - ``dma_small``
     - Killed
   * - m115
     - ``mrm_dma_burst.v`` 177
     - One more bit of zero padding in AWLEN
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m116
     - ``mrm_dma.v`` 366
     - One bit less of zero padding in the metrics trailer's beat count
     - ``dma_small``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m117
     - ``mrm_seq_record.v`` 210
     - Wider zero padding of PEAK_LAG
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m118
     - ``mrm_seq_record.v`` 221
     - Wider sign extension of T_I
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes
   * - m119
     - ``mrm_seq_record.v`` 151
     - Shorter zero padding of STS_OFFSET in the frame time sum
     - ``seq_unit``
     - Survived, proved equivalent with Yosys equivalence passes

m068 and m108 survived their tests at first. In m068 MET_EN is stuck at 1
in the address rule, so a job whose metrics block is disabled is refused
for an unaligned MET_ADDR. The descriptors of ``seq_unit`` kept both
addresses aligned whenever their block was disabled, so the test now ends
with eight jobs that have unaligned SNAP_ADDR and MET_ADDR under each
setting of SNAP_EN and MET_EN. Their outcome comes from the validation
rules of the specification, which refuse an unaligned address only when its
block is enabled. In m108 the carry from the middle slice of the slot
address is subtracted from the top slice instead of added. Every ring of
``dma_small`` lay far below a 2^52 boundary, so no slot address carried
into bit 52. Every other ring clear of the DMA test now places the ring
across that boundary, and the test compares each record in memory at
RING_BASE + 64 times its slot. After these two changes m068 and the 28
rows against ``dma_small`` (m008, m011, m044, m048, m050 and every new DMA
row) were run again with ``scripts/mutants.py -j 2``, and all of them are
killed or equivalent. The other ``seq_unit`` rows were not run again,
because the new case runs after every earlier one and leaves their
stimulus unchanged.

The 15 equivalent rows were proved with ``scripts/mutants_eqy.py --method
equiv``, in 1 to 90 s each. Fourteen of them change the width of a zero or
sign padding that the expression or its target cuts or extends back. m091
changes ``<=`` to ``<`` in the page room limit of a burst. When the beats
left equal the page room, the other branch picks the page room, which is
then the same count, so the burst size does not change.

m096 was removed because it does not build. The change-relation operator
does not separate a case label from its assignment, so it turned the key
stage write of line 75 of ``mrm_stsgen_keystore.v`` into a ``<``
expression. With its fixed seed the draw picks the same operator for that
line again, so the hand-written row m198 covers the line.


The first-path rows of the first draw (m006, m020 to m024 and m031) were run
again after the 36-bit revision. m006, m021, m023, m024 and m031 are
killed, and ``scripts/mutants_eqy.py m020`` proved m020 equivalent again.
Three eqy re-runs of the m022 proof were stopped before they finished
(after 20, 46 and more than 70 minutes, with none of the proved partitions
failing). No test can kill m022, because the mutant loads a narrower zero
into the same register, which is extended to the same reset value.
``mutants_eqy.py --method equiv m022`` proved it on the revised RTL instead,
with 44,715 matched signal pairs.

Two rows of the first-path draw were removed. m058 puts a part-select on a
literal, and m051 widens the ``g_descent`` loop past the last lane, so its
selects fall outside the energy word and a second process drives the
descent flags of lane 3. Neither builds in the project's flow: m058 fails
the Verilator build, and m051 fails ``lint`` (Verilator ``-Wall`` and
slang) and ``elab``, although the Verilator simulation build alone accepts
it. m057 moves the reset of ``max_lag_q[0]`` to ``max_lag_q[1]``, which the
ports cannot show, because every pass clears the running maximum before it
is read. It is killed in ``fp_unit`` by the assertion ``a_max_cleared`` of
``mrm_fp_peak_checker``, which checks that the running maxima are zero
after reset and after every clear.

The checker window rows were run with ``scripts/mutants.py -j 2 m170 m171
m172``, and ``chk_random_1`` kills each of them through the checked record
fields. m170 reads the row below instead of the row above in the banks
below the start bank, m171 inverts the bank select of the write enable, and
m172 selects the write sample by bank modulo 3 instead of modulo 2.

The shared core has only three lines that the draw can take, all of them
control, because its other new lines are instances and declarations. m059
survived ``top_verify_sample_gap``, whose jobs that finish the checker early
all end in a late gap, and is killed by ``top_verify_latency_sweep``, where
the verdict of a job with the checker base at 0 never comes. Note that
``scripts/mutants_eqy.py`` reads only the folder of the mutated file, so it
cannot read a row in ``rtl/top``.

The move of the CIR sums to RAM changed ``rtl/corr`` twice, and each form
was drawn over with ``mutants_draw.py --changed-since 35fdea1``. Only three
changed lines can be drawn each time, all of them control, because the
other new lines are instances, declarations and the row selects, to which
no operator applies. The first draw (m150 to m152) was run on the first
form, where m150 and m152 were killed in ``corr_sweep`` and m151 did not
build. All three rows were then removed, because the bank controls moved
into ``mrm_corr_bank.v`` and the loop line of m151 does not build. The
second draw gives m153 and m154 in the bank module, both killed in
``corr_sweep`` by ``a_lag_sum``, and m155, which turns the bank loop into
an endless generate loop that Verilator refuses, so it was removed as well.
m042 and m047 were moved to their new lines and are still killed. The two
draws were run with ``scripts/mutants.py -j 2 m042 m047 m150 m151 m152``
and ``scripts/mutants.py -j 1 m042 m047 m153 m154 m155``.


Rows m233 to m266 were drawn over the lines of ``rtl/chk``, ``rtl/mf``,
``rtl/corr`` and ``rtl/dma`` that the review fixes changed, and m270 to
m296 over those of ``rtl/regs`` and ``rtl/seq``:

.. code-block:: sh

   python3 scripts/mutants_draw.py --changed-since d301ac9 --exclude rtl/fp --count 42

m267 to m269 are written by hand over the FIFO's pointer wrap, because the
draw leaves out ``rtl/common``. The wrapper test ``common_wrappers`` runs
them, because its 6-deep flop FIFO and 96-deep RAM FIFO are the only FIFOs
whose depth is not a power of two. m267 drops the wrap of the write pointer
and m268 wraps the read pointer at the all-ones address, and the assertion
``a_pointers_in_range`` of ``mrm_fifo_checker`` fails for both. m269 reads
the next head at the read pointer plus one, which ``a_read_in_range`` of
``mrm_ram_checker`` catches when the 96-deep FIFO wraps. Rows m233 to m296,
m330 and m331 were run with ``scripts/mutants.py -j 2`` in one run of 30 minutes and
2,820 s of CPU time on a machine shared with other jobs. A ``chk_random_1``
row took 54 to 76 s, nearly all of it the testbench build, a ``regs_unit``
row 23 to 45 s, a ``seq_unit`` row 97 to 108 s and the other rows 7 to
32 s. The rows that replace removed ones were run in the same way after
them.

Every row was also read by slang as ``make lint`` runs it, on both builds.
slang rejects eight rows, which were removed. m238 and m261 change the lane
offset of a sample select from ``lane*2`` to ``lane*3``, so the selects of
the upper lanes fall outside the sample word. m256, m258, m260, m262, m263
and m266 widen a zero or sign padding past its target, which slang reports
as a truncation (``-Wwidth-trunc``). Where the draw has a next operator for
the line, that operator replaces the row: m332 adds PRE_OFFSET in the
placement difference instead of subtracting it, and m333 gives the scaled
power one bit less of zero padding. The other six lines have hand-written
rows. m330 takes the I sample of a lane of positive polarity from the Q
half of its word, m331 drops the negation of the Q sample of a lane of
negative polarity, m334 zero-extends the matched filter's tap sum, m335
zero-extends the checker's I sample, m336 pads the pulse energy with ones
in the low half sum, and m337 zero-extends the low plane term of a matched
filter unit. Note that the stuck-at rows m233 and m240 also fail
Verilator's ``-Wall`` (for an input that the fault leaves unread), but they
build and slang accepts them, so they were kept. Verilator ``-Wall`` was
run only on m233 to m248.

``chk_random_1`` kills m330, m331, m335 and m336, and ``mf_unit`` kills
m334 and m337. m332 survives ``chk_random_1``, whose jobs all place by
register, so the placement difference is never read, and ``chk_place1``
kills it. The replacement rows were run with ``scripts/mutants.py -j 1
m332 ... m337`` and again with ``-j 2 m332 m333`` after m332 was given
``chk_place1``, each row in 8 to 57 s. They ran as m297 to m304 and were
renumbered afterwards, because other rows of the table hold those ids.

Three rows survived their tests and were proved equivalent with
``scripts/mutants_eqy.py --method equiv``. m259 and m264 give the energy
carry and the over-threshold flag one bit less of zero padding, which the
add extends back, and m333 does the same for the scaled power, which its
wire extends back. The proofs took 51 s for m259, 35 s for m264 and 8 s
for m333. Before it was removed, m256 was tried with both methods and
proved by neither. The equiv method left 1,680 signal pairs unproven after
7 minutes, because ``equiv_induct`` has no model for the memories of the
sample window's macro models, and eqy was stopped after 7.5 minutes while
it still partitioned ``mrm_chk``.

Five of the sequencer rows (m291 to m295) survived ``seq_unit`` at first.
Each raises the least STS offset of one DC_LOG2 by one, and the random
validation jobs of the test put STS_OFFSET at that limit for only some of
the DC lengths. ``seq_unit`` now ends with two jobs at every DC_LOG2 from
4 to 10 and two without DC removal, with STS_OFFSET one below the least
offset and at it. Their outcome comes from the test's own copy of the
validation rules of the specification. The seven rows over the DC offset
table (m288 and m291 to m296) were then run again with
``scripts/mutants.py -j 1``, and the test kills all of them, in 90 to
121 s each.

m520 to m536 are written by hand over the lines of the RAM wrappers that
carry the read data poison, because the draw leaves out ``rtl/common``.
Each row turns the poison off in some or all late cycles (the valid flag
stuck high or set in idle cycles, the mask zeroed or dropped from the read
data), poisons the valid cycle, freezes the mask or drops the
always-inverted bit 0. ``common_wrappers`` kills all of
them through its late samples, its reference array or ``a_read_data``.
m520 and m529 invert the read line that synthesis keeps, which only
``common_wrappers_synth`` builds, and it kills both. m524 steps the mask
counter down instead of up. The mask still changes every cycle, so no test
can tell, and ``scripts/mutants_eqy.py m524`` proves the module equivalent
for synthesis. Note that this proof holds for any change of a
simulation-only line, because Yosys defines SYNTHESIS, so it says nothing
about the poison in simulation. The rows were run with ``make mutants
MUTANT_JOBS=2 MUTANT_IDS="m520 ... m536"`` in 6.9 minutes of CPU time
(about 20 s a row), and m524 again after its proof was recorded.

When the poison moved into ``mrm_ram_poison`` and was added to the macro
form, the lines of m521 to m528 and m530 to m536, m524 among them, left
the wrappers, so those 15 rows were removed. m520 and m529 keep the
synthesized read line of the flop form and moved with their text, as did
m199, m200, m516 and m517. m600 to m619 are written by hand. m600 to m607
repeat the earlier faults on the module's own lines. m608 to m619 keep the
read enable of each form's poison high, feed it the write enable or the
tile read enable in place of the read enable (which poisons a forwarded
read in its valid cycle), drop the forwarded data from the held word, or
invert the macro form's synthesized read line. ``common_wrappers`` or
``common_wrappers_synth`` kills each of them, and m618 and m619 are also
run against ``common_ram_form``, which kills both. The 26 rows m600 to
m619, m520, m529, m516, m517, m199 and m200 were run with ``make mutants
MUTANT_JOBS=2 MUTANT_IDS="..." TEST_TIMEOUT=3000`` and all were killed, in
8.3 minutes of CPU time.

When each wrapper was given a single poison instance, the rows on the two
instances of each wrapper moved to the read enable of the one that is left.
m608, m611, m612 and m618 plant their faults there in the two-port wrapper,
and m613, m614, m616, m617 and m619 in the single-port wrapper. m608 and
m612 are therefore the same change, and so are m616 and m619 apart from
their tests. m611 feeds the instance ``rd_en && !forward``, which is the
tile read enable of the macro form. m520 and m529 invert the held word of
the flop form, and m610 and m615 invert the one synthesized read line of
each wrapper. m199 and m200 moved to the sizing rule in
``rtl/include/mrm_ram_macros.vh``, and m516 and m517 to the new tile read
enable. The event buffer no longer keeps a copy of the wrapper's write
stage, so m503 drops the collision flag from the row read, and m511 and
m512 hold the wrapper's ``forward`` low or compare the wrong address. m740
to m758 cover the other changed lines of the include, the wrappers and the
event buffer.

All 96 rows of the changed files were run with ``make mutants
MUTANT_JOBS=3 MUTANT_RECORD=0 TEST_TIMEOUT=1800 MUTANT_IDS="..."`` in 25.2
minutes of CPU time. These files are the wrappers, the poison module, the
include, the event buffer, and the FIFO and RAM users of ``rtl/fp``,
``rtl/corr`` and ``rtl/chk``, which gained an open ``forward`` connection.
92 rows were killed and the miters of m304 and m510 were proved again.
m755 and m756 survived, and ``scripts/mutants_eqy.py --method equiv``
proves both equivalent. With FLOP_ROWS = 1 the form flag of m755 does not
change the row depth and reaches only the bound checker, and the
single-port tables of m756 also pick a 128-deep macro for 256 x 52.

m404 loads the correlator's DMA lane register on the row reads of fp too.
The DMA takes the lane only while ``cor_lane_valid`` is high, which the
fault leaves alone, so no test result differed. The architecture states
that the lane register holds its value between DMA answers, and the
correlator's checker asserts it (``a_lane_held``). ``corr_sweep`` kills
m404 with it in its first frame, at an fp row read that follows DMA reads.

Rows m700 to m733 are written by hand over the lines of the write-back
hold in ``mrm_corr_issue.v`` and ``mrm_corr.v`` and over MRM_FP_PAR in
``mrm_defs.vh``. They shorten or lengthen the spacing, let the hold go a
cycle early or late, drop the PLACE qualifier, take the flag from the wrong
pipeline stage or table entry, or let a held row still win the
oldest-first choice. The constant assignments of the flag registers at
reset and at a job end, and of the hold counter at reset, have no rows.
Each flag is loaded again in the next cycle, before any issue can read it,
and no write-back task can be ready within 32 cycles of a reset, so no test
can tell such a fault apart. They were not proved equivalent.

m708, m709 and m712 lose the flag of a pulse whose event arrives while its
row waits on the event bus, and survived ``corr_sweep`` and the first
version of ``corr_wb_space``, whose events always came far ahead. The
frames with events only just ahead of their pulses kill them, and their
rows name both tests. m714 and m715 let a held row beat younger rows and
survived until the frame in which every fourth pulse writes back, where
``a_issue_when_ready`` kills them. All 34 rows are killed. The rows of
``rtl/corr`` that moved with the change (m001, m183, m187, m254, m446 to
m448 and m470 to m474) and m052, which moved in ``mrm_fp_defs.vh``, were run
again and are killed. The runs took 17.2, 4.6 and 1.2 minutes of CPU time
(``make mutants MUTANT_JOBS=2 MUTANT_RECORD=0 MUTANT_IDS="..."``), on a
machine shared with other jobs.

The fraction, the residual and TS_Q6 at 1/1024
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the fit fraction and the residual mean moved to 1/1024 and the record
began to round TS_Q6 once, four rows lost their lines and left the table:
m110, m111 and m113 (sign extensions of RESID_Q6, FP_Q6 and the TS_Q6
difference in the record) and m311 (the anchor's zero padding in FP_Q6).
The tables above keep their earlier results. Eight rows moved with their
text (``scripts/mutants_relocate.py``).

The draw over the changed lines found 13 lines with an operator
(``mutants_draw.py --changed-since 82f08d4``), one in control logic, and
took all of them as m550 to m562. Nine of them widen a padding past its
target, which slang rejects, so they were removed, and hand-written rows
m580 to m588 on the same lines take their place. Rows m563 to m579 are
written by hand over the lines that the draw skips or gives no operator:
the localparams that set the quotient width, the last quotient bit, the
saturated quotient, the residual's dropped bits and offset, and the
rounding constant, and the assignments that round FP_Q10, RESID_Q10 and the
TS_Q6 difference. Every row builds and slang accepts it on both builds.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
     - Test
     - Result
   * - m550
     - ``mrm_sched_resid.v`` 153
     - Last quotient step inverted
     - ``sched_unit``
     - Killed
   * - m551
     - ``mrm_seq_record.v`` 154
     - RESID_Q10 - 8 instead of + 8 before rounding
     - ``seq_unit``
     - Killed
   * - m552
     - ``mrm_seq_record.v`` 152
     - TS_Q6 difference - 8 instead of + 8 before rounding
     - ``seq_unit``
     - Killed
   * - m562
     - ``mrm_seq_record.v`` 153
     - FP_Q10 - 8 instead of + 8 before rounding
     - ``seq_unit``
     - Killed
   * - m563
     - ``mrm_fp_divider.v`` 19
     - One quotient bit fewer
     - ``fp_unit``
     - Killed
   * - m564
     - ``mrm_fp_divider.v`` 21
     - Saturated quotient at half its value
     - ``fp_unit``
     - Killed
   * - m565
     - ``mrm_fp_divider.v`` 22
     - Division stops one bit early
     - ``fp_unit``
     - Killed
   * - m566
     - ``mrm_fp_divider.v`` 129
     - Bit counter starts at 15
     - ``fp_unit``
     - Killed
   * - m567
     - ``mrm_fp_fit.v`` 389
     - Anchor weighted 512 instead of 1,024
     - ``fp_unit``
     - Killed
   * - m568
     - ``mrm_fp.v`` 589
     - FP_Q10 kept on NO_PATH
     - ``fp_unit``
     - Killed
   * - m569
     - ``mrm_sched_resid.v`` 22
     - RSUM scaled by 2^18 instead of 2^19
     - ``sched_unit``
     - Killed
   * - m570
     - ``mrm_sched_resid.v`` 28
     - Division stops one step early
     - ``sched_unit``
     - Killed
   * - m571
     - ``mrm_sched_resid.v`` 29
     - Quotient offset 256 instead of 512
     - ``sched_unit``
     - Killed
   * - m572
     - ``mrm_sched_resid.v`` 108
     - Wrong bit of the low slice in floor(RSUM / 2^19)
     - ``sched_unit``
     - Killed by the rounding-edge jobs (below)
   * - m573
     - ``mrm_sched_resid.v`` 140
     - Offset subtracted instead of added
     - ``sched_unit``
     - Killed
   * - m574
     - ``mrm_seq_record.v`` 91
     - Rounding constant 4 instead of 8
     - ``seq_unit``
     - Killed
   * - m575
     - ``mrm_seq_record.v`` 173
     - FP_Q10 zero-extended in the TS_Q6 difference
     - ``seq_unit``
     - Killed
   * - m576
     - ``mrm_seq_record.v`` 175
     - FP_Q6 truncated instead of rounded
     - ``seq_unit``
     - Killed
   * - m577
     - ``mrm_seq_record.v`` 176
     - RESID_Q6 truncated instead of rounded
     - ``seq_unit``
     - Killed
   * - m578
     - ``mrm_seq_record.v`` 181
     - TS_Q6 difference truncated instead of rounded
     - ``seq_unit``
     - Killed
   * - m579
     - ``mrm_seq_record.v`` 232
     - RESID_Q6 zero-extended in the record
     - ``seq_unit``
     - Killed
   * - m580
     - ``mrm_fp_fit.v`` 389
     - Anchor sign-extended
     - ``fp_unit``
     - Killed
   * - m581
     - ``mrm_seq_record.v`` 174
     - RESID_Q10 zero-extended in the TS_Q6 difference
     - ``seq_unit``
     - Killed
   * - m582
     - ``mrm_sched_resid.v`` 165
     - Quotient offset added instead of subtracted
     - ``sched_unit``
     - Killed (``a_resid_range``)
   * - m583
     - ``mrm_seq_record.v`` 149
     - Rounded TS_Q6 difference zero-extended
     - ``seq_unit``
     - Killed
   * - m584
     - ``mrm_sched_resid.v`` 142
     - First divisor N 2^9 instead of N 2^10
     - ``sched_unit``
     - Killed (``a_resid_range``)
   * - m585
     - ``mrm_seq_record.v`` 228
     - FP_Q6 zero-extended in the record
     - ``seq_unit``
     - Killed
   * - m586
     - ``mrm_fp_fit.v`` 390
     - Fraction zero-extended
     - ``fp_unit``
     - Killed
   * - m587
     - ``mrm_sched_resid.v`` 109
     - floor(RSUM / 2^19) zero-extended
     - ``sched_unit``
     - Killed (``a_resid_range``)
   * - m588
     - ``mrm_sched_resid.v`` 141
     - Offset 256 N instead of 512 N
     - ``sched_unit``
     - Killed

m572 survived ``sched_unit`` at first. It replaces bit 21 of the low slice
by bit 18, which moves floor(RSUM / 2^19) by a few units, and that changes
RESID_Q10 only when the mean residual lies close to a rounding edge. The
test now has four jobs of 129 pulses at a spacing of 8 samples whose drift
of 1,024, 1,023, -1,024 and -1,025 puts the mean residual exactly on the
edge at plus and minus 1/2048 sample and just beside it, where RESID_Q10 is
1, 0, 0 and -1 by the test's own position model. The rows were run with
``make mutants MUTANT_JOBS=1``, in 9 to 95 s each, and m572 and m580 to
m588 again after the new jobs. Before their removal the nine slang-rejected
rows built in Verilator and survived, because each extra padding bit is cut
off again.

The span check rows
~~~~~~~~~~~~~~~~~~~

Rows m800 to m988 cover the lines that the span check added or changed.
The summary table above holds only the rows from before it.

.. list-table::
   :header-rows: 1

   * - Rows
     - Lines
     - Test
   * - m800 to m835 (33 rows)
     - ``mrm_chk_span``, ``mrm_chk_span_lag``, ``mrm_chk_span_mul``,
       ``mrm_chk_recip``, ``mrm_chk_jitter`` and the span wiring of
       ``mrm_chk``
     - ``chk_span_random``, and ``chk_span_verify_jobs`` for the three rows
       of ``mrm_chk.v``
   * - m850 to m869 (18 rows)
     - ``mrm_chk_alias`` with its side and form passes, ``mrm_chk_mul`` and
       ``mrm_chk_dot``
     - ``chk_alias_random``, and ``chk_mul_random`` for the multiplier and
       the dot product
   * - m900 to m918 (18 rows)
     - ``mrm_fp_span`` and the span lines of ``mrm_fp.v`` and
       ``mrm_fp_energy.v``
     - ``fp_span``
   * - m950 to m988 (38 rows)
     - The span validation and THR_FACTOR rule of ``mrm_seq_validate``, the
       span reason and beats of ``mrm_seq`` and ``mrm_seq_record``,
       ``mrm_sched_jitter`` and its wiring in ``mrm_sched``, and the span
       beats of ``mrm_dma``
     - ``seq_unit`` (``seq_unit_verify`` for m954), ``sched_unit`` and
       ``dma_small``

m950 to m975 were drawn by ``scripts/mutants_draw.py`` over the lines
that the span check changed in these units. m976 to m986 were written by
hand on the new lines that the draw cannot reach (the committed tap reach,
the span beat hand-off, the record's span reason, the checked pulse count
and the residual magnitude), and m987 and m988 on the THR_FACTOR rule of
inline span jobs and on the flags of the coded exponents.

Fourteen rows carry a note. m956 is proved equivalent by a miter from
reset (``dv/mutants/miter/m956.sv``), because the pair sum that it changes
is read only once a span job has started, and that start loads it. m957,
m965, m967, m970, m971 and m973 to m975 change the width of a zero padding
or constant that the add, the product width or the slice width restores,
and eqy proves them equivalent. m860 to m863 and m867 are open. Each
changes the width of a constant in ``mrm_chk_alias`` that is extended or
truncated back to the same value, so no test can tell it apart, and
neither its miter nor the equiv and eqy methods finished in the time that
its note gives.

Three outcomes are recorded with the tests that were added for them. The
width-test pair at lags 30 and 63 of ``chk_span_random`` kills m801, the
class lags at exactly W and at -1 in ``fp_span`` kill m901, and the placed
three-segment case of ``seq_unit``, in which the third segment alone lifts
N to 128, kills m958, which survived the first run. m950 drops the last
field from the flags of the coded exponents. On the loop that the
reduction replaced, it read past the end of the exponent array, which
simulation returns as zero, and it was neither killed nor proved. Its row
carries no note, and its outcome on the new line is not recorded.

To decide these rows alone, run ``make mutants MUTANT_IDS="..."`` with the
row ids.

Some rows were removed. m814, m819 and m821 lost their lines when the
residual spread's second copy of its held inputs and the width tests that
U and LIMIT cannot fail were dropped, and m902 when TAIL and the slope
moved to their own FIFO. m851 and m853, on generate loops of the dot
product and the alias engine, left the table in the change that gave each
one-hot select of the engine its own loop index, and m968 does not build.
m099 left the table, because its line, the trailer's fixed metrics count,
is gone. The rows of the checker, the first-path unit, the core frame, the
sequencer, the DMA and the scheduler that the span check shifted moved
with their text to their new lines.

The registered ring flag
~~~~~~~~~~~~~~~~~~~~~~~~

When ``dma_ring_free`` became a register, four rows were written by hand
over its lines of ``mrm_dma.v``. m989 and m990 drop the term that holds
the next job back while a record waits to be written, m991 leaves the
record take out of the next value of that wait, and m992 reads the wait
before the edge instead of after it. ``dma_small`` kills m989, m991 and
m992 with its check of the flag in every cycle. m990 names
``top_ring_tight_2``, which kills it through the DMA checker's
``mrm_dma_ring_free``. With that assertion removed from a copy, the same
test still fails on the fault at its STATUS, counter and record checks
(a run made once by hand, not part of the table). m074, whose clear value
of the ring's second index moved into the next-state assignment, keeps
its fault on the new line, and m984 on its realigned line.

``scripts/mutants_relocate.py`` follows every line through the diff from
HEAD. It used to keep a row on any line that still read its text, so
m435 and m437, on the second of two identical job-end clears in
``mrm_sched.v``, were left on the first when the lines above them moved,
and a whole-table run at 3bde3c5 tried them there (m435 survived). Both
are back on their own lines and killed.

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
   * - ``mrm_regs``
     - ``mrm_regs_tb`` passes: 4,744 checks, 0 errors
     - Passes, with every control output known after reset
     - ``make gls UNIT=mrm_regs``
   * - ``mrm_ingress``
     - ``mrm_ingress_tb`` passes: 78 jobs, 142,028 samples compared, 231
       checks, 0 errors, including the mid-frame reset and a strobe in the
       first cycle after it
     - Passes, with every control output known after reset (4 data
       outputs unknown)
     - ``make gls UNIT=mrm_ingress``

``scripts/gls.sh`` is set up for these three units. Each of their
testbenches drives and checks the unit's ports only. The netlist of
``mrm_ingress`` is the ADC front end at the default slice width, so only
the ``ingress_unit`` configuration of the testbench applies to it. The
testbenches of ``mrm_sched``, ``mrm_corr`` and ``mrm_stsgen`` read internal
signals of the RTL, so they cannot run on a netlist as they are.

The gate-level runs are not rows of ``dv/tests.txt``, although the one of
``mrm_ingress`` takes about 35 s. They need the routed netlist, which is a
build output of ``make pnr-units`` and is not committed, and the layout
flow, which CI does not install. On a clean clone the row could only fail.

Running
-------

Run the model checks and scripts from the repository root:

.. code-block:: sh

   python3 -m dv.model.selftest
   python3 -m dv.model.rates --frames 2000 --seed 12
   python3 -m dv.model.ts_accuracy --frames 2000 --seed 7
   python3 -m dv.model.fp_error --frames 2000 --seed 21
   python3 -m dv.model.vectors --list

Run one top-level scenario, which builds the testbench against
``rtl/inline.f`` with ``scripts/vsim.mk``:

.. code-block:: sh

   python3 dv/tb/run_top.py snap_w1024_bp --seed 1

The vectors and the testbench binary go under ``build/model``.
