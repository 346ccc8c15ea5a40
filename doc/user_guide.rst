Marmande-UWB user guide
=======================

Setting the first-path fields
-----------------------------

The first path is found on the CIR of every job with the descriptor fields
below and the fit templates FP_TPL0 and FP_TPL1, which you commit once.
``first_path_policy`` in ``dv/model/rates.py`` writes the fields, and
``fit_templates`` in ``dv/model/channel.py`` gives the templates.

.. list-table::
   :header-rows: 1

   * - Field
     - How you set it
     - Shipped policy
   * - FP_SHIFT
     - max(0, ceil(log2 N) - 8), with N the pulses of the final CIR
     - As the rule
   * - THR_FACTOR
     - Constant
     - 0xC0 (12.0)
   * - THR_MIN
     - Constant
     - 1,024
   * - PK_LOG2
     - Constant
     - 4, so THR is never lower than 12 dB below the peak energy
   * - SB_SPAN
     - Constant, at least the delay from the first path to the strongest
       path plus two lags
     - 31 at every spacing
   * - FP_TPL0
     - Constant
     - 0, 0, 0, -62, 124, -62, 0, 0
   * - FP_TPL1
     - Constant
     - 0, 0, 0, -31, 0, 31, 0, 0

FP_SHIFT
~~~~~~~~

The shift keeps the largest lag amplitude within the 18-bit clamp and
keeps the lag energy fine enough near THR. At N = 2^k pulses a path at
+11 dB per-pulse SNR, the strongest path of the test channel, peaks at
about 88,000 of 131,071, so there is room for about 3 dB more. At the
noise of the test channel (12 LSB per ADC component, MF_SHIFT 5) the
noise floor F stays above 19,000 for every N up to 16,384, so THR is above
229,000 and one LSB of amplitude moves e near THR by at most 0.3% of THR.
A larger shift coarsens e near THR and a smaller one clamps strong paths.

Fit templates
~~~~~~~~~~~~~

The shipped templates fit a parabola through the energies of the fit
anchor A and its two neighbours, and the fraction is the vertex. A is the
first local maximum at or after the leading edge, so a leading edge
decided one lag earlier or later in a noisier copy of the CIR gives the
same A and the same FP_Q6. Where A itself moves by a lag, at a flat top
where e[A] and e[A + 1] are nearly equal, the vertex moves to the common
edge of the two lags from both sides, so FP_Q6 stays close. Both templates
sum to zero, so THR cancels from the fit.

An interpolated threshold crossing between L - 1 and L was tried first
(TPL0 = 0, 0, 0, -127, 127, 0, 0, 0 and TPL1 = 0, 0, 0, 0, -127, 0, 0, 0
with the fit anchored at L). It puts THR into the fraction, and the
rounded DC estimate of the ingress alone makes THR of the fixed-point and
floating-point models differ by a few percent at small N. On the first
400 frames of seed 7 it gave 379 of 399 frames within 1/64 sample of the
floating-point model (94.99%), against 395 of 399 for the parabola. The
energy centroid over L to L + 2 of the earlier templates gave 987 of 995
on the first 1,000 frames against 988 of 995 for the parabola, but 3 of
its 8 misses were leading-edge lags that differ between the models, which
the parabola absorbs. These comparisons were made with a variant of the
timestamp script that is not kept, at PK_LOG2 = 4 and the earlier
SB_SPAN.

Search-back span and peak-relative threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The search back from the peak must reach the first path when a later path
is the strongest. In the test channel the strongest path is up to 12
samples after the first, so SB_SPAN must be at least 14. The earlier
policy, one lag short of the pulse period, gave 7 lags at spacing 4, and
there 21.2% of frames reported a later path (``make fp-error``, below).

A span longer than the pulse period is safe only with PK_LOG2 set. With
a threshold from the noise floor alone, a strong path at long N raises
lags before it above THR in two ways. Its pulse through the matched
filter has a precursor 18.5 dB below the peak three samples ahead and
further ones 35 to 52 dB below it five to nine samples ahead. The
multipath of neighbouring pulses also lands one pulse period away and
leaves energy about N times below the peak there. With PK_LOG2 = 0 and
the earlier span, 45.4% of frames of 4,096 pulses or more reported a
first path more than a sample early. PK_LOG2 = 4 keeps THR no lower than
12 dB below the peak, and with SB_SPAN 31 only 0.3% of all frames and
none of 1,024 pulses or more were reported early.

