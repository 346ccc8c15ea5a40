Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it. Each row below is a fault they could show with a concrete case, the fix
that is now in the specification, and the test or run that covers it.
A test name refers to a line of ``dv/tests.txt`` and a ``.sby`` file to
``dv/formal``. "Not yet covered" means that no test exercises the case yet.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At W = 1,024 with the CIR snapshot on, a record written after the
       snapshot lands past the 2,048-cycle verdict limit.
     - serious
     - The record is written as soon as the verdict is final. The snapshot
       and metrics block follow, each with a trailer word, and write errors
       go to a sticky status with the sequence number.
     - ``top_snap_w1024_bp`` (W = 1,024, snapshot on, AXI backpressure, verdict latency measured against 2,048 cycles)
   * - R2
     - A 2,048-sample correlator window with the CIR in flops makes the
       correlator about 346,000 cells.
     - serious
     - Tasks of one pulse against one row start as soon as that row's
       samples arrive, so the window shrinks to a few hundred samples.
     - ``make synth`` (cells per unit at full size)
   * - R3
     - One 64-pulse segment at spacing 4 gives one-pulse blocks, 64 block
       sums every four cycles against a narrow RAM port.
     - serious
     - The block-sum RAM takes one 640-bit word (16 lags) per cycle,
       written by the lanes that close the block.
     - ``chk_seg64_sp4`` (unit) and ``top_spacing4_seg64`` (one 64-pulse segment at spacing 4, bit-exact)
   * - R4
     - The NCO phase, the timestamp counter and the position accumulator
       each put a wide add in a one-cycle loop.
     - serious
     - Each is split into narrow slices with a registered carry and skewed
       outputs, bit-exact.
     - ``derot_unit`` (+40 ppm frame over 171 carrier turns), ``ingress_unit`` and ``ingress_slice4_unit`` (binds on timestamp slice carries), ``sched_unit`` (drift at the limit); ``make synth`` timing
   * - R5
     - Seed 2^128 - 1 with 128 blocks passes a plain high-water compare and
       reuses counters after the wrap.
     - serious
     - The range check is done at 129 bits, a wrap is refused and the mark
       saturates.
     - ``stsgen_unit`` (seed 2^128 - 1: one block accepted, two refused) and the ``range`` task of ``mrm_stsgen_keystream.sby``
   * - R6
     - A checker base equal to the candidate puts the first path at lag
       index 0, so the early-lag span is never accumulated.
     - serious
     - The base is the placing first path minus PRE_OFFSET, and the
       descriptor check makes the early span fit.
     - ``chk_outside`` (first path below EARLY_SPAN and outside), the passing verdicts of ``top_s8_w512_n1024_clean`` and, in the verify build, ``top_verify_host_candidate`` (host candidate on a legitimate first path passes)
   * - R7
     - One scheduler feeding both the correlator and the later checker
       through a shallow FIFO makes the checker late, so every frame ends
       with OVERRUN.
     - serious
     - Row-ready tasks and a pulse event buffer that the correlator and
       the checker read with their own pointers.
     - ``chk_sp8_4096`` (W = 1,024, base at W - 64) and ``sched_unit`` (one reader held until the buffer is full)
   * - R8
     - Previous-segment placement needs fp's result before segment 2's
       first checked pulse, which a 512-chip gap at W = 1,024 breaks.
     - serious
     - Segment 1's finished rows stream from the correlator's write-back to
       fp, and the checker's input runs through a 1,280-sample delay line.
     - ``top_place_seg4_gaps`` (four segments, gaps of 0 and 512 chips, W = 1,024, previous-segment placement, a slip at a gap, bit-exact)
   * - R9
     - Tap writes for the next job race a frame start, so a frame runs on
       half-new taps.
     - serious
     - Commit register, generations recorded per descriptor at push, swap
       only at the binding of the first job that needs the new generation,
       SLVERR on tap writes while a committed set waits.
     - ``mf_unit`` (commit just before a bind, writes while pending ignored), ``top_edges_and_errors`` (SLVERR on tap writes while a set waits) and ``mrm_mf_swap.sby``
   * - R10
     - An abort mid-frame leaves keystream blocks in the FIFO and one in
       flight, and the next job on that slot takes them.
     - serious
     - The FIFO is flushed and the block in flight squashed at every job
       end, and the whole counter range is reserved at the key check.
     - ``stsgen_unit`` (abort, then a bit-exact job on the same slot) and ``top_abort_armed``; the ``counter`` task of ``mrm_stsgen_keystream.sby``
   * - R11
     - A second frame-start strobe mid-STS, or one held two cycles, re-bases
       the job.
     - serious
     - Edge detection, one binding per job, later edges only counted.
     - ``ingress_unit`` (strobes held two and three cycles, strobes in mid-frame) and ``top_edges_and_errors``
   * - R12
     - Verify build: a capture whose TLAST comes early, or whose first tag
       is past the span's start, leaves the job waiting forever.
     - serious
     - SAMPLE_GAP in both cases, with wrap-safe compares.
     - ``top_verify_sample_gap`` (first sample after EARLIEST, also across the 2^48 wrap, tag jumps, early TLAST and TLAST one sample short, each followed by a job that runs bit-exact) and ``ingress_stream_unit``
   * - R13
     - Zeroize flushes the keystream FIFO but not the polarities already in
       the event path.
     - minor
     - A zeroize that ends the job also flushes the pulse event buffer. Every
       job end and reset also clears the scheduler's pipeline and read
       queues and scrubs the buffer RAM to zero ahead of the next job's
       writes, and reads every macro row of the RAM once so that no row
       output keeps an event of the ended job.
     - ``top_zeroize_mid_frame`` and ``stsgen_unit`` (keystream buffer empty within 16 cycles); ``mrm_stsgen_zeroize.sby``; ``mrm_sched_evbuf.sby``; ``sched_unit`` (zeroize with a full buffer, the next job at once and zeroized during the scrub, RAM contents read back, a buffer whose producer catches the scrub, and macro row outputs after a scrub whose port the readers hold) with the assertions ``a_scrub_done``, ``a_scrub_ahead``, ``a_scrub_read``, ``a_row_due``, ``a_row_early``, ``a_queue_clear`` and ``a_end_clear``
   * - R14
     - E = 0 at the candidate lag lets the coherence test pass with nothing
       received.
     - minor
     - The coherence test requires E above E_FLOOR.
     - ``chk_efloor`` (E at and just above E_FLOOR) and ``top_verify_host_candidate`` (noise-only and all-zero frames rejected with COHERENCE)
   * - R15
     - The plan did not say whether the ring's write index advances when a
       record write fails.
     - minor
     - It advances, and the error is sticky with the sequence number.
     - ``top_bresp_error`` and ``dma_full_lat1`` (RING_WR advances after a record error)
   * - R16
     - The latency budget left out the front-end pipeline.
     - minor
     - Added to the budget.
     - Covered by the R1 measurement in ``top_snap_w1024_bp``

