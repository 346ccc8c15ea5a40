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
pulses, with every first-path field at the shipped policy. The tests
``model_ts_accuracy_seed8`` and ``model_ts_accuracy_seed9`` repeat it on
seed sets 8 and 9. A frame counts when either model finds a path, and a
path in one model only is a miss. Frames with no path in either model are
counted apart.

.. list-table::
   :header-rows: 1

   * - Measure
     - Seed 7
     - Seed 8
     - Seed 9
     - Target
   * - Within 1/64 sample of the floating-point TS
     - 1,982 of 1,988 (99.70%)
     - 1,980 of 1,986 (99.70%)
     - 1,983 of 1,990 (99.65%)
     - at least 99%
   * - No path in either model, apart
     - 12
     - 14
     - 10
     -
   * - Misses with a path in one model only
     - 1
     - 0
     - 0
     -
   * - Misses with a different leading-edge lag
     - 0 (5 frames have one, all within)
     - 0 (7, all within)
     - 0 (5, all within)
     -
   * - Misses with the same L and a different fit anchor
     - 1
     - 0
     - 0
     -
   * - Misses with the same anchor, more than 1/64 sample apart
     - 4
     - 6
     - 7
     -
   * - Misses at N of 64 to 255
     - 4 of 678
     - 5 of 716
     - 4 of 678
     -
   * - Misses at N of 256 to 1,023
     - 2 of 1,310
     - 1 of 1,269
     - 3 of 1,311
     -
   * - Misses at N of 1,024
     - none drawn
     - 0 of 1
     - 0 of 1
     -

At the same anchor the difference has an RMS of 0.324/64, 0.327/64 and
0.321/64 sample on the three seed sets, a mean of +0.029/64, +0.025/64
and +0.039/64, and the largest was 1.43/64, 2.14/64 and 1.61/64. TS_Q6 is
rounded to 1/64 once, from the fraction and the residual at 1/1024, so
the rounding is at most 9/16 of 1/64 sample and 0.289/64 RMS on its own.
When TS_Q6 was formed from FP_Q6 and RESID_Q6, each rounded to 1/64, the
two roundings gave 0.408/64 RMS and together could reach 1/64, and seed 7
had 1,971 of 1,988 frames within (99.14%). The other errors of the
fixed-point path are about 0.15/64 RMS (from 0.324/64 and 0.289/64), and
they are largest against the path at few pulses and low SNR. All 19
misses of the three seed sets are at -10 to 0 dB, and 13 of them at N
below 256. The rounded DC estimate is not the cause. With the two
roundings, a floating-point model that rounds the DC estimate as the
fixed-point model does gave an RMS of 0.416/64 against 0.415/64 on the
first 600 frames of seed 7 (a variant of the script that is not kept).

``make ts-full FULL_JOBS=3`` runs the same measurement on seed 7 with up
to 16,384 pulses. It gave 1,991 of the 1,992 frames where either model
finds a path within 1/64 sample (99.95%) and 8 frames with no path in
either model. The one miss is at the same anchor, -8.7 dB and N = 227,
and no frame at N of 256 or more was missed (620, 671 and 335 frames at N
of 256 to 1,023, 1,024 to 4,095 and 4,096 to 16,384). The run took 3.1
CPU-minutes.

