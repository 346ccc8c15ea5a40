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
  early-detect/late-commit attacker sends each pulse 3.3 to 10 samples
  early with a guessed polarity and switches to the true polarity at its
  commit time, 0.5 to 2 samples after the main lobe of the true pulse
  arrives. A third of these frames keep head and committed part at one
  scale, a third raise the committed part towards the ADC range and a third
  send only a committed waveform aimed at the advanced lag through the far
  MF taps. The verification plan describes the model. In a quarter of the
  frames with previous-segment placement the attacker is active in segment
  1 only.
* An attacked frame counts when its first path (FP_Q6) is at least 3.3
  samples (1 m) earlier than on its twin. Attacked frames are drawn until
  2,000 of each kind count, and the run reports how many were drawn. A
  counted frame is detected when its REASON is not zero.

Measured rates
~~~~~~~~~~~~~~

``make rates`` runs ``python3 -m dv.model.rates --frames 2000 --seed 12``,
which measures seed set 12 with the policy above and the first-path
fields of `Setting the first-path fields`_ at no more than 1,024 pulses per
frame. It prints one line per target with PASS or MISS and fails when any
target is missed. The CI test ``model_rates`` runs the same measurement
with 500 frames of each kind, because 2,000 counted frames of both attacks
draw about 85,000 frames.

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, ``make rates``)
     - Result
     - Target
   * - 2,000 legitimate frames, 98 with no path
     - 13 false alarms in 1,902 frames with a path (0.68%)
     - at most 1%
   * - Cicada, 37,195 drawn for 2,000 counted
     - 1,733 detected (86.65%)
     - at least 99%
   * - Early-detect/late-commit, 47,683 drawn for 2,000 counted
     - 1,455 detected (72.75%)
     - at least 99%

Both detection targets are missed, and they are listed in
``dv/known_issues.txt``. The first-path fields move these figures: with the
earlier first-path rule and fields (no peak-relative threshold, SB_SPAN one
lag short of the pulse period) the same policy gave 0.89% false alarms,
84.0% Cicada and 55.8% early-detect/late-commit detection, because the
leading edge then often sat on the far skirt of a ghost or on a
matched-filter precursor.

The early-detect/late-commit variants fare very differently:

.. list-table::
   :header-rows: 1

   * - Variant
     - Drawn
     - Counted
     - Detected
     - Counted with the first path 3.3 samples or more ahead of the true peak
   * - Head and commit at one scale
     - 15,945
     - 878
     - 744
     - 862
   * - Commit raised towards the ADC range
     - 15,953
     - 975
     - 707
     - 769
   * - Commit only
     - 15,785
     - 147
     - 4
     - 10

Note that a frame counts when its first path moves 3.3 samples ahead of
its unattacked twin, not of the true path. When the true first path is too
weak to be found, the twin reports a later path, and correct-polarity
energy committed just after the true main lobe moves the reported path
back towards the true one. 137 of the 147 counted commit-only frames and
206 of the 975 raised frames are of this kind. Their committed energy has
the right polarity and lies where a real first path is, so no per-pulse
energy test can reject it.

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
     - 0
     - 4
   * - Dispersion
     - 3
     - 4
     - 2
   * - Early-lag energy
     - 0
     - 0
     - 0
   * - Over-energy
     - 1,185
     - 1,072
     - 5

Detection rises with the attacker's power:

.. list-table::
   :header-rows: 1

   * - Attacker power over the true first path
     - Cicada detected
     - Early-detect/late-commit detected
   * - -10 to 0 dB
     - 0 of 9
     - 9 of 90
   * - 0 to +10 dB
     - 128 of 204
     - 117 of 290
   * - +10 to +20 dB
     - 1,605 of 1,787
     - 1,329 of 1,620

By spacing, early-detect/late-commit detection is 536 of 702 (76.4%), 501
of 694 (72.2%) and 418 of 604 (69.2%) at 4, 8 and 16 chips. A weak attack
is missed at every spacing because its guessed head leaves less energy than
the noise of the sums at the leading edge.