The cost is that a first path more than about 12 dB weaker than the
strongest path is not reported, and FP_Q6 then falls on a later path. The
table gives the share of frames that report a weak first path six
samples ahead of a path at +5 dB per-pulse SNR (N = 1,024, spacing 8
chips, 100 frames per row, ``make fp-error``). With PK_LOG2 = 0 even an
equal first path is often reported early on its own precursor.

.. list-table::
   :header-rows: 1

   * - First path below the strong path
     - PK_LOG2 0
     - PK_LOG2 3
     - PK_LOG2 4
     - PK_LOG2 5
     - PK_LOG2 6
   * - 0 dB
     - 43%
     - 100%
     - 100%
     - 100%
     - 76%
   * - 3 dB
     - 66%
     - 100%
     - 100%
     - 100%
     - 99%
   * - 6 dB
     - 77%
     - 100%
     - 100%
     - 100%
     - 100%
   * - 9 dB
     - 96%
     - 51%
     - 100%
     - 100%
     - 100%
   * - 12 dB
     - 93%
     - 0%
     - 58%
     - 100%
     - 100%
   * - 15 dB
     - 96%
     - 0%
     - 0%
     - 54%
     - 100%
   * - 18 dB
     - 98%
     - 0%
     - 0%
     - 0%
     - 50%
   * - 21 dB
     - 77%
     - 0%
     - 0%
     - 0%
     - 0%
   * - 24 dB
     - 29%
     - 0%
     - 0%
     - 0%
     - 0%

If your channels have first paths more than 12 dB below the strongest,
use PK_LOG2 = 5 or 6 and accept more early reports at long N (0.8% and
6.2% of the frames of ``make fp-error`` at SB_SPAN 31, against 0.3%).

Timestamp accuracy
~~~~~~~~~~~~~~~~~~

The test ``model_ts_accuracy`` compares TS_Q6 with the floating-point
model over 2,000 frames of seed 7 at -10 to +5 dB per-pulse SNR, drawn
across spacing, segments, W, placement and drift with at most 1,024
pulses, with every first-path field at the shipped policy. A frame counts
when either model finds a path, and a path in one model only is a miss.
Frames with no path in either model are counted apart.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Target
   * - Within 1/64 sample of the floating-point TS
     - 1,971 of 1,988 frames (99.14%)
     - at least 99%
   * - No path in either model, apart
     - 12 of 2,000
     -
   * - Misses with a path in one model only
     - 1
     -
   * - Misses with a different leading-edge lag
     - 0 (5 frames have one, and all 5 are within)
     -
   * - Misses with the same L and a different fit anchor
     - 1
     -
   * - Misses with the same anchor, more than 1/64 sample apart
     - 15
     -

At the same anchor the difference has a mean of +0.008/64 and an RMS of
0.428/64 sample, and the largest was 1.47/64. Two roundings to 1/64
sample, of f and of RESID_Q6, give 0.408/64 on their own and together can
reach 1/64, so any other error can push a frame out. The other errors of
the fixed-point path are small, about 0.1/64 RMS, and they are largest
against the path at few pulses and low SNR. The misses are therefore
frames of few pulses: 98.23% are within for N of 64 to 255, 99.62% for N
of 256 to 1,023, and 100% at 0 to +5 dB. The rounded DC estimate is not
the cause here. A floating-point model that rounds the DC estimate as the
fixed-point model does gave an RMS of 0.416/64 against 0.415/64 on the
first 600 frames (a variant of the script that is not kept).

``make ts-full FULL_JOBS=2`` runs the same measurement with up to 16,384
pulses. It gave 1,986 of the 1,992 frames where either model finds a path
within 1/64 sample (99.70%), 8 frames with no path in either model, and
all 6 misses at the same anchor and at N below 1,024.