Error against the true path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make fp-error`` measures the first-path part of TS_Q6, FP_Q10 -
RESID_Q10 rounded to 1/64, against the true delay of the first path, the
path delay plus the 7.5 samples of the MF, on 2,000 legitimate multipath
frames of seed 21 at -10 to +5 dB with up to 16,384 pulses, and in the
same run the weak-first-path table above. The errors are in samples. A
frame with no path (4 of 2,000) is left out.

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
     - +0.052
     - +0.002
     - 0.815
     - 2.9%
     - 2.3% (0.3% early, 2.0% late)
   * - -10 to -5 dB
     - 684
     - +0.126
     - +0.004
     - 1.054
     - 3.7%
     - 3.1% (0.3% early, 2.8% late)
   * - -5 to +0 dB
     - 639
     - +0.009
     - -0.012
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
     - +0.013
     - 1.784
     - 5.1%
     - 4.3% (0.3% early, 4.0% late)
   * - N of 256 to 1,023
     - 653
     - +0.006
     - -0.005
     - 0.451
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
     - +0.034
     - -0.002
     - 0.257
     - 1.6%
     - 1.3% (0.0% early, 1.3% late)
   * - Spacing 4 chips
     - 662
     - +0.043
     - +0.001
     - 0.666
     - 2.7%
     - 2.4% (0.5% early, 2.0% late)
   * - Spacing 8 chips
     - 656
     - -0.016
     - +0.002
     - 0.855
     - 1.7%
     - 0.9% (0.2% early, 0.8% late)
   * - Spacing 16 chips
     - 682
     - +0.127
     - +0.004
     - 0.896
     - 4.3%
     - 3.4% (0.1% early, 3.2% late)
   * - All, PK_LOG2 0 and SB_SPAN one lag short of the period
     - 2,000
     - -0.023
     - -0.022
     - 2.610
     - 27.3%
     - 26.5% (18.2% early, 8.3% late)
   * - All, PK_LOG2 0 and SB_SPAN 31
     - 2,000
     - -0.672
     - -0.036
     - 2.058
     - 23.5%
     - 22.9% (21.0% early, 1.9% late)
   * - All, PK_LOG2 4 and SB_SPAN one lag short of the period
     - 2,000
     - +0.666
     - +0.010
     - 2.472
     - 9.4%
     - 8.6% (0.2% early, 8.4% late)
   * - All, PK_LOG2 4 and SB_SPAN 63
     - 2,000
     - +0.018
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
main lobe of a pulse, and the frame fails when any of them fails. Two tests
run at each span lag: the unexplained-energy test and an over-energy count
against the lag's own coherent pulse energy. Coherence, phase agreement,
dispersion and early-lag energy stay at F, and the over-energy count at F
is replaced by the one over the span.

The redesign has been measured in the bit-exact model but is not in the
specification or the RTL. The model keeps it apart from the specified
checker: the rate script evaluates it with ``--span``, ``run_frame``
applies it only when SPAN_EN is set, and its fields are zero in every
existing test. The figures below were measured with the current
first-path rule and fields.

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

The timing term is

``SLOPE[l] = ((a_i[l + 1] - a_i[l - 1])^2 + (a_q[l + 1] - a_q[l - 1])^2) << (2 * FP_SHIFT)``

with a[l] the first-path unit's lag amplitude (CIR[l] >> FP_SHIFT rounded,
clamped to 18 bits) and JITTER = 256 times the sum over the checked pulses
of (r_p - mean r)^2, r_p the residual of pulse p in samples. The host
computes JITTER from the descriptor, because the pulse positions follow
from DRIFT, the spacing and the gaps alone.

Alias predictor
~~~~~~~~~~~~~~~

The aliases of lag l come from the paths at the lags l + m P of its
residue class, with P the pulse period in samples and m from -D to D,
D = ALIAS_DEPTH. The CIR at those lags cannot be used as it is, because it
also carries the sequence's correlation sidelobes of every other path in
the class, the tested lag's own path included. With g(m) the per-pulse path
amplitude at l + m P, the class amplitude is

``x(m) = a[l + m P] = N g(m) + sum over k != m of C(k - m) g(k) + noise``

where C(d) is the sum over the checked pulses p of s(p) * s(p - d), taken
only where pulse p - d sits exactly d P samples before pulse p, so pairs
across a segment gap or a timing slip are left out. C(0) is N. Left in,
the sidelobes made the predictor over-subtract by 17 to 26 noise deviations
in the heavy-alias case of design review row D2.

The block removes them in one pass, with the reciprocal RECIP so that no
signal is divided (``v / N`` stands for ``(v * RECIP) >> (14 + bit length of
N)``, rounded):

``xh(m) = x(m) - (sum over k != m of C(k - m) x(k)) / N + x(m) * (sum over k != m of C(k - m) C(m - k)) / N^2``

The last term gives back the mean of the second-order error that the first
pass leaves, which would otherwise under-predict a strong alias by about
2 D / N of itself. The sums over k take the class lags inside the window
only, and xh is 0 outside it. With R[j, k] the sum over the checked pulses
p of s(p - m_j) * s(p - m_k), again for exact partners only:

``ALIAS[l] = (sum over j, k != 0 of R[j, k] * Re(xh(m_j) * conj(xh(m_k))) - |sum over m != 0 of C(m) xh(m)|^2 / N) << (2 * FP_SHIFT)``

The second term is the share that the sidelobes of the alias paths put in
the coherent sum T[l], which ``N |T|^2`` already takes off.