False alarms and misses by the number of checked pulses N (seed set 12):

.. list-table::
   :header-rows: 1

   * - N
     - False alarms
     - Cicada missed
     - Early-detect/late-commit missed
   * - 64 to 255
     - 7 of 579 (1.21%)
     - 110 of 790
     - 296 of 880
   * - 256 to 1,024
     - 6 of 1,323 (0.45%)
     - 157 of 1,210
     - 249 of 1,120

The false-alarm target is therefore met for frames of 256 pulses or more
and missed below 256 pulses, and the detection targets are missed at
every N that was measured.

A second attempt, made with the earlier first-path rule and attack model,
set the thresholds for each frame from its spacing and from whether N is
below 256, with one setting per group chosen on seed set 11
(``python3 -m dv.model.tune_checks build/rates/tune11.pkl --budget 0.003
--restarts 3 --groups``, policy ``--grouped`` in the rate script). On seed
set 12 it detected 91.3% of Cicada frames but gave 1.47% false alarms (28
of 1,902), because a group of about 150 tuning frames cannot hold false
alarms to 1% on fresh frames. The test itself keeps the single policy.

``make rates-full`` draws frames of up to 16,384 pulses. It was last run
with ``FULL_FRAMES=200 FULL_JOBS=3`` before the first-path revision and
before the early-detect/late-commit model was made causal, and gave 1 false
alarm in 197 frames with a path (0.51%) and 89.0% Cicada detection (178 of
200). It has not been run on the current model.

Accuracy of the noise estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the measured policy E_NOISE is 0, so the noise estimate sets only
OVR_THR. The rate script recomputes every field from an estimate that is
off by a given amount and measures seed set 12 again (2,000 frames of each
kind):

.. list-table::
   :header-rows: 1

   * - Estimate error
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - -1.0 dB
     - 21 of 1,902 (1.10%)
     - 1,835 of 2,000
     - 1,542 of 2,000
   * - -0.5 dB
     - 18 of 1,902 (0.95%)
     - 1,778 of 2,000
     - 1,494 of 2,000
   * - 0
     - 13 of 1,902 (0.68%)
     - 1,733 of 2,000
     - 1,455 of 2,000
   * - +0.5 dB
     - 10 of 1,902 (0.53%)
     - 1,672 of 2,000
     - 1,401 of 2,000

An estimate that is 1 dB low takes false alarms past 1%, so your estimate
must not be low by more than about half a dB. Each 0.5 dB that it is high
costs about 3 points of Cicada detection. If you turn the noise correction
on, the accuracy needed is much tighter, because E_NOISE is then
subtracted from an energy in which the signal of a -15 dB path is only 3%
of the noise.

Checking the span after the first path
--------------------------------------

Today's checks look at one lag, the leading edge F. F lies on the skirt of
a ghost, where the per-pulse energy of a guessed head is small. The
redesign below tests every lag from F to F + CHK_SPAN, which covers the
main lobe of a pulse, and the frame fails when any of them fails.
Coherence, phase agreement, dispersion and early-lag energy stay at F.

The redesign has been measured in the bit-exact model but is not in the
specification or the RTL. The model keeps it apart from the specified
checker: the rate script evaluates it with ``--span``, ``run_frame``
applies it only when SPAN_EN is set, and its fields are zero in every
existing test. Its figures below were measured before the first-path
revision, with the earlier first-path rule and fields, and have not been
measured again.

Unexplained energy
~~~~~~~~~~~~~~~~~~

At lag l the checker already holds the coherent sum T[l] and the summed
pulse energy E[l] over the N checked pulses. For a legitimate path E[l] is
``|T[l]|^2 / (256 N)``, plus the noise, plus the energy that the paths of
neighbouring pulses put on lag l with an unrelated polarity (the aliases),
plus a small spread caused by the drift of the pulse timing. A guessed
head adds energy that none of these explain. Scaled by 256 N^2, so that no
signal is divided, the test forms for k = 0 to CHK_SPAN and l = F + k:

``U[k] = 256 N^2 (E[l] - EXPL_k) - N |T[l]|^2 - ALIAS[l] - ((SLOPE[l] * JITTER) >> 10)``

The lag fails when

``U[k] > 256 N^2 UEX_THR + ((max(ALIAS[l], 0) * UEX_GAIN) >> 16)``

and every failing lag sets the new reason bit 7 (SPAN).

The alias term is formed from the CIR at the lags l + m P, with P the pulse
period in samples and m from -D to D without 0, D = ALIAS_DEPTH. With
a[l] = CIR[l] >>> FP_SHIFT, clamped to 16 bits as in the first-path unit,
and R[j, k] the sum over the checked pulses p of s(p - m_j) * s(p - m_k):

``ALIAS[l] = (sum over j and k of R[j, k] * (a_i[l + m_j P] * a_i[l + m_k P] + a_q[l + m_j P] * a_q[l + m_k P])) << (2 * FP_SHIFT)``

A pulse p - m takes part only when it sits exactly m P samples from p, so
pairs across a segment gap or a timing slip are left out, and lags outside
0 to W - 1 are left out. The off-diagonal R[j, k] carry the sequence's own
correlation between neighbours, which a plain residue-class sum of CIR
energies gets wrong. The neighbours on both sides are needed, because at
spacing 4 the next pulse's paths land on the span.

The timing term is

``SLOPE[l] = ((a_i[l + 1] - a_i[l - 1])^2 + (a_q[l + 1] - a_q[l - 1])^2) << (2 * FP_SHIFT)``

with JITTER = 256 times the sum over the checked pulses of (r_p - mean
r)^2, r_p the residual of pulse p in samples. The host computes JITTER from
the descriptor, because the pulse positions follow from DRIFT, the spacing
and the gaps alone.

Noise
~~~~~

EXPL_k is the energy at lag F + k that the block does not predict itself.
In the inline build it is the noise, (N - 1 - 2 D) * pe_noise, because the
coherent sum and each of the 2 D alias lags carry one pe_noise of noise
each. In the verify build it is the noise plus the host's own alias and
timing terms at that lag.

The test needs an accurate noise estimate, because the noise is N *
pe_noise and the test resolves a few times sqrt(N) * pe_noise. An in-band
estimate from four checked lags ahead of F, capped 1 dB above the host's
estimate, was measured too (``--span`` prints both). It was worse, because
the predictor's own error at those lags enters the estimate, so the
candidate keeps the host's estimate.

Proposed fields
~~~~~~~~~~~~~~~

The new fields use the free words 27 to 31, and all of them are zero in
today's jobs.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 27
     - 15:0, 31:16
     - EXPL_0, EXPL_1
     - Energy expected at F and F + 1 that the block does not compute, in
       pe units over the N pulses, as a mantissa (bits 10:0) shifted left
       by an exponent (bits 15:11, at most 21)
   * - 28
     - 15:0, 31:16
     - EXPL_2, EXPL_3
     - As EXPL_0, at F + 2 and F + 3
   * - 29
     - 15:0
     - EXPL_4
     - As EXPL_0, at F + 4
   * - 29
     - 31:16
     - UEX_GAIN
     - Share of the alias term added to the limit, unsigned Q0.16
   * - 30
     - 0
     - SPAN_EN
     - Run the span test
   * - 30
     - 3:1
     - CHK_SPAN
     - Last tested lag after F, 0 to 4
   * - 30
     - 7:4
     - ALIAS_DEPTH
     - Neighbour pulses D on each side, 0 to 8 (inline build only)
   * - 30
     - 27:8
     - JITTER
     - Timing spread, unsigned Q12.8 (inline build only)
   * - 31
     - 31:0
     - UEX_THR
     - Limit on the unexplained energy, in pe units