Error against the true path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make fp-error`` measures FP_Q6 - RESID_Q6 against the true delay of the
first path, the path delay plus the 7.5 samples of the MF, on 2,000
legitimate multipath frames of seed 21 at -10 to +5 dB with up to 16,384
pulses, and in the same run the weak-first-path table above. The errors
are in samples. A frame with no path (4 of 2,000) is left out.

.. list-table::
   :header-rows: 1

   * - Frames
     - Count
     - Bias
     - Median
     - Standard deviation
     - Beyond 1/2 sample
     - Beyond 1 sample
   * - All, shipped policy
     - 2,000
     - +0.051
     - +0.002
     - 0.815
     - 2.9%
     - 2.3% (0.3% early, 2.0% late)
   * - -10 to -5 dB
     - 684
     - +0.125
     - +0.005
     - 1.054
     - 3.7%
     - 3.1% (0.3% early, 2.8% late)
   * - -5 to +0 dB
     - 639
     - +0.009
     - -0.013
     - 0.277
     - 2.2%
     - 1.6% (0.3% early, 1.3% late)
   * - +0 to +5 dB
     - 677
     - +0.018
     - +0.010
     - 0.872
     - 2.8%
     - 2.1% (0.1% early, 1.9% late)
   * - N of 64 to 255
     - 354
     - +0.182
     - +0.010
     - 1.783
     - 5.1%
     - 4.3% (0.3% early, 4.0% late)
   * - N of 256 to 1,023
     - 653
     - +0.006
     - -0.006
     - 0.452
     - 3.2%
     - 2.1% (0.6% early, 1.5% late)
   * - N of 1,024 to 4,095
     - 689
     - +0.037
     - +0.004
     - 0.272
     - 2.0%
     - 1.7% (0.0% early, 1.7% late)
   * - N of 4,096 to 16,384
     - 304
     - +0.033
     - -0.003
     - 0.257
     - 1.6%
     - 1.3% (0.0% early, 1.3% late)
   * - Spacing 4 chips
     - 662
     - +0.042
     - +0.001
     - 0.666
     - 2.7%
     - 2.4% (0.5% early, 2.0% late)
   * - Spacing 8 chips
     - 656
     - -0.017
     - -0.001
     - 0.855
     - 1.7%
     - 0.9% (0.2% early, 0.8% late)
   * - Spacing 16 chips
     - 682
     - +0.126
     - +0.004
     - 0.895
     - 4.3%
     - 3.4% (0.1% early, 3.2% late)
   * - All, PK_LOG2 0 and SB_SPAN one lag short of the period
     - 2,000
     - -0.024
     - -0.023
     - 2.609
     - 27.3%
     - 26.5% (18.2% early, 8.3% late)
   * - All, PK_LOG2 0 and SB_SPAN 31
     - 2,000
     - -0.673
     - -0.037
     - 2.058
     - 23.5%
     - 22.9% (21.0% early, 1.9% late)
   * - All, PK_LOG2 4 and SB_SPAN one lag short of the period
     - 2,000
     - +0.665
     - +0.011
     - 2.472
     - 9.4%
     - 8.6% (0.2% early, 8.4% late)
   * - All, PK_LOG2 4 and SB_SPAN 63
     - 2,000
     - +0.017
     - +0.002
     - 1.361
     - 3.0%
     - 2.4% (0.4% early, 2.0% late)

The median error is within 0.02 sample in every group, and the spread
comes from the few frames that report another path. Of the 40 late
reports of the shipped policy, 30 have a stronger second path 2.0 to 2.9
samples after the first. Its main lobe swallows the first path's local
maximum, so the fit anchor and FP_Q6 fall on the second path, about two
samples late. The other 10 have a first path below THR, all at 157 pulses
or fewer and -5.9 dB or less. This was read from the late frames of the
same population with a diagnostic script that is not kept. A late report
lengthens the measured distance and never shortens it.

Setting the checker thresholds
------------------------------