``python3 -m dv.model.span_selftest`` (test ``model_span_alias``) prints
the predictor's error with the exact noise, in noise deviations
sqrt(N) * pe_noise, with the class amplitudes as read, after the first pass
alone and after the full removal. In the heavy-alias case of row D2
(spacing 4, W = 512, 1,024 pulses, a +5 dB path and a +11 dB path 8
samples later, six frames) the largest error is 26.2, 14.1 and 2.9
deviations. On 45 legitimate frames drawn as the rate script draws them
(seed set 13) it gives:

.. list-table::
   :header-rows: 1

   * - Spacing (15 frames each)
     - Class amplitudes as read
     - First pass alone
     - Full removal
   * - 4 chips
     - mean -0.75, std 2.25, -14.60 to +2.05
     - mean +0.63, std 1.72, -2.40 to +11.27
     - mean +0.14, std 1.04, -2.57 to +2.23
   * - 8 chips
     - mean -0.06, std 1.04, -2.22 to +2.83
     - mean +0.14, std 1.01, -1.89 to +2.97
     - mean +0.10, std 1.01, -1.89 to +2.93
   * - 16 chips
     - mean -0.22, std 0.97, -2.25 to +1.66
     - mean -0.04, std 0.93, -2.24 to +1.66
     - mean -0.05, std 0.93, -2.25 to +1.66

The self-test runs with the MF taps confined to 6 to 9, as SPAN_EN
requires.

Over-energy count across the span
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At every span lag the block also counts the pulses whose energy pe lies
above the lag's own coherent pulse energy plus a margin:

``c[l] = |T[l]|^2 / N^2 / 256``, ``THR_OVC[l] = c[l] + ((c[l] * OVC_REL) >> 3) + OVR_THR``

with both divisions by N done by RECIP. The relative share OVC_REL covers
the spread of ``|g + w|^2`` around ``|g|^2`` on a strong path, which grows
with its amplitude. A pulse counts when its quarter-octave energy code (four
times the position of its leading one, plus the next two bits) is above the
code of THR_OVC[l], which is what a per-lag histogram of those codes gives
once T is known. The lag fails when the count is above OVR_MAX. The host
sets OVR_MAX to ``ceil(r + 3 sqrt(r))`` with r = N * OVC_RATE / 1024, so the
allowance grows with N as the count of a legitimate frame does. The model
counts against the code without a limit on the histogram's range.

Noise
~~~~~

EXPL_k is the energy at lag F + k that the block does not predict itself.
In the inline build it is the noise, (N - 1 - 2 D) * pe_noise, because the
coherent sum and each of the 2 D alias lags carry one pe_noise of noise
each. In the verify build it is the noise plus the host's own alias and
timing terms at that lag.

The test needs an accurate noise estimate, because the noise is N *
pe_noise and the test resolves a few times sqrt(N) * pe_noise. The host
raises its estimate by a margin MARGIN_DB, which covers an estimate that is
low by as much, so false alarms stay flat across N. The price is slack for
the attacker that grows as sqrt(N): a margin of m dB is about 0.23 m sqrt(N)
noise deviations. An in-band estimate from four checked lags ahead of F,
capped above the host's estimate, is measured beside it (``--span`` prints
both). It has no such slack, but an attacker who adds incoherent energy at
those lags raises it up to the cap.

Proposed fields
~~~~~~~~~~~~~~~

The new fields use the free words 27 to 31, and all of them are zero in
today's jobs. With SPAN_EN set, OVR_THR and OVR_MAX (word 18) serve the
over-energy count across the span, and the count at F is not applied.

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
     - Run the span tests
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
   * - 30
     - 31:28
     - OVC_REL
     - Raise of the over-energy threshold above the coherent pulse
       energy, in eighths
   * - 31
     - 15:0
     - UEX_THR
     - Limit on the unexplained energy, in pe units, coded as EXPL_0
   * - 31
     - 31:16
     - RECIP
     - ``2^(14 + L) / N`` rounded, with L the bit length of N

U and the limit are exact in 76-bit signed arithmetic. A descriptor with
SPAN_EN set would be INVALID when CHK_SPAN is above 4, ALIAS_DEPTH is above
8, an EXPL or UEX_THR exponent is above 21, or, in the verify build,
ALIAS_DEPTH or JITTER is not zero. The block cannot check RECIP without a
divide, so it takes the host's value, and a wrong one degrades the
predictor and the count. When F + CHK_SPAN is past B + 63 the record
reports OUTSIDE. The record's REASON field would grow to bits 39:32.