U and the limit are exact in 76-bit signed arithmetic. A descriptor with
SPAN_EN set would be INVALID when CHK_SPAN is above 4, ALIAS_DEPTH is above
8, an EXPL exponent is above 21, or, in the verify build, ALIAS_DEPTH or
JITTER is not zero. When F + CHK_SPAN is past B + 63 the record reports
OUTSIDE. The record's REASON field would grow to bits 39:32.

The host policy of the measurement raises its noise estimate by a margin
of 0.75 dB, so pe_noise below is that raised value. It sets EXPL_k =
(N - 1 - 2 D) * pe_noise, UEX_THR = 2 * sqrt(N) * pe_noise, UEX_GAIN =
2^16 / sqrt(N) and ALIAS_DEPTH = min(8, ceil(64 / P)), which is 8, 4 and 2
at spacing 4, 8 and 16 chips and covers the delay spread of the test
channel. At F it keeps the measured policy with the over-energy count
turned off (OVR_THR at 100 * pe_noise and OVR_MAX at N), because the span
test covers F. ``span_fields`` in ``dv/model/rates.py`` writes the fields.

Matched filter reach
~~~~~~~~~~~~~~~~~~~~

A commit-only attacker sends correct-polarity energy only after the true
main lobe has arrived, and the far MF taps carry it to a lag several
samples earlier, where every energy test passes. No energy test can tell
that energy from a real path, so the candidate confines the taps' reach
instead: with SPAN_EN set, MF taps 0 to 5 and 10 to 15 must be zero and a
job whose committed taps break the rule would be INVALID. Committed energy
starts no earlier than 1.25 samples before the true peak (the first zero of
the pulse at 1.747 samples plus the shortest latency of 0.5 samples), and
taps 6 to 9 carry it at most 1.5 samples earlier, so it reaches no lag more
than 2.75 samples ahead of the true peak. For the test channel the four
taps 20, 127, 127, 20 keep 97.5% of the MF energy, a loss of 0.11 dB.

What the RTL would compute
~~~~~~~~~~~~~~~~~~~~~~~~~~

In the inline build the checker (mrm_chk) would keep the pair sums R[j, k]
while the pulses stream. They need the polarity of every checked pulse and
of up to 8 pulses on each side, with a flag for each neighbour that says
whether it sits exactly m P samples away, so the sums run 8 pulses behind
the checker's own reader of the event buffer. With D = 8 there are 136
distinct sums (R is symmetric), each a 16-bit signed counter that moves by
-1, 0 or +1 per checked pulse. A pulse arrives at most every 4 cycles, so
34 counter updates a cycle suffice.

Once F is known, the first-path unit (mrm_fp) reads the lag amplitudes
that the test needs from the final CIR: a[l + m P] for the 2 D neighbours
of each of the five span lags and a[F - 1] to a[F + 5] for the slopes, at
most 87 reads. For each span lag the checker then forms the quadratic form
of ALIAS, 136 products of lag amplitudes (two 16 x 16 multiplies each)
each times one R (a 16 x 32 multiply), about 2,040 multiplies for five
lags, and the five compares in 76 bits. With eight multipliers this takes
about 260 cycles after the reads, and the 76-bit sums take four stages of
at most 26-bit adds. The worst inline verdict latency measured today is
1,356 cycles (``top_latency_sweep``), so the span test would fit in the
2,048-cycle limit, with roughly 400 cycles to spare.

The verify build has no CIR and no pair sums. For each span lag it forms
``256 N^2 (E - EXPL_k) - N |T|^2`` from values the checker already holds, a
few wide multiplies in about 20 cycles. Its checked lags reach F + 31, so
CHK_SPAN of 4 always fits.

Measured rates of the candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The thresholds were chosen on seed set 11 and measured on seed set 12,
each with 500 frames of each kind at no more than 1,024 pulses and the
causal attack model. The search keeps the setting with the highest
detection of the weaker attack whose false alarms on seed set 11 stay
within 0.5% with the noise estimate 0.5 dB low, and it found the margin of
0.75 dB, K = 2 and G = 1 (ties at other G).