Every checker threshold is a descriptor field, so you set them for each job
from what the modem knows before the frame arrives: the noise per ADC
component, the MF taps and MF_SHIFT, the DC window and the number of
checked pulses N. The thresholds are scaled by the pulse energy that noise
alone gives at a checked lag, so one policy serves every SNR, spacing and
frame length. Do not use the SNR of the frame being checked or the result
of an earlier frame on the same link, because an attacker can steer both.

Noise energy per pulse
~~~~~~~~~~~~~~~~~~~~~~

First compute pe_noise, the mean pulse energy pe of noise alone at a
checked lag. With sigma the noise per ADC component in LSB, h the MF taps,
SH the MF_SHIFT, K the DC_LOG2 and g = (255/256)^2 the power gain of the
rotator table, the noise variance per component at the MF output is

``var_y = (((sigma^2 + 1/12) * g + 1/12) * S2 + (sigma^2 / 2^K + 1/12) * g * S1^2) / 4^SH + 1/12``

with S2 the sum of h^2 and S1 the sum of h, and then

``pe_noise = 2 * var_y / 256``

The terms in 1/12 are the rounding of the ADC, the rotator and the MF. Drop
the last one when SH is 0. The term in S1 is the error of the DC estimate,
which stays close to DC after derotation and so passes the MF with its DC
gain. Leave it out when DC_EN is clear. Because pe is rounded to nearest,
no bias term is needed. For the MF taps of the test channel, sigma = 12
LSB, SH = 5 and K = 8, pe_noise is 37.32. The test ``model_rates`` passes
200,000 samples of noise alone through the bit-exact front end first, and
their mean pe is 37.33.

``noise_pe`` in ``dv/model/rates.py`` computes pe_noise, and
``host_policy`` in the same file writes every field below.

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - How you set it
     - Measured policy
   * - E_NOISE
     - NOISE_SCALE / 16 * N * pe_noise, rounded
     - 0 (NOISE_SCALE 0, correction off)
   * - E_FLOOR
     - FLOOR_SIGMAS / 16 * sqrt(N) * pe_noise, rounded
     - 0
   * - COH_THR
     - Constant
     - 0
   * - EARLY_SPAN, EARLY_THR
     - Constants
     - 4 and 0xC0 (12.0)
   * - OVR_THR
     - OVR_FACTOR * pe_noise, rounded
     - OVR_FACTOR 10 (373 at sigma = 12 LSB)
   * - OVR_MAX
     - ceil(N * OVR_RATE / 1024)
     - OVR_RATE 128 (one pulse in eight)
   * - PHA_TOL, PHA_MIN
     - Constants
     - 1 and 12
   * - DISP_HI, DISP_LO, DISP_MAX
     - Constants
     - 0x40 (4.0), 0 and 4
   * - PRE_OFFSET
     - Constant
     - 32

With the noise correction on, set E_NOISE to N * pe_noise and take
sqrt(N) * pe_noise as the standard deviation of the noise in E at one lag
(pe of noise is close to exponentially distributed). An E_FLOOR of about
2.33 standard deviations then fails the coherence test at a lag that holds
only noise in 99% of frames. Note that the floor also fails a weak
legitimate path whose energy is inside the noise, which is why the measured
policy leaves the correction off.

Choosing the thresholds
~~~~~~~~~~~~~~~~~~~~~~~

The policy was chosen on seed set 11 and measured on seed set 12, so the
figures below do not come from the frames that set the thresholds. The
search runs on the saved checker values of a rate run:

.. code-block:: sh

   python3 -m dv.model.rates --frames 1000 --seed 11 --save build/rates/tune11.pkl
   python3 -m dv.model.tune_checks build/rates/tune11.pkl --budget 0.005 --restarts 4

It searches each test in turn over a grid, E_NOISE both off and at
N * pe_noise, and keeps the setting with the highest detection of the
weaker attack at no more than 0.5% false alarms on the tuning set. The
search is a coordinate search with random restarts, not an exhaustive one.

How frames are counted
~~~~~~~~~~~~~~~~~~~~~~

Configurations are drawn across spacing 4, 8 and 16 chips, one to four
segments of 64 to 4,096 pulses, W of 256 to 1,024 (legal combinations only),
both checker placements and offsets up to 40 ppm. The CI run caps the total
pulse count at 1,024 and ``make rates-full`` at 16,384.