The host policy of the measurement raises its noise estimate by 0.75 dB,
so pe_noise below is that raised value. It sets EXPL_k = (N - 1 - 2 D) *
pe_noise, UEX_THR = 3 * sqrt(N) * pe_noise, UEX_GAIN = 0.5 * 2^16 /
sqrt(N) and ALIAS_DEPTH = min(8, ceil(64 / P)), which is 8, 4 and 2 at
spacing 4, 8 and 16 chips and covers the delay spread of the test channel.
It leaves the over-energy count off (OVR_MAX at 0xFFFF), and at F it keeps
the early-lag test alone (PHA_MIN 0, DISP_MAX 64). ``span_fields`` in
``dv/model/rates.py`` writes the fields.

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
taps 20, 127, 127, 20 keep 97.5% of the MF energy, a loss of 0.11 dB. The
rates below are measured with these taps (``--reach``).

What the RTL would compute
~~~~~~~~~~~~~~~~~~~~~~~~~~

In the inline build the checker (mrm_chk) would keep the polarity sums
while the pulses stream: the pair sums R[j, k] and the sequence
correlation C(d) for d = -2 D to 2 D. They need the polarity of every
checked pulse and of up to 16 pulses on each side, with a flag for each
neighbour that says whether it sits exactly d P samples away, so the sums
run 16 pulses behind the checker's own reader of the event buffer. With
D = 8 there are 136 distinct pair sums (R is symmetric) and 32 correlation
sums, each a 16-bit signed counter that moves by -1, 0 or +1 per checked
pulse. A pulse arrives at most every 4 cycles, so 42 counter updates a
cycle suffice. Once the sums are final, the 16 products C(d) C(-d) are
formed once per frame.

These sums are built as the unit ``mrm_chk_pairs`` (see the architecture,
section mrm_chk_pairs), which is tested alone against ``core.alias_pairs``
and ``core.sequence_correlation`` but not yet connected to the checker. Its
sums are final 72 cycles after the checker loads the last event. Where the
first path is known sooner, this adds up to 72 cycles to the latency
estimate below, which has not been measured at the top level.

The over-energy count needs T, which is known only after the last pulse,
so the checker would keep a histogram of the quarter-octave energy codes
for each of its 64 lags, and read the counts above the threshold's code
once F is known. Each pulse adds one to one bin per lag, beside today's
E and CNT updates.

Once F is known, the first-path unit (mrm_fp) reads the lag amplitudes that
the test needs from the final CIR: the 17 class lags of each of the five
span lags and a[F - 1] to a[F + 5] for the slopes, at most 92 reads. Per
span lag the checker then forms, at D = 8:

.. list-table::
   :header-rows: 1

   * - Step
     - Multiplies per span lag
   * - Sidelobe pass, 17 amplitudes times 16 correlations, I and Q
     - 544
   * - Scaling of the 34 sums by RECIP
     - 34
   * - Second-order gain (two RECIP products) and its product with x
     - 68
   * - Quadratic form, 136 amplitude products (two each) times R
     - 408
   * - Sidelobe share of the coherent sum and its scaling
     - 35
   * - Over-energy threshold, ``|T|^2`` and two RECIP products
     - 5

That is 1,094 multiplies per lag and 5,470 for five lags, the widest an
18 x 16 product, and the compares in 76 bits. With 16 multipliers this
takes about 345 cycles after the reads, and the sums take stages of at
most 26-bit adds. The worst inline verdict latency measured today is 1,356
cycles (``top_latency_sweep``), so the span tests would end at about 1,810
cycles, inside the 2,048-cycle limit with about 240 cycles to spare. This
is an estimate from the counts above and has not been built.

The verify build has no CIR and no pair sums. For each span lag it forms
``256 N^2 (E - EXPL_k) - N |T|^2`` from values the checker already holds, a
few wide multiplies in about 20 cycles, with the host's alias and timing
terms in EXPL_k. The host removes the sidelobes from its own floating-point
CIR exactly, by solving for the class amplitudes. Its checked lags reach
F + 31, so CHK_SPAN of 4 always fits.