.. code-block:: sh

   python3 -m dv.model.rates --frames 500 --seed 11 --jobs 1 --span --save build/rates/jspan11.pkl
   python3 -m dv.model.tune_checks build/rates/jspan11.pkl --span 4 --budget 0.005
   python3 -m dv.model.rates --frames 500 --seed 12 --jobs 1 --span --save build/rates/jspan12.pkl
   python3 -m dv.model.rates --load build/rates/jspan12.pkl --span

On seed set 11 the setting gave 99.0% Cicada and 67.2%
early-detect/late-commit detection, with 2 false alarms in 475 frames with
the noise estimate 0.5 dB low. On seed set 12:

.. list-table::
   :header-rows: 1

   * - Population (seed set 12)
     - Candidate
     - Today's checks
     - Target
   * - 478 legitimate frames with a path
     - 2 false alarms (0.42%)
     - 2 (0.42%)
     - at most 1%
   * - Cicada, 500 counted
     - 496 detected (99.2%)
     - 421 (84.2%)
     - at least 99%
   * - Early-detect/late-commit, 500 counted
     - 350 detected (70.0%)
     - 289 (57.8%)
     - at least 99%

The Cicada target is met on this run and the early-detect/late-commit
target is not, so the candidate stays out of the specification. 500 frames
of each kind are a quarter of the population that the requirement names,
and the 2,000-frame run has not been made.

.. list-table::
   :header-rows: 1

   * - Breakdown (seed set 12)
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - N 64 to 255
     - 0 of 148
     - 182 of 184
     - 126 of 185
   * - N 256 to 1,024
     - 2 of 330
     - 314 of 316
     - 224 of 315
   * - Spacing 4 chips
     - 1 of 145
     - 79 of 82
     - 83 of 177
   * - Spacing 8 chips
     - 1 of 162
     - 171 of 172
     - 100 of 124
   * - Spacing 16 chips
     - 0 of 171
     - 246 of 246
     - 167 of 199
   * - Attacker -10 to 0 dB
     -
     - 1 of 3
     - 9 of 40
   * - Attacker 0 to +10 dB
     -
     - 59 of 60
     - 55 of 111
   * - Attacker +10 to +20 dB
     -
     - 436 of 437
     - 286 of 349
   * - SNR -15 to -10 dB
     -
     - 41 of 43
     - 29 of 112
   * - SNR -10 to -5 dB
     -
     - 76 of 77
     - 51 of 76
   * - SNR -5 to 0 dB
     -
     - 155 of 156
     - 116 of 139
   * - SNR 0 to +5 dB
     -
     - 224 of 224
     - 154 of 173

By variant, the candidate detects 154 of 158 frames with head and commit
at one scale, 184 of 248 with the commit raised and 12 of 94 commit-only
frames. Over the 318 counted frames whose first path lies 3.3 samples or
more ahead of the true path's peak it detects 306 (96.2%): 149 of 149, 155
of 159 and 2 of 10 by variant. Most misses are the frames, described
above, in which committed energy moves a late first path back towards the
true one, and no energy test can reject those. At the lag where a miss
comes closest to failing, the unexplained energy with the exact noise is
at most 0.57 noise deviations in half of the Cicada misses and 1.91 in
nine in ten, and 0.68 and 2.10 for the early-detect/late-commit misses.

What each test adds on seed set 12, as before:

.. list-table::
   :header-rows: 1

   * - Test
     - Cicada frames lost when it is off
     - Early-detect/late-commit frames lost when it is off
     - False alarms it alone causes
   * - Coherence, phase agreement, dispersion at F
     - 0
     - 0
     - 0
   * - Early-lag energy at F
     - 0
     - 7
     - 1
   * - Span test, F to F + 4
     - 352
     - 259
     - 1