* Legitimate frames are multipath frames at -15 to +5 dB per-pulse SNR. A
  false alarm is a frame with status OK whose REASON is not zero. A frame
  with status NO_PATH has no first path to check, so it is counted apart
  and is neither a false alarm nor a pass.
* An attacked frame is drawn together with its unattacked twin, which
  shares the channel, the noise and the carrier phase. The attacker is at
  -10 to +20 dB relative to the true first path. A Cicada attacker sends
  random polarities 3.3 to 10 samples ahead of the true path. An
  early-detect/late-commit attacker sends a guessed-polarity head, then
  0.5 to 2 samples later the committed correct-polarity copy, which lands
  3.3 to 10 samples ahead of the true path. In a quarter of the frames
  with previous-segment placement the attacker is active in segment 1 only.
* An attacked frame counts when its first path (FP_Q6) is at least 3.3
  samples (1 m) earlier than on its twin. Attacked frames are drawn until
  2,000 of each kind count, and the run reports how many were drawn. A
  counted frame is detected when its REASON is not zero.

Measured rates
~~~~~~~~~~~~~~

``make rates`` runs ``python3 -m dv.model.rates --frames 2000 --seed 12``,
which measures seed set 12 with the policy above at no more than 1,024
pulses per frame. It prints one line per target with PASS or MISS and
fails when any target is missed. The CI test ``model_rates`` runs the same
measurement with 500 frames of each kind, because 2,000 draw about 52,000
frames. With 500 it gave 2 false alarms in 478 frames with a path (0.42%),
84.2% Cicada and 23.4% early-detect/late-commit detection.

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, ``make rates``)
     - Result
     - Target
   * - 2,000 legitimate frames, 98 with no path
     - 17 false alarms in 1,902 frames with a path (0.89%)
     - at most 1%
   * - Cicada, 47,198 drawn for 2,000 counted
     - 1,680 detected (84.0%)
     - at least 99%
   * - Early-detect/late-commit, 2,905 drawn for 2,000 counted
     - 479 detected (24.0%)
     - at least 99%

On the tuning set (seed set 11, 1,000 frames of each kind) the same policy
gave 4 false alarms in 953 frames with a path, 83.8% Cicada detection and
22.1% early-detect/late-commit detection. Both detection targets are
missed, and they are listed in ``dv/known_issues.txt``.

The over-energy count does almost all of the work. The table shows, on
seed set 12, what each test adds to the policy: the counted frames that
only it rejects, and the legitimate frames that only it rejects.

.. list-table::
   :header-rows: 1

   * - Test
     - Cicada frames lost when it is off
     - Early-detect/late-commit frames lost when it is off
     - False alarms it alone causes
   * - Coherence
     - 0
     - 0
     - 0
   * - Phase agreement
     - 0
     - 3
     - 4
   * - Dispersion
     - 5
     - 3
     - 2
   * - Early-lag energy
     - 4
     - 7
     - 3
   * - Over-energy
     - 1,116
     - 434
     - 6

The coherence test and the noise correction earn no place in this policy.
With E_NOISE at N * pe_noise, the best setting that the search found at no
more than 0.5% false alarms on seed set 11 detected 80.0% of Cicada and
16.6% of early-detect/late-commit frames, against 83.8% and 22.1% with the
correction off. A noise margin on the early-lag excess (EX less 1 to 6
standard deviations of the noise in EARLY, a trial that is not in the
specification) found no better setting either.

The reason is that the guessed head is the only part of an
early-detect/late-commit attack that differs from an earlier real path,
and in a weak attack its energy is inside the noise of E. In standard
deviations of the noise in E at one lag (sqrt(N) * pe_noise), the
incoherent signal energy at the first path of the counted attacks on seed
set 11 is below 0.95 in 10% and below 3.4 in 25% of them, while legitimate
frames reach 40 at the 99th percentile. A legitimate frame carries
incoherent energy of its own, because the late multipath of one pulse
lands on the next pulse with an unrelated polarity, which is worst at
spacing 4. Note that longer frames do not help. An attack counts once its
coherent copy clears the first-path threshold, and the significance of its
head at that point falls with the square root of N.