Second review
-------------

A second reading of the plan found five more cases, all of which held.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With previous-segment placement, an attacker active only in
       segment 1 shapes the final CIR while the checker sees segment 2
       alone, so a shortened distance passes every check.
     - serious
     - The CIR restarts at segment 2 and the residual mean uses the same
       pulses, so every pulse that forms the reported first path is
       checked.
     - ``corr_sweep`` (restart at segment 2 with the write-back rows checked), ``top_place_seg4_gaps`` and ``top_attack_seg1`` (attacker in segment 1 only, bit-exact); the same attacker is part of the rate population of ``model_rates``
   * - S2
     - The next job overwrites the checker's per-lag results while the DMA
       is still writing the previous job's metrics block.
     - serious
     - A job is admitted only after the DMA has read the previous job's
       CIR snapshot and metrics block.
     - ``mrm_seq_checker`` assertion (no admission while the DMA reads a previous job's CIR or metrics), ``dma_full_lat1`` (``dma_src_busy`` until the last read)
   * - S3
     - A job that ends before its frame (KEY, INVALID) leaves that frame to
       the next job, and every later job binds one frame early.
     - serious
     - The descriptor carries EARLIEST, and an armed job ignores earlier
       edges. In the verify build the stream is stalled until a job is
       armed, and a capture that ends before the span is discarded.
     - ``ingress_unit`` (EARLIEST in the past, in the future and across the wrap), ``top_edges_and_errors``, ``top_verify_short_capture`` (port stalled with no job armed, captures that end before EARLIEST dropped) and ``top_verify_armed_between``
   * - S4
     - An interrupt raised at the record hand-off can be cleared before the
       record is in memory, so software sleeps on a record that lands later.
     - serious
     - REC_WRITTEN is set when the write index advances after the record's
       write response. VERDICT stays a separate bit for latency.
     - ``dma_full_lat1``, ``dma_full_lat3`` and ``dma_small`` (REC_WRITTEN only after the record's response) and ``regs_unit``
   * - S5
     - Zeroizing an unrelated key slot clears the running job's keystream
       and pulse events.
     - serious
     - Only a zeroize that covers the running job's slot clears the AES
       state, keystream FIFO and event buffer and ends the job.
     - ``stsgen_unit`` and ``top_zeroize_mid_frame`` (zeroize of another slot first; the job completes bit-exact)

Checker noise-correction review
-------------------------------

The change that subtracts a host noise energy E_NOISE from the first-path
and early-lag energies was reviewed the same way, from the requirements and
the changed specification only, with the metric formulas worked in a small
Monte Carlo run. The review recomputed every width and found that none
that the specification states can overflow.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With the floor on the raw E[F], a clamped ES = 0 turns coherence
       into T^2 >= 0. E_NOISE = 2^32 - 1 passes every frame, and a lag
       holding only noise passes in about half of all frames.
     - serious
     - The floor applies to the corrected energy: coherence needs
       ES > E_FLOOR.
     - ``chk_noise_max`` and ``chk_noise`` (E_NOISE at or above E[F] gives COHERENCE), ``top_checks_noise`` and ``top_verify_host_candidate`` (noise-only lag rejected)
   * - C2
     - The host must know the noise energy to about 0.14 dB at -15 dB
       per-pulse SNR. The truncated pulse energy made the obvious host
       formula 0.27 dB high, which hides an early-detect/late-commit head.
     - serious
     - The pulse energy is rounded, so E_NOISE is N times the mean noise
       energy with no bias term. In-band measurement was not adopted,
       because an attacker can raise the energy at any lag the block would
       measure. The user guide gives the host formula and the accuracy it
       needs.
     - ``model_rates`` (detection and false alarms against an E_NOISE error of -1 to +0.5 dB)
   * - C3
     - An E_NOISE 1 dB low fails every legitimate -15 dB frame of 16,384
       pulses in coherence, and in the early-lag test with a wide span.
     - serious
     - As C2.
     - ``model_rates``
   * - C4
     - Even with an exact E_NOISE, ES is dominated by noise statistics
       below about 5,400 checked pulses at -15 dB, and the early-lag test
       fails any positive excess when ES is 0.
     - serious
     - No change to the checks. The rate measurement reports false alarms
       by N and SNR and the user guide states where the targets hold.
     - ``model_rates``
   * - C5
     - Previous-segment placement with a short, weak segment 1 finds no
       path and placed the checker at 0, so a legitimate first path fell
       OUTSIDE.
     - minor
     - With no path in segment 1 the checker is placed at PLACE_LAG, as
       for register placement.
     - ``chk_place1`` (no path in segment 1, base in the middle and clamped at both ends)
   * - C6
     - With no noise, a first path of 15 LSB or less gave pe = 0, so a
       clean path failed coherence.
     - minor
     - The rounded pulse energy moves the limit to 11 LSB.
     - ``top_zero_floor`` runs a noise-free frame bit-exact with the rounded
       energy; first paths of 11 to 16 LSB are not run
   * - C7
     - The record's EARLY saturates while the test uses the exact sum, so
       the record alone cannot reproduce the verdict for EARLY_SPAN above 8.
     - minor
     - The specification says so and points to the metrics block.
     - ``chk_noise_max`` (exact EARLY above 2^32 - 1 where the saturated value would reverse the test)
   * - C8
     - The reason bits that come with OUTSIDE were not stated.
     - minor
     - OUTSIDE is reported alone.
     - ``chk_outside`` (i = -1, -3, 64, 70 and EARLY_SPAN - 1)

First-path precision change
---------------------------

The plan of the change that widens the lag energy, adds PK_LOG2 and fits
around a local maximum was reviewed the same way (D4 and D5), and the
change was then checked against its plan with the bit-exact model, the
floating-point model and the true path delay (P1 to P5). Each row is a
fault shown by a failing case.
Checker span review
-------------------

The redesign of the checks, which tests every lag from F to F + CHK_SPAN
and predicts the incoherent energy of a legitimate path, was reviewed the
same way, first as a candidate in the model. It is now the span check of
the interface specification and of the RTL of both builds, and the
top-level tests ``top_span_*`` and ``top_verify_span_*`` run its frames
bit-exactly against the model. The rows below name the model tests that
hold each case.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D4
     - A rule that FP_Q6 moves only a few 1/64 sample per LSB cannot hold.
       A weak first path at THR decides a jump of several samples between
       the two models, and a flat top moves a local-maximum anchor by a
       lag.
     - serious
     - The decisions are made on energies whose rounding step at THR is a
       stated fraction of THR, the parabola gives the same FP_Q6 from
       adjacent anchors at a flat top, and the remaining flips are
       measured: 1 miss with a different anchor and none with a different
       leading-edge lag in 1,988 frames, and 5 frames whose leading-edge
       lag differs between the models, all within 1/64 sample.
     - ``model_ts_accuracy`` (misses by cause)
   * - D5
     - Counting only frames where the floating-point model finds a path
       lets THR_FACTOR 0xFF reach 99.49% with no change to the estimator,
       while 1.45% of frames get no timestamp.
     - serious
     - The thresholds stay at the shipped policy. The denominator is every
       frame where either model finds a path, a path in one model only is
       a miss, and frames with no path in either are reported apart.
     - ``model_ts_accuracy``
   * - P1
     - A fit that interpolates the threshold crossing between L - 1 and L
       moves FP_Q6 by 64 times the error of THR over e[L] - e[L - 1]. The
       rounded DC estimate makes the two models' THR differ by a few
       percent at small N (frame 49 of seed 7, N = 126: THR 11.29e6
       against 10.56e6 at the same gain, FP_Q6 2.8/64 sample apart), and
       only 379 of the 399 frames with a path among the first 400 of
       seed 7 were within 1/64 sample.
     - serious
     - The fit is anchored on the first local maximum at or after L, and
       the shipped templates fit a parabola there. Their words sum to
       zero, so THR cancels, and a leading edge decided one lag apart
       gives the same anchor.
     - ``model_ts_accuracy`` (99.14% with the misses by cause) and
       ``model_selftest`` (anchor and fit against plain loops)
   * - P2
     - At spacing 4 chips the search-back span of one lag short of the
       pulse period is 7 lags, while the strongest path can come 12
       samples after the first. 21.2% of spacing-4 frames reported a
       later path.
     - serious
     - The host sets SB_SPAN to 31 at every spacing, which PK_LOG2 makes
       safe. No rule changes.
     - ``make fp-error`` (late reports by spacing for each SB_SPAN)
   * - P3
     - With THR from the noise floor alone, the MF precursor of a strong
       path (18.5 dB below it three samples ahead, 35 to 52 dB below it
       further out) stands above THR at long N. 45.4% of frames of 4,096
       pulses or more reported a first path more than a sample early.
     - serious
     - PK_LOG2 = 4 sets THR at least 12 dB below the peak. A first path
       more than about 12 dB below the strongest is then not reported.
     - ``make fp-error`` (early reports by N, and the weak-first-path
       table for PK_LOG2 of 0 to 6), and at the top level ``top_thr_zero``
       (PK_LOG2 = 4 keeps weak lags ahead of the peak from being reported.
       On a noise-free frame the first path moves from lag 82, 31 lags
       ahead of the peak, to lag 112, next to it, bit-exact)
   * - P4
     - TS_Q6 takes a rounded RESID_Q6 from a rounded FP_Q6, and each is up
       to 1/2 of 1/64 sample from the floating-point value, so any other
       difference can take a frame past 1/64. The 15 misses at the same
       anchor differ by 1.04/64 to 1.47/64, and of their RMS of 0.428/64
       the two roundings make 0.408/64.
     - minor
     - The fraction and the residual are kept to 1/1024 and TS_Q6 is
       rounded to 1/64 once. The record fields keep their widths. Seed 7
       now has 1,982 of the 1,988 frames where either model finds a path
       within 1/64 sample (99.70%, against 99.14% before), seed 8 has
       1,980 of 1,986 (99.70%) and seed 9 has 1,983 of 1,990 (99.65%).
       At up to 16,384 pulses seed 7 has 1,991 of 1,992 (99.95%).
     - ``model_ts_accuracy``, ``model_ts_accuracy_seed8``,
       ``model_ts_accuracy_seed9``, ``make ts-full``, and
       ``model_selftest`` (the rounding against hand cases and exact
       fractions)
   * - P5
     - The plan left open how the distributed-arithmetic fit handles the
       offset-binary initial term. With its sign reversed, templates
       TPL1 = (0, 0, 0, 0, -127, 0, 0, 0) and TPL0 = (0, 0, 0, -127, 127,
       0, 0, 0), e[A] = THR + 1, e[A - 1] = THR - 1 and e[A + 1] at most
       e[A] give f = -64 instead of -32. The shipped templates sum to zero
       and hide it.
     - minor
     - The specification gives the identity for 2 NUM and 2 DEN, with the
       initial term subtracting the sum of the template words.
     - ``top_fp_tpl_offset`` runs these templates with THR_MIN chosen so
       that FP_Q6 is 7,176 and would be 7,175 with the initial term
       added, bit-exact. The model forms the sums directly, so only an RTL
       test with templates whose words do not sum to zero covers it.
   * - D1
     - With every test at every lag from F to F + 4, N = 1,024 and a
       -15 dB first path, the blocks at F + 4 are noise and phase agreement
       (PHA_TOL 1, PHA_MIN 12) fails about two frames in three. A +5 dB
       first path with a path 6 dB stronger 2 samples later fails the
       over-energy count inside the span.
     - serious
     - Across the span only the unexplained-energy test and an
       over-energy count against each lag's own coherent pulse energy run.
       The count's threshold is that energy raised by OVC_REL eighths plus
       OVR_THR, compared in quarter-octave energy codes as a per-lag
       histogram would, and OVR_MAX grows with N. Coherence, phase
       agreement, dispersion and early-lag energy stay at F. The false
       alarms of the span are budgeted by a threshold search on seed set
       11. The count across the span adds no detection within that budget,
       so it was dropped from the candidate and is kept in the rate script
       as a measurement only, and the count at F stays as specified.
     - ``model_span_alias`` (the +5 dB path with a path 6 dB stronger
       2 samples later passes the count, a +16 dB guessed head one
       sample ahead of a -5 dB path fails it alone),
       ``python3 -m dv.model.rates --span --reach`` (false alarms by N
       band and spacing, 3 in 1,894 on seed set 12, and the count alone);
       not yet in the specification, the RTL or a top-level test
   * - D2
     - Alias energy as a plain residue-class sum of CIR energies, at
       spacing 4, W = 512, N = 1,024, a +5 dB path and a +11 dB path 8
       samples later, also counts the sequence's own correlation terms and
       the noise of every class lag, so it over-subtracts by about 140
       noise deviations and a guessed head of that size passes.
     - serious
     - The predictor takes the class amplitudes at l + m P for m = -D to
       D, D from the delay spread over P. It removes from each the
       sequence sidelobes of the other class lags, the tested lag's own
       path included, in one pass with the exact sequence correlation
       C(d) and a host reciprocal of N, and gives back the pass's mean
       second-order share. It then weights each pair of alias amplitudes
       with the exact polarity sum of those neighbours and takes off the
       sidelobes' share of the coherent sum. Pairs across a gap or slip
       are left out, and the host takes out the noise that the coherent
       sum and the alias lags carry. The verify build takes these terms
       from the host, which solves the sidelobes out of its own CIR.
     - ``model_span_alias`` (the case above: the residue-class sum
       over-subtracts by up to 35 deviations, the class amplitudes as read
       by up to 26.2 and the predictor by at most 2.9, and a guessed head
       at -5 dB fails; bias and spread on 45 legitimate frames of seed set
       13 within 1 and 2 deviations at every spacing),
       ``python3 -m dv.model.rates --span --reach`` (bias and spread on
       legitimate frames, verify-build rates); not yet in the RTL
   * - D3
     - A commit-only attacker at N = 4,096, a -5 dB true path and +20 dB
       reaches a lag 5 samples earlier through the far MF taps at about
       -14 dB of the true path, 6 dB above THR, with every polarity right,
       so every energy test passes.
     - serious
     - The taps' reach is confined instead of checked: with SPAN_EN set,
       taps 0 to 5 and 10 to 15 must be zero, so committed energy cannot
       reach a lag more than 2.75 samples ahead of the true pulse's peak.
     - ``model_attack_causal`` and ``model_rates`` (commit-only variant in
       the population), ``python3 -m dv.model.rates --span --reach`` (none
       of 17,518 commit-only frames drawn on seed set 12 moves the first
       path with taps 6 to 9, and the candidate's rates are measured with
       those taps); no top-level scenario yet

Span candidate review
---------------------

The span check of the user guide ("Checking the span after the first
path") was read by a reviewer who had no part in it, against the
requirements, the specification and the candidate's model code. The
reviewer worked six cases, five in the model (one core, two to twenty
seeds per point, so the samples are small) and the arithmetic by reasoning
only. The attacker in segment 1 only (previous-segment placement moves the
checker base in 22 of 40 frames and gives OUTSIDE in 11, which costs
availability, not distance) and ADC clipping caused by the attacker (every
moving frame at +20 and +28 dB fails with SPAN) came out right and have no
row. The fixes below are in the bit-exact model and in the specification
of the span check, which has since moved from the user guide into the
interface specification (Span check). At the time of the review none of
them was in the RTL or in a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A legitimate path more than 64 samples after a tested lag lies
       outside the alias predictor's reach (the host policy's depth, and
       the cap D = 8 at spacing 4), so its alias energy counts as
       unexplained. A +5 dB first path with a second path 72 samples later
       at -6 or -3 dB gives a SPAN false alarm in 3 of 3 frames at
       N = 4,096 and 16,384. The test channel ends at 48 samples, so the
       measured rates never meet this case.
     - serious
     - ALIAS takes N times TAIL, the energy less FLOOR of every lag of the
       residue class past the depth whose energy is above THR. The
       first-path unit forms one such sum per residue class in a second
       pass over the CIR energies.
     - ``model_span_review`` (spacing 4 at N = 4,096 and 16,384 with a
       -6 or -3 dB path 72 samples later, and spacing 8 with a -3 dB path
       80 samples later, pass, and each fails without the tail); the far
       paths of the rate channel are measured by the rate runs
   * - S2
     - The limit has no term that grows with the lag's own coherent
       energy. At N = 16,384, spacing 8, a +5 dB path with a path 6 dB
       stronger inside the span and a residual carrier error of 60 ppb
       leaves 64 to 68 noise deviations unexplained and fails SPAN in 2 of
       2 frames (30 ppb passes on the margin). The rate runs assume exact
       NCO_INC and DRIFT.
     - moderate
     - The limit adds (UEX_REL + 16) / 1024 of ``N |T|^2 + max(ALIAS, 0)``.
       The host's carrier estimate must be within 60 ppb, and the host
       writes UEX_REL as 1.5 times the coherent loss of a 60 ppb linear
       phase error over the checked pulses. The factor covers lags on the
       slope of a strong path, where the loss reached 1.48 times the
       linear-phase value.
     - ``model_span_review`` (the case above at 0 and 60 ppb passes, and
       UEX_REL against the loss of a direct sum over the pulse positions);
       residual errors within 60 ppb are drawn in the rate runs
   * - S3
     - UEX_THR = 0 turns the test off, so a zero noise estimate leaves only
       the early-lag test: Cicada frames at +20 dB that fail SPAN with the
       host's estimate pass with an estimate of zero. A strict zero limit
       fails instead, because a noise-free legitimate frame leaves 1.2% of
       the lag energy unexplained.
     - moderate
     - With SPAN_EN set, UEX_THR = 0 is INVALID. The relative term of the
       limit has a fixed floor of 16/1024 in the block, which the host
       cannot lower. With the timing term in place a noise-free frame
       leaves at most 0.11% unexplained.
     - ``model_span_review`` (UEX_THR 0 INVALID, and a noise-free frame
       below the floor that passes); ``top_zero_floor`` does not set
       SPAN_EN
   * - S4
     - At N = 64 and spacing 4 the one-pass sidelobe removal leaves an
       error of about 2 D / N of the alias, so the predictor over-subtracts
       by up to 32.6 noise deviations (1st percentile 17.1) on 286 frames,
       which gives a guessed head slack. No miss was shown (10 moving
       Cicada frames all fail).
     - moderate
     - ALIAS_DEPTH must be at most N / 16, so 2 D / N is at most 1/8, and
       the tail of S1 covers the class paths past the depth. At N = 64 and
       spacing 4 this gives D = 4.
     - ``model_span_review`` (N = 64, spacing 4, a +15 dB path 3 samples
       after the first, 8 frames: the predictor less an exact
       floating-point solve is -0.60 to +3.37 deviations at D = 4 and up to
       +29.4 at D = 8; the check allows 4 deviations)
   * - S5
     - The model gives the sidelobe-free class amplitudes and the
       quadratic-form terms no widths. From their bounds the predictor
       needs about 1,054 multiplies per lag at its operand widths, which
       puts the inline verdict near 2,000 of the 2,048 cycles, and the
       76-bit claim for U is not derived (ALIAS can reach 2^77). JITTER in
       Q12.8 cannot hold N / 4 at N = 16,384.
     - moderate
     - Every width is derived in the span check's width table. The
       sidelobe-free amplitudes saturate to 18 bits, U and LIMIT are 84-bit
       values, and a term that would not fit its width fails the lag.
       JITTER is formed and saturated to 24 bits by the block, and RECIP
       is formed by the block. The multiply count is recounted for fifteen
       tested lags (about 16,500, 48 multipliers for about 350 cycles).
     - ``model_span_review`` (terms past their widths fail, saturation of
       xh and JITTER, JITTER and RECIP against floating point); the
       latency is an estimate, not built
   * - S6
     - The user guide's INVALID rules for SPAN_EN (CHK_SPAN, ALIAS_DEPTH,
       the EXPL exponents, the verify-build rules and the confined MF
       taps) are not in the model's descriptor validation, so the model
       runs SPAN_EN jobs with full taps, which leaves the commit-only case
       of D3 open. The self-test indexes lags before the window without a
       guard, and computes JITTER over all pulses where the rate script
       uses the checked ones. RECIP can be checked with one multiply and a
       compare, where the guide says it cannot be checked.
     - minor
     - The rules are in ``validate`` of ``dv/model/fields.py``, which
       takes the committed taps. The class amplitudes are guarded at both
       window ends, JITTER is formed from the checked pulses, and RECIP is
       formed by the block rather than written by the host.
     - ``model_span_review`` (one descriptor per rule, in both builds)

Review of the span decisions
----------------------------

A reviewer who had no part in them read the requirements, the span
candidate, rows S1 to S6 and the decisions that followed them. The fixes
are in the bit-exact model and the span specification, now in the
interface specification. At the time of the review none was in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - At N = 1,024 and spacing 8, a -12 dB first path with a +5 dB path 6
       samples later makes the twin report the later path. A raised
       attacker at +10 dB sends a guessed head 6 samples early, below THR,
       and commits on the true path, so the report moves 1.8 m earlier than
       the twin's. Counting against the true path alone would drop this
       frame. The head leaves about 20 noise deviations unexplained at
       F - 6, where no test looks.
     - serious
     - Frames count when they are ahead of the twin or of the true path
       (row P1). The unexplained-energy test also runs at F - PRE_SPAN to
       F - 1 (PRE_SPAN up to 10) with its own limit, UEX_THR times
       PRE_SCALE quarters, and sets REASON bit 8 (PRE). Its false alarms
       are part of the budget of the threshold search. In the rate runs
       most such frames leave only a few noise deviations at every tested
       lag, because the true path is weak and so is the head. A raised
       commit on the true path leaves a first path narrower than one path,
       and the width test (NARROW_FRAC, NARROW_MIN) sets SPAN for it. The
       rest are not rejected: 57 of 500 early-detect/late-commit frames of
       seed set 12 lie on the true path after a late twin and pass.
     - ``model_span_review`` (four such frames, moved 5.5 samples, fail
       PRE at F - 6 and F - 5, and their twins pass);
       ``model_span_narrow`` (single paths pass the width test at every
       fraction); the rate runs
   * - Q2
     - A twin that reports 3 samples early and a ghost 6 samples ahead of
       the true path is 1.8 m short but only 3 samples ahead of the twin.
     - moderate
     - Closed by the union count of P1.
     - As P1
   * - Q3
     - Spacing 4, N = 128, true path at -5 dB. The attacker resends each
       pulse with its true polarity 11, 19, 27, 35 and 43 samples late at
       +11 to +12 dB. Their sequence sidelobes cross THR 5 samples before
       the true path, the predictor explains all of that energy, and the
       frame passes 1.5 m short. The generator never drew this attack.
     - serious
     - From the class amplitudes and C(d) the block forms the
       sidelobe-free amplitude xh(0) at F and sets REASON bit 9 (WEAK)
       when its energy is below SLF_FRAC sixteenths of THR (12 in the
       measured policy). The delayed-copy attack is added to the
       generator and the rate runs.
     - ``model_span_review`` (every frame of 300 seeds whose first path
       lies 3.3 samples or more ahead fails, 5 of 5 by WEAK at N = 128 and
       5 of 5 at N = 64; a legitimate first path with a stronger path 16
       samples later passes); the rate run of seed set 12 detects 7 of 100
       delayed-copy frames, 92 of which are counted only because a late
       twin moves back onto the true path; no top-level scenario yet
   * - Q4
     - Verify build, row D3's frame (N = 4,096, true path -5 dB,
       commit-only attacker at +20 dB) with a host whose own unconfined
       filter puts its candidate 5 samples early. The block's confined
       filter sees only noise at F, U is noise, and the frame passes 1.5 m
       short.
     - serious
     - The verify build sets REASON bit 9 (WEAK) when ``|T[F]|^2`` is
       below 256 N COH_MIN. The host writes COH_MIN as its own noise
       threshold (THR_FACTOR / 16 of pe_noise) less 3 dB, and a verify
       descriptor with SPAN_EN and COH_MIN = 0 is INVALID. A sidelobe of a
       stronger path carries coherent energy, so the host also solves the
       sidelobes out of its own CIR at its candidate and withholds it when
       ``16 |xh(0)|^2`` is below SLF (12) times its threshold.
     - ``model_span_review`` (a verify job with its candidate on noise
       fails WEAK, one on the true path keeps it clear),
       ``model_verify_span`` (this frame with the candidate 5 samples early
       fails PRE and WEAK, its legitimate twin on the true peak passes, and
       the host's rule withholds a hand-summed sidelobe and keeps the
       path); the verify rate run on seed set 12 rejects 4 of 25
       commit-only frames, all 4 whose candidate lies 10 to 17 samples
       ahead of the true path, with 1 of 292 legitimate frames withheld
       (its host candidate is on a sidelobe 14.9 samples early). The other
       21 have their candidate within 1 sample of the true path or behind
       it and count only against a late twin. Closed in the model, with
       the host's rule in the rate script only; no top-level scenario yet
   * - Q5
     - At 14 misses in 1,738, ``model_rates`` on 500 frames reports MISS
       with probability 22% and ``make rates`` on 2,000 with 14%. The 95%
       interval reaches down to 98.65%, so a redrawn channel can flip the
       verdict with the checker unchanged.
     - moderate
     - The targets are decided on the 2,000-frame runs, each rate with its
       95% interval, and ``model_rates`` in CI is a regression check.
     - ``make rates``, ``make rates-full``, ``model_rates``