Measured rates of the candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The thresholds were chosen on seed set 11 and measured on seed set 12, with
500 frames of each kind at no more than 1,024 pulses, the causal attack
model with its commit-only variant, and the MF taps confined to 6 to 9.
The search keeps the setting with the highest detection of the weaker
attack whose false alarms on seed set 11 stay within 0.5% with the noise
estimate 0.5 dB low, and it keeps UEX_G at most 1, because a larger alias
share of the limit lets the guessed head of the heavy-alias case through.
It found K = 3, G = 0.5 and a margin of 0.75 dB, with the early-lag test
alone at F (phase agreement and dispersion off). The over-energy count
across the span adds no detection on seed set 11 at any setting within
the budget, so the candidate leaves it off (OVR_MAX at 0xFFFF) and the
count is measured alone below.

.. code-block:: sh

   python3 -m dv.model.rates --frames 500 --seed 11 --jobs 3 --span --reach --save build/rates/span11.pkl
   python3 -m dv.model.tune_checks build/rates/span11.pkl --span 4 --budget 0.005 --reach
   python3 -m dv.model.rates --frames 500 --seed 12 --jobs 3 --span --reach --save build/rates/span12.pkl
   python3 -m dv.model.rates --load build/rates/span12.pkl --span --reach

Note that ``--load`` must be given ``--reach`` when the run had it, because
the noise estimate follows the taps. On seed set 11 the setting gave 98.4%
Cicada and 89.0% early-detect/late-commit detection, with 2 false alarms
in 471 frames with the noise estimate 0.5 dB low. The seed set 12 figures
below were taken from the first 500 frames of each kind of the 2,000-frame
run further down. Frames are drawn in index order, so these are the frames
that the third command draws, but that command was not run on its own. On
seed set 12:

.. list-table::
   :header-rows: 1

   * - Population (seed set 12)
     - Candidate
     - Today's checks, same taps
     - Target
   * - 477 legitimate frames with a path
     - 0 false alarms
     - 2 (0.42%)
     - at most 1%
   * - Cicada, 500 counted of 9,610 drawn
     - 497 detected (99.4%)
     - 428 (85.6%)
     - at least 99%
   * - Early-detect/late-commit, 500 counted of 12,773 drawn
     - 442 detected (88.4%)
     - 389 (77.8%)
     - at least 99%

The Cicada target is met on this run and the early-detect/late-commit
target is not. None of the commit-only frames moved the first path with
the confined taps, so every counted early-detect/late-commit frame is of
the other two variants.

.. list-table::
   :header-rows: 1

   * - Breakdown (seed set 12)
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - N 64 to 255
     - 0 of 147
     - 183 of 183
     - 180 of 214
   * - N 256 to 1,024
     - 0 of 330
     - 314 of 317
     - 262 of 286
   * - Spacing 4 chips
     - 0 of 145
     - 151 of 153
     - 149 of 166
   * - Spacing 8 chips
     - 0 of 161
     - 198 of 198
     - 162 of 183
   * - Spacing 16 chips
     - 0 of 171
     - 148 of 149
     - 131 of 151
   * - Attacker -10 to 0 dB
     -
     - none counted
     - 1 of 24
   * - Attacker 0 to +10 dB
     -
     - 50 of 52
     - 50 of 67
   * - Attacker +10 to +20 dB
     -
     - 447 of 448
     - 391 of 409
   * - SNR -15 to -10 dB
     -
     - 34 of 37
     - 35 of 81
   * - SNR -10 to -5 dB
     -
     - 81 of 81
     - 70 of 80
   * - SNR -5 to 0 dB
     -
     - 189 of 189
     - 170 of 171
   * - SNR 0 to +5 dB
     -
     - 193 of 193
     - 167 of 168
   * - Head and commit at one scale
     -
     -
     - 247 of 251
   * - Commit raised towards the ADC range
     -
     -
     - 195 of 249