False alarms and misses by the number of checked pulses N (seed set 12):

.. list-table::
   :header-rows: 1

   * - N
     - False alarms
     - Cicada missed
     - Early-detect/late-commit missed
   * - 64 to 255
     - 9 of 579 (1.55%)
     - 113 of 781
     - 349 of 564
   * - 256 to 1,024
     - 8 of 1,323 (0.60%)
     - 207 of 1,219
     - 1,172 of 1,436

The false-alarm target is therefore met for frames of 256 pulses or more
and missed below 256 pulses, and the detection targets are missed at
every N that was measured.

Detection rises with the attacker's own per-pulse SNR (its power relative
to the true path plus the SNR of the path). On seed set 12, Cicada
detection is 98.1% (1,410 of 1,437) for attackers at +10 dB per pulse or
more and 99.3% (805 of 811) at +15 dB or more, so the Cicada target holds
only for attackers at +15 dB per pulse or more. Early-detect/late-commit
detection is 37.3% at 0 dB or more, 60.2% at +10 dB or more and 75.4% (43
of 57) at +20 dB or more, so its target holds nowhere in the population.
Even a strong ghost is checked far out on the skirt of its pulse, because
the leading edge is the first lag above a threshold set from the noise
floor, and there the per-pulse energy of the attack is small. By spacing,
Cicada detection is 82.6%, 85.9% and 83.3% and early-detect/late-commit
detection 38.6%, 21.5% and 15.4% at spacing 4, 8 and 16 chips.

A second attempt set the thresholds for each frame from its spacing and
from whether N is below 256, with one setting per group chosen on seed
set 11 (``python3 -m dv.model.tune_checks build/rates/tune11.pkl --budget
0.003 --restarts 3 --groups``, policy ``--grouped`` in the rate script).
On seed set 12 it detects 91.3% of Cicada and 33.4% of
early-detect/late-commit frames but gives 1.47% false alarms (28 of
1,902), because a group of about 150 tuning frames cannot hold false
alarms to 1% on fresh frames. These figures were re-evaluated from the
saved seed set 12 run
with ``python3 -m dv.model.rates --load <run> --reevaluate --grouped``,
where ``<run>`` was saved by ``model_rates`` with ``--save``. The test
itself keeps the single policy.

``make rates-full`` draws frames of up to 16,384 pulses. It was run once
with ``FULL_FRAMES=200 FULL_JOBS=3`` (200 legitimate frames and 200 counted
frames of each kind, seed set 12), because 2,000 counted frames at full
length would take several hours on a shared machine. It gave 1 false alarm
in 197 frames with a path (0.51%), 89.0% Cicada detection (178 of 200,
5,954 drawn) and 18.5% early-detect/late-commit detection (37 of 200, 281
drawn). At N of 4,096 or more only 1 of 39 counted early-detect/late-commit
frames was detected, as the argument above predicts.

Accuracy of the noise estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the measured policy E_NOISE is 0, so the noise estimate sets only
OVR_THR. The rate script recomputes every field from an estimate that is
off by a given amount and measures seed set 12 again:

.. list-table::
   :header-rows: 1

   * - Estimate error
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - -1.0 dB
     - 27 of 1,902 (1.42%)
     - 1,782 of 2,000
     - 583 of 2,000
   * - -0.5 dB
     - 22 of 1,902 (1.16%)
     - 1,728 of 2,000
     - 530 of 2,000
   * - 0
     - 17 of 1,902 (0.89%)
     - 1,680 of 2,000
     - 479 of 2,000
   * - +0.5 dB
     - 13 of 1,902 (0.68%)
     - 1,619 of 2,000
     - 438 of 2,000

An estimate that is 0.5 dB low already takes false alarms past 1%, so
your estimate must not be low by more than a few tenths of a dB. Each
0.5 dB that it is high costs about 3 points of Cicada detection. If you
turn the noise correction on, the accuracy needed is much tighter, because
E_NOISE is then subtracted from an energy in which the signal of a
-15 dB path is only 3% of the noise.