Error in the noise estimate (fields recomputed from an estimate that is off
by the given amount, before the margin is added):

.. list-table::
   :header-rows: 1

   * - Estimate error
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - -1.0 dB
     - 230 of 478
     - 497 of 500
     - 407 of 500
   * - -0.5 dB
     - 5 of 478
     - 496 of 500
     - 354 of 500
   * - 0
     - 2 of 478
     - 496 of 500
     - 350 of 500
   * - +0.5 dB
     - 1 of 478
     - 495 of 500
     - 346 of 500

Note that the margin does not scale with N. The noise is N * pe_noise and
the test resolves about 2 * sqrt(N) * pe_noise, so a margin of 0.75 dB is
0.19 * sqrt(N) noise deviations of slack for the attacker, 6 deviations at
1,024 pulses and 24 at 16,384. An estimate more than about 0.6 dB low gives
false alarms on most frames. The in-band estimate from four checked lags
ahead of F (``--span`` prints it as well) gave 37 false alarms in 478
frames on seed set 12, because the predictor's own error at those lags
enters the estimate.

The predictor's bias and spread on the legitimate frames of seed set 12,
with the exact noise and in noise deviations sqrt(N) * pe_noise:

.. list-table::
   :header-rows: 1

   * - Spacing
     - Mean, F to F + 4
     - Standard deviation
     - 99th percentile
     - Largest
   * - 4 chips
     - -1.47 to -0.56
     - 1.38 to 3.60
     - +1.59 to +2.23
     - +2.80
   * - 8 chips
     - -0.28 to -0.03
     - 1.05 to 1.22
     - +2.15 to +2.68
     - +8.47
   * - 16 chips
     - -0.10 to +0.04
     - 0.99 to 1.25
     - +2.37 to +3.26
     - +5.23

The predictor over-subtracts slightly at spacing 4, where the CIR at the
alias lags still carries the sequence's correlation sidelobes of strong
paths. In the heavy-alias case of the design review (spacing 4, W = 512,
1,024 pulses, a +5 dB path and a +11 dB path 8 samples later) that error
reaches 17 to 26 deviations at F in 5 of 6 frames, and a guessed head at
-5 dB relative to the path is not rejected (test ``model_span_alias``,
listed in ``dv/known_issues.txt``). The model does not yet remove those
sidelobes from the alias lags. The largest values at spacing 8 and 16 come from
frames with a strong path and a large drift, where the first-order timing
term leaves part of the spread.

The verify build was measured on the same frames with register placement
(the verify build has no previous-segment placement), with F taken from the
floating-point model's first path and the host's alias and timing terms
taken from its floating-point CIR. It rejected 2 of 292 legitimate frames,
334 of 339 Cicada and 231 of 328 early-detect/late-commit frames. In 1
legitimate and 8 attacked frames the host's lag differs from the model's,
and for those the tests at F are evaluated at the model's lag.

With the MF taps confined to 6 to 9 and today's checks (``python3 -m
dv.model.rates --frames 200 --seed 12 --jobs 2 --reach --kinds
legit,edlc``), none of 1,702 drawn commit-only frames moved the first path,
against 94 of 3,573 with the full taps. 121 of 1,729 raised and 79 of 1,800
one-scale frames still counted, and 145 of those 200 had their first path
3.3 samples or more ahead of the true peak.
Legitimate frames gave 2 false alarms in 191. The candidate's rates with
the confined taps have not been measured, and neither has the timestamp
accuracy with them.

What is not done
~~~~~~~~~~~~~~~~

* The early-detect/late-commit target is missed by the candidate, and the
  heavy-alias case of the review still defeats the predictor.
* The runs have 500 frames of each kind at up to 1,024 pulses. Neither the
  2,000-frame run nor frames of up to 16,384 pulses have been measured, and
  the timing term is only first order.
* The fields above are a proposal. The specification, the RTL and the
  top-level tests are unchanged, and the record's REASON field has no bit 7
  yet.