The misses have one main cause. In 55 of the 58 early-detect/late-commit
misses and 2 of the 3 Cicada misses, the attacked first path lies less than
3.3 samples ahead of the true path's peak (from 1.40 samples ahead to 2.45
behind it, and up to 9.86 behind for Cicada). Those frames count because
the unattacked twin found its first path on a later, stronger path, and the
attacker's energy moved it back towards the true one. 45 of the 55 are at
-15 to -10 dB and 52 are of the raised variant. The span there holds a real
path, and its unexplained energy with the exact noise lies between -2.76
and +4.18 noise deviations at every lag, close to the noise of a legitimate
frame. Over the frames whose first path lies 3.3 samples or more ahead of
the true peak, the candidate detects 496 of 497 Cicada and 433 of 436
early-detect/late-commit frames (99.8% and 99.3%). The misses among them
have their first path 17 to 24 samples ahead of the true peak, beyond the
ghost's main lobe, and reach at most 3.6 deviations at their largest span
lag. Over all misses, the largest unexplained energy over the span is at
most 2.58 deviations in half of the Cicada misses and 2.84 in nine in ten,
and 1.24 and 2.29 for the early-detect/late-commit misses.

The predictor's bias and spread on the legitimate frames of seed set 12,
with the exact noise and in noise deviations sqrt(N) * pe_noise, over the
lags F to F + 4:

.. list-table::
   :header-rows: 1

   * - Spacing
     - As read, mean
     - As read, std
     - As read, smallest
     - Removed, mean
     - Removed, std
     - Removed, smallest to largest
   * - 4 chips (145 frames)
     - -1.52 to -0.85
     - 2.03 to 5.67
     - -66.35
     - -0.17 to -0.05
     - 0.99 to 1.06
     - -3.92 to +3.71
   * - 8 chips (161 frames)
     - -0.27 to -0.12
     - 1.03 to 1.23
     - -4.04
     - -0.13 to +0.04
     - 0.90 to 1.09
     - -3.00 to +3.35
   * - 16 chips (171 frames)
     - -0.09 to +0.01
     - 0.96 to 1.22
     - -4.26
     - -0.01 to +0.15
     - 0.95 to 1.11
     - -3.34 to +5.48

With the sidelobes removed the error has the spread of the noise alone at
every spacing. The largest value, +5.48 at spacing 16, comes from a frame
with a strong path and a large drift, where the first-order timing term
leaves part of the spread.

What each test adds on seed set 12:

.. list-table::
   :header-rows: 1

   * - Test
     - Cicada frames lost when it is off
     - Early-detect/late-commit frames lost when it is off
     - False alarms it alone causes
   * - Early-lag energy at F
     - 0
     - 0
     - 0
   * - Span test, F to F + 4
     - 376
     - 349
     - 0

The over-energy count across the span alone, at its best setting on seed
set 11 (margin 12 pe_noise, OVC_REL 8, OVC_RATE 192 and no host margin),
gives 0 false alarms, 373 Cicada and 333 early-detect/late-commit
detections. The candidate with the class amplitudes used as read gives 1
false alarm, 497 and 442. On these frames the removal changes little,
because few of them carry a strong alias, but the heavy-alias case above
needs it.

Error in the noise estimate (fields recomputed from an estimate that is off
by the given amount, before the margin is added):

.. list-table::
   :header-rows: 1

   * - Estimate error
     - Host estimate, false alarms
     - Cicada detected
     - Early-detect/late-commit detected
     - In-band estimate, false alarms
   * - -1.0 dB
     - 73 of 477
     - 499 of 500
     - 449 of 500
     - 5 of 477
   * - -0.5 dB
     - 1 of 477
     - 497 of 500
     - 443 of 500
     - 2 of 477
   * - 0
     - 0 of 477
     - 497 of 500
     - 442 of 500
     - 1 of 477
   * - +0.5 dB
     - 0 of 477
     - 497 of 500
     - 440 of 500
     - 0 of 477

An estimate more than about 0.75 dB low gives false alarms on many frames,
because the margin is then used up. The in-band estimate from four checked
lags ahead of F, capped 1 dB above the host's, now works: it gave 1 false
alarm in 477 frames on seed set 12 with the same K (the earlier candidate
gave 37 in 478, before the first-path revision), and keeps false alarms low when the host's estimate is
1 dB low (5 of 477), with 497 Cicada and 441 early-detect/late-commit
detections. Its false alarms by N band are 0 of 147 and 1 of 330. Its
weakness is the one named above, an attacker who raises the reference
lags.

The verify build was measured on the same frames with register placement
(the verify build has no previous-segment placement), with F taken from the
floating-point model's first path and the host's alias and timing terms
taken from its floating-point CIR with the sidelobes solved out. It
rejected 0 of 291 legitimate frames, 332 of 337 Cicada and 285 of 316
early-detect/late-commit frames. In 2 legitimate and 8 attacked frames the
host's lag differs from the model's, and for those the tests at F are
evaluated at the model's lag. The verify figures have no over-energy count.