Span corner cases
-----------------

A reviewer who had no part in the span candidate worked nine cases through
the user guide's span specification by hand and then through the model,
with the measured host policy of ``span_fields``, on one to six frames per
case. Rows T4, T6 and T9 are fixed in the host policy and the interface
specification. Row T2 needs a change to the block's TAIL arithmetic, which
the RTL of the span check does not have, so its cases still fail in
``model_span_cases`` (listed in ``dv/known_issues.txt``). Spacings are in
chips.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A -8 dB first path with a path 8 dB stronger 2 samples later, at
       spacing 4 (N = 256), 8 and 16 (N = 1,024). The text defines every
       term. All six frames pass with F on the true path, and the WEAK
       energy beat lies within 1.1% of an exact floating-point solve of the
       class amplitudes.
     - none
     - None needed.
     - ``model_span_cases``
   * - T2
     - Spacing 4, a +3 dB first path and a dense tail of paths every
       sample from 33 to 199 samples later, each 16 dB (13 dB at N = 256)
       below the first. F lies on the true path, and 5 of 6 frames at
       N = 64, 256 and 1,024 fail SPAN and PRE, by up to 10 noise
       deviations at N = 64. TAIL leaves out every class lag past the depth
       whose energy is below THR. The guide bounds that loss at
       THR / FLOOR / sqrt(N) deviations per path (1.5 at N = 64), but about
       20 class lags past the depth add up. With every such lag counted as
       ``max(e - FLOOR, 0)`` all six frames pass, but U then lies 9 to 53
       deviations below its limit, against about 5 without the tail, so
       that sum runs high. The rate channel ends
       at 48 samples plus one far path, so the rate runs never meet this.
     - serious
     - Not fixed. No host field can cover it, because the host does not
       know the tail when it writes the descriptor. The fix needs TAIL to
       take every class lag past the depth above a tail threshold well
       below THR (for example 2 FLOOR), with a limit that allows for the
       noise of the added lags (about sqrt(k / N) deviations for k lags),
       and detection remeasured with a dense tail in the rate channel.
       That changes the block's arithmetic.
     - ``model_span_cases`` (fails, known issue)
   * - T3
     - A -3 dB path 70 samples after a +5 dB first path at spacing 16
       (N = 1,024, reach 2 x 32 samples) and 80 samples later at spacing 4
       (N = 256, reach 64). The tail of row S1 covers both and the frames
       pass. A far path below THR costs at most the bound of row T2.
     - none
     - None beyond row S1.
     - ``model_span_cases``
   * - T4
     - The residual carrier error alone holds at the bound: spacing 16,
       4 x 3,400 pulses (435 us, UEX_REL 241) at +60 ppb passes. But
       spacing 4, 4 x 4,096 pulses (131 us), a +5 dB first path and a
       +6 dB path 2 samples later fail PRE at 12 ppm offset with 0, 30 or
       60 ppb residual (+7 to +17 deviations at F - 7 and F - 4) and pass
       at 0 ppm. The drift sweeps the pulse residuals over a whole sample,
       and the timing term takes SLOPE of the tested lag only, while the
       class lags one period later (F + 1 and F + 4) lie on the slopes of
       the two paths. Summing SLOPE over the class lags l + m P,
       m = -D to D, makes both frames pass (the two lags at -20 and -13
       deviations at 0 ppb, -14 and -10 at 60 ppb). The rate runs use at
       most 1,024 pulses, where the
       drift stays below a sample.
     - serious
     - Fixed in the host policy, because the block's arithmetic stays as
       specified. The host knows the spread v of the checked pulses'
       residuals from the descriptor and adds 2 v to UEX_REL, so the limit
       grows with the alias and coherent energy that the timing error
       spreads. Both frames need about 1.2 v and pass with 2 v (UEX_REL
       195 and 197), every lag at least 17.9 deviations inside its limit.
       UEX_GAIN alone cannot do it: at its largest value (255) F - 4 of
       the 60 ppb frame still fails by 5 deviations. Summing SLOPE over
       the class lags in the block would cost less detection and is left
       for a later change of the arithmetic. ``make rates-full`` has not
       been run with this policy. On 500 legitimate frames of up to 16,384
       pulses the share changes no verdict (4 false alarms with and
       without it).
     - ``model_span_cases`` (both frames pass), ``model_span_review``
       (UEX_REL holds both shares)
   * - T5
     - The generator's delayed copies at +12 dB, aimed 5 samples ahead of
       a -5 dB path at spacing 8 and 16 (N = 256). The report stays on the
       true path in all six frames. Of 80 seeds each at N = 64 (spacing 8
       and 16) and N = 128 (spacing 16), with copies up to 156 samples
       late and so past the alias depth, only 3 frames move (15.6 to 15.8
       samples ahead, spacing 8), and all 3 fail WEAK. The test replays
       those 3 frames.
     - none
     - None beyond row Q3.
     - ``model_span_cases``, ``model_span_review``
   * - T6
     - A modem noise estimate of 0 on a noise-free frame. The host policy
       writes UEX_THR 0 (and COH_MIN 0 for the verify build), which the
       validation makes INVALID, so the job ends without a verdict. The
       guide's host policy does not say what to write. With the estimate
       of the rounding noise alone the noise-free frame passes, 40
       deviations inside its limit.
     - moderate
     - The host raises its estimate to at least the pe_noise of 1 LSB per
       ADC component before it writes the span fields. The rounding noise
       alone (``noise_pe`` at zero sigma) is not enough: the noise-free
       frame then fails SPAN and PRE, by 63 deviations at F, because the
       rounding of a noise-free signal is not spread like noise. From the
       floor of 1 LSB the frame passes, 11 deviations inside its limit at
       F, and both builds' descriptors are valid.
     - ``model_span_cases`` (zero estimate: valid descriptors of both
       builds, the floor applied, the noise-free frame passes)
   * - T7
     - Cicada and early-detect/late-commit attackers at +20 and +28 dB
       against a 0 dB path (spacing 8, N = 1,024), SAT_CNT 38 to 2,049.
       No frame passes. At +20 dB they fail SPAN, PRE or EARLY (two move
       F 19 samples ahead). At +28 dB F lands 140 to 253 samples
       late and the record is OUTSIDE, which costs availability only.
     - none
     - None needed.
     - ``model_span_cases``
   * - T8
     - One segment of 64 pulses at spacing 4, 8 and 16. The host's depth
       is 4, 4 and 2, RECIP is 32,768 and fits its 16 bits, and the
       legitimate frames pass. Placement from a single segment leaves no
       checked pulse and is INVALID.
     - none
     - None needed.
     - ``model_span_cases``
   * - T9
     - Zeroize of the running job's slot, abort or reset while the span
       tests run (about 850 cycles after the last sample). The span needs a
       window of 33 polarities with their exactness flags in mrm_chk, 168
       polarity sums, S1, S2 and one tail sum per residue class. The
       zeroization rules list the stores cleared within 16 cycles and say
       that no polarity of the ended job remains after the scrub, but
       neither covers this window or these sums, and the span section does
       not say what a zeroize, abort or reset in the span phase does. The
       block has one clock and one reset, so no other domain applies.
     - moderate
     - The interface specification (Span check, span state at a job end)
       states that the polarity window, the pair and correlation sums, S1,
       S2, the class sums of TAIL and every span term in flight are
       cleared at every job start and job end and by reset, and that a
       zeroize or abort during the span check ends the job ZEROIZED or
       ABORTED with REASON 0, no metrics block and the span state cleared
       at the job end (within 16 cycles for a zeroize).
     - Not yet covered by a test. The model has no zeroize inside a job,
       so a top-level scenario must check it
   * - T10
     - Text slips against the model. The WEAK test and TAIL named THR and
       FLOOR "of the record", whose fields saturate at 2^32 - 1, while the
       first-path unit's values reach 2^36 - 1 and the model uses them at
       full width. JITTER had no clamp at 0, and with nearly equal
       residuals the rounded ``S1 * S1 / N`` exceeds S2 (464 of the counts
       64 to 2,999 with every residual equal), so the formula as written
       gave -1 in a 24-bit unsigned field. S was written as a sum over
       every m, where the model leaves out m = 0. The bit positions of
       COH_MIN and the metrics trailer after the span beats were not
       stated.
     - minor
     - Text fixed to match the model, and moved with the span
       specification into the interface specification. The block takes up
       to 145 beats at MET_ADDR.
     - ``model_span_cases`` (JITTER of equal residuals); the other slips
       by the model's own code (``span_check``, ``class_alias``,
       ``coh_value``, ``block_words``)