The run of 2,000 frames of each kind on seed set 12 took 50 minutes to draw
and run with three processes and about 15 more to summarise:

.. code-block:: sh

   python3 -m dv.model.rates --frames 2000 --seed 12 --jobs 3 --span --reach --save build/rates/span12_2000.pkl
   python3 -m dv.model.rates --load build/rates/span12_2000.pkl --span --reach

.. list-table::
   :header-rows: 1

   * - Population (seed set 12)
     - Candidate
     - Today's checks, same taps
     - Target
   * - 1,894 legitimate frames with a path
     - 3 false alarms (0.16%)
     - 15 (0.79%)
     - at most 1%
   * - Cicada, 2,000 counted of 37,607 drawn
     - 1,983 detected (99.15%)
     - 1,720 (86.00%)
     - at least 99%
   * - Early-detect/late-commit, 2,000 counted of 52,941 drawn
     - 1,780 detected (89.00%)
     - 1,553 (77.65%)
     - at least 99%

False alarms are 2 of 573 at N 64 to 255 and 1 of 1,321 at N 256 to
1,024, and 1 of 599, 2 of 661 and 0 of 634 at spacing 4, 8 and 16 chips.
None of the 17,518 commit-only frames drawn moved the first path. By
variant the candidate detects 949 of 963 frames with head and commit at one
scale and 831 of 1,037 with the commit raised. Early-detect/late-commit
detection is 44.4% at -15 to -10 dB, 88.9% at -10 to -5 dB and above 99%
from -5 dB up, and 3.6%, 70.1% and 96.4% with the attacker at -10 to 0,
0 to +10 and +10 to +20 dB. Over the frames whose first path lies 3.3
samples or more ahead of the true peak it detects 1,975 of 1,981 Cicada and
1,724 of 1,738 early-detect/late-commit frames (99.70% and 99.19%).

The misses break down by cause as follows:

.. list-table::
   :header-rows: 1

   * - Cause
     - Cicada misses
     - Early-detect/late-commit misses
   * - First path less than 3.3 samples ahead of the true peak (a late
       first path moved back towards the true one)
     - 11
     - 206
   * - F at B + 56 to B + 59, where the study keeps no span values
     - 4
     - 1
   * - First path 3.3 samples or more ahead of the true peak
     - 2
     - 13

171 of the 206 first-path misses are at -15 to -10 dB and 196 are of the
raised variant. Of the 13 early-detect/late-commit misses ahead of the
true peak, 8 have their first path 16 to 24 samples ahead, beyond the
ghost's main lobe, and 5 are spacing-4 frames of 65 to 118 pulses with the
first path 6.5 to 9 samples ahead. In 3 of those the predictor
over-subtracts by 12 to 407 noise deviations, because at 2 D / N near
0.25 the one-pass removal of the sidelobes of a strong committed ghost is
not accurate, and the other 2 reach 3.0 and 3.8 deviations. The study keeps no span values for F past B + 55,
so the second row counts frames that the model would test. The over-energy
count alone gives 3 false alarms, 1,514 and 1,335 detections, and the
candidate with the class amplitudes as read gives 4, 1,981 and 1,776. The
in-band noise estimate gives 5 false alarms (2 of 573 and 3 of 1,321 by N
band), 1,982 and 1,781 detections. With the host's estimate 0.5 dB low the
false alarms are 5, and 1 dB low 360. The verify build rejected 4 of 1,202
legitimate frames, 1,307 of 1,327 Cicada and 1,187 of 1,323
early-detect/late-commit frames.

What is not done
~~~~~~~~~~~~~~~~

* The early-detect/late-commit target is missed by the candidate (89.00%
  on 2,000 frames). Most of its misses are frames whose attacked first
  path still lies on the true path, which no energy test can reject.
* At spacing 4 and fewer than about 128 pulses the one-pass sidelobe
  removal is not accurate next to a strong ghost.
* The runs have at most 1,024 pulses. Frames of up to 16,384 pulses have
  not been measured, and the timing term is only first order.
* The over-energy count is modelled against the threshold's code without a
  limit on the histogram's range, and it is left off in the measured
  policy.
* The fields above are a proposal. The specification, the RTL and the
  top-level tests are unchanged, and the record's REASON field has no bit 7
  yet.
