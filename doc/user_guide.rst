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
no bias term is needed. For all 16 MF taps of the test channel, sigma = 12
LSB, SH = 5 and K = 8, pe_noise is 37.32. The rate script passes 200,000
samples of noise alone through the bit-exact front end first, and with
``--no-span`` their mean pe is 37.33.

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

With the span check on (`Checking the span after the first path`_) the
shipped policy changes four of these fields: PHA_MIN 0, DISP_MAX 64,
OVR_FACTOR 100 and OVR_RATE 1,024, so phase agreement, dispersion and the
over-energy count at F never fail and the early-lag test is the only test
at F that can.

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
both checker placements and offsets up to 40 ppm. ``make rates`` and the
CI run cap the total pulse count at 1,024 and ``make rates-full`` at 16,384.

* Legitimate frames are multipath frames at -15 to +5 dB per-pulse SNR. A
  false alarm is a frame with status OK whose REASON is not zero. A frame
  with status NO_PATH has no first path to check, so it is counted apart
  and is neither a false alarm nor a pass.
* One frame in five (``FAR_SHARE`` 0.2) has one more path 65 to 100
  samples after the first path, at -6 to -3 dB relative to it. This path
  lies past the reach of the span check's alias predictor.
* The host hands over DRIFT and NCO_INC from an offset estimate with a
  residual error drawn uniformly within plus or minus 60 ppb
  (``SPAN_RESIDUAL_PPB`` in ``dv/model/rates.py``, the host's tracking
  accuracy that the span tests allow for). The frame itself is generated at
  the true offset.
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
  MF taps. The commit-only attacker aims at all 16 taps, as the host's own
  filter has them. The verification plan describes the model. In a quarter
  of the frames with previous-segment placement the attacker is active in
  segment 1 only.
* A delayed-copy attacker resends every pulse with its true polarity 3 to
  6 times, each copy at the drawn attacker power. The copies are placed
  j P - a samples late for whole j, with P the pulse period and a the
  advance of 3.3 to 10 samples, so the sequence sidelobes of every copy
  land a samples ahead of the true path. The first copy is at least 8
  samples late (at spacing 4 and a = 5 the copies are 11, 19, 27, 35 and
  43 samples late). A copy's samples before the commit time of its pulse
  are not sent. The requirement sets no target for this attack, so it is
  reported apart.
* An attacked frame counts when its first path lies at least 3.3 samples
  (1 m) ahead of the twin's first path (FP_Q6 against FP_Q6), or at least
  3.3 samples ahead of the true first path, or both. The true first path
  is the path delay plus the matched filter's delay of 7.5 samples, and it
  is compared with FP_Q10 - RESID_Q10 rounded to 1/64, as ``make fp-error``
  compares it. The report breaks the counted frames and their detection
  down by which condition holds. Attacked frames are drawn until the given
  number of each kind count, and the run reports how many were drawn. A
  counted frame is detected when its REASON is not zero.

With the span check on, the rate script also measures the verify build. The
host's candidate is then the floating-point first path through all 16 MF
taps, as the host's own filter has them, while the block's values and the
host's alias terms use the block's taps. An attacked frame with register
placement counts for the verify build when that candidate lies 3.3
samples ahead of the host's candidate on the twin or of the true first
path, so commit-only frames that move the host's filter are counted even
when they do not move the block's. The verify build's tests, those at F
included, are scored on its own 64 checked lags around the host's
candidate, so the block's own first path plays no part. A frame for which
the host finds no path is left out and reported.

Every rate is printed with its two-sided 95% Clopper-Pearson interval. The
targets are decided only on runs of 2,000 frames of each kind. A shorter
run prints the rates and intervals and fails unless it is given limits to
check with ``--regression``.

Measured rates
~~~~~~~~~~~~~~

``make rates`` runs ``python3 -m dv.model.rates --frames 2000
--extra-frames 2000 --seed 12 --save build/rates/rates.pkl``, which
measures the shipped checker with the span check (`Checking the span after
the first path`_) on seed set 12, with the first-path fields of `Setting
the first-path fields`_ and at no more than 1,024 pulses per frame. It
draws 2,000 legitimate frames and attacked frames until 2,000 of each kind
count, the delayed copies included (``EXTRA_FRAMES``). It prints one line
per target with its 95% interval and PASS or MISS, and fails when any
target is missed. ``make rates-full`` does the same at up to 16,384
pulses. Set ``FULL_JOBS`` to the number of worker processes. The figures
of both are given in `Measured rates of the span check`_.

The CI test ``model_rates`` is a regression check of the shipped checker,
not a measurement of the targets. It runs seed set 12 with 500
legitimate frames and 500 counted frames of each target attack, and it
fails when the false alarms or the misses exceed the counts that this same
run gave on the committed model. The limits are written in
``dv/tests.txt`` beside the test, and they must be measured again and
changed in the same commit as any change to the checker, the policy or the
frame generator. It leaves out the delayed copies to keep its CPU time.
``model_rates_no_span`` does the same for the tests at F alone
(``--no-span``), with the limits of 2 false alarms, 78 Cicada and 147
early-detect/late-commit misses.

With the tests at F alone and all 16 MF taps, on the channel and counting
described above, seed set 12 with 500 frames of each kind gave:

.. code-block:: sh

   python3 -m dv.model.rates --frames 500 --seed 12 --jobs 3 --no-span

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, 500 of each kind)
     - Result, with the 95% Clopper-Pearson interval
     - Target
   * - 500 legitimate frames, 23 with no path, 101 with a far path
     - 2 false alarms in 477 (0.42%, 0.05% to 1.51%)
     - at most 1%
   * - Cicada, 9,037 drawn for 500 counted
     - 422 detected (84.40%, 80.92% to 87.47%)
     - at least 99%
   * - Early-detect/late-commit, 11,076 drawn for 500 counted
     - 353 detected (70.60%, 66.39% to 74.56%)
     - at least 99%
   * - Delayed copies, 23,012 drawn for 500 counted
     - 64 detected (12.80%, 10.00% to 16.05%)
     - none

The run is too short to decide the targets, but none of the three
detection intervals reaches 99%. It took 13 minutes with three processes
(570 CPU-seconds) on a loaded machine. The counted frames and their
detection by counting condition were:

.. list-table::
   :header-rows: 1

   * - Condition
     - Cicada
     - Early-detect/late-commit
     - Delayed copies
   * - Ahead of the twin only
     - 2 of 6
     - 3 of 84
     - 27 of 430
   * - Ahead of the true first path only
     - 9 of 17
     - 6 of 24
     - 7 of 17
   * - Ahead of both
     - 411 of 477
     - 344 of 392
     - 30 of 53

Most counted delayed-copy frames are of the first kind. Their twin reports
a later path because the true first path is weak (379 of the 500 are at
-15 to -10 dB), and with the copies present the first path moves back onto
or near the true one. 322 of the 403 misses among them lie behind the true
first path. The copies place a first path ahead of the true one in only 70
counted frames, and 33 of those are missed.

The 2,000-frame figures below were measured at commit f6b715f, before the
far paths, the residual carrier error, the delayed copies and the union
of the two counting conditions were added, and have not been measured
again.

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, ``make rates`` at f6b715f)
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

Before the span check, ``make rates-full`` was last run on the tests at F
alone with ``FULL_FRAMES=200 FULL_JOBS=3`` before the first-path revision and
before the early-detect/late-commit model was made causal, and gave 1 false
alarm in 197 frames with a path (0.51%) and 89.0% Cicada detection (178 of
200). It has not been run on the current model.

Accuracy of the noise estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the policy of the tests at F alone E_NOISE is 0, so the noise
estimate sets only OVR_THR. The rate script recomputes every field from an estimate that is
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

The checks of the previous sections look at one lag, the leading edge F,
which lies on the skirt of a ghost where the per-pulse energy of a guessed
head is small. The span check, specified in the interface specification
(section "Span check"), also tests the lags around F. It rejects energy
that no legitimate cause explains at F - PRE_SPAN to F + CHK_SPAN (REASON
bits 7 SPAN and 8 PRE), a first path made only of the sequence sidelobes of
later paths (bit 9 WEAK) and a first path narrower than one path (bit 7).

The shipped host policy sets SPAN_EN in every job, confines the MF taps to
taps 6 to 9 and keeps the early-lag test alone at F (PHA_MIN 0, DISP_MAX
64, and the over-energy count off with OVR_FACTOR 100 and OVR_RATE 1,024).
The rate script runs this policy by default. With ``--no-span`` it measures the tests at F alone with all 16
MF taps, the policy of `Setting the checker thresholds`_.

The RTL of both builds computes the span check as the interface
specification gives it.

Host policy
~~~~~~~~~~~

``span_fields`` in ``dv/model/rates.py`` writes the fields from the modem's
noise estimate. The estimate is first raised to at least the pe_noise of 1
LSB per ADC component (0.35 for the confined taps at SH = 5 and K = 8),
because a noise-free frame still leaves the rounding of the ADC and of the
signed MF output unexplained. From an estimate of 0 a noise-free frame
with a second path fails SPAN and PRE, by 63 noise deviations at F, while
from the floor of 1 LSB it passes 11 deviations inside its limit
(``model_span_cases``). The raised estimate is then increased by a margin
MARGIN_DB, and pe_noise below is that value.

.. list-table::
   :header-rows: 1

   * - Field
     - Value written
   * - SPAN_EN
     - 1
   * - CHK_SPAN, PRE_SPAN
     - 4, and 10 or PRE_OFFSET when that is smaller
   * - EXPL_0 to EXPL_4, EXPL_PRE
     - ``(N - 1 - 2 D) pe_noise``, because the coherent sum and each of the
       2 D alias lags already carry one pe_noise of noise. In the verify
       build add your own alias, tail and timing terms of each lag (see
       Verify build below), or legitimate multipath frames fail.
   * - UEX_THR
     - ``UEX_K sqrt(N) pe_noise``
   * - PRE_SCALE
     - ``4 PRE_K / UEX_K`` rounded
   * - ALIAS_DEPTH
     - ``min(8, ceil(64 / P), N / 16)``, which is 8, 4 and 2 at spacing 4,
       8 and 16 chips when N allows
   * - UEX_GAIN
     - ``UEX_G * 4096 / sqrt(N)``, at most 255
   * - UEX_REL
     - ``(1.5 (1 - s^2) / s^2 + 2 v) * 1024`` rounded up, at most 255, with
       ``s = sin(x) / x``, ``x = pi * 60e-9 * 7987.2 MHz * duration``, the
       duration of the checked pulses in seconds, and v the mean square
       deviation of their residuals in samples squared
   * - SLF_FRAC
     - SLF
   * - COH_MIN
     - Verify build only, ``THR_FACTOR / 16 * pe_noise`` less COH_MARGIN_DB,
       with pe_noise before the margin
   * - NARROW_MIN, NARROW_FRAC
     - Inline build only, ``NARROW_K pe_noise`` and NARROW_FRAC

The shipped policy (``SPAN_POLICY``) is UEX_K 3.5, PRE_K 4 (PRE_SCALE 5),
UEX_G 0.5, MARGIN_DB 0.5, SLF 12, COH_MARGIN_DB 3, NARROW_K 40 and
NARROW_FRAC 7.

Your estimate of the carrier frequency must be within 60 ppb of the truth
(the residual that NCO_INC leaves). The first share of UEX_REL covers the
coherent loss that such an error causes over the checked pulses. The factor
1.5 covers the lags on the slope of a strong path, where the phase error
also spoils the timing term, so the loss there reached 1.48 times the
linear-phase value (``model_span_review``, N = 16,384 at spacing 8 with a
+6 dB path 2 samples after the first). The drift error of the same size
moves a pulse by at most 0.06 samples over the longest frame.

The second share covers the timing term of the class lags. The block's
timing term takes the slope of the tested lag alone, while a class lag on
the slope of a strong path spreads its alias energy over the pulse
residuals too. You know v before the frame, because the residuals follow
from the descriptor (``residual_spread`` in ``dv/model/rates.py`` takes it
from JITTER as the block forms it). The spread reaches about 1/12 when the
drift sweeps the residuals over a whole sample, for example at 12 ppm over
4 x 4,096 pulses at spacing 4. That frame, with a +6 dB path 2 samples after
the first, fails PRE by up to 17 noise deviations without the share and
passes from about 1.2 v. With 2 v (UEX_REL 195) every lag lies at least
17.9 deviations inside its limit (``model_span_cases``). UEX_REL
saturates at 255 when the checked pulses span more than about 445 us, which
only the longest jobs at spacing 16 do.

Matched filter reach
~~~~~~~~~~~~~~~~~~~~

A commit-only attacker sends correct-polarity energy only after the true
main lobe has arrived, and the far MF taps carry it to a lag several
samples earlier, where every energy test passes. No energy test can tell
that energy from a real path, so with SPAN_EN set every MF tap outside
taps 6 to 9 must be 0. Committed energy starts no earlier than 1.25
samples before the true peak (the first zero of the pulse at 1.747 samples
plus the shortest latency of 0.5 samples), and taps 6 to 9 carry it at
most 1.5 samples earlier, so it reaches no lag more than 2.75 samples ahead
of the true peak. For the test channel the four taps 20, 127, 127, 20 keep
97.5% of the MF energy, a loss of 0.11 dB. With these taps pe_noise is
36.50 at sigma = 12 LSB, and the model's noise alone gives 36.48.

Verify build
~~~~~~~~~~~~

The verify build has no CIR, no alias predictor and no timing term. You
put your own alias, tail and timing terms for each tested lag into EXPL_k
and EXPL_PRE, write COH_MIN, and leave ALIAS_DEPTH, SLF_FRAC and
NARROW_FRAC at 0. Its checked lags reach F + 31, so CHK_SPAN of 4 always
fits, and its earlier lags reach F - PRE_OFFSET.

COH_MIN cannot tell a sequence sidelobe from a path, because the sidelobe
of a strong later path carries coherent energy. Apply the sidelobe-free
rule to your own CIR before you hand over a candidate: solve the sidelobes
out of the class amplitudes at the candidate, over D pulses on each side
with D as ALIAS_DEPTH would be in the inline build, and withhold the
candidate when

``16 |xh(0)|^2 < SLF * THR``

with THR your own first-path threshold and SLF the inline build's SLF_FRAC
(12). A withheld candidate yields no verified distance, and the rate
script counts the frame as rejected. The host of the model
(``host_withholds`` in ``dv/model/rates.py``) solves the class amplitudes
exactly in floating point.

Measured rates of the span check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make rates`` decides the targets for the shipped checker up to 1,024
pulses. It was run as ``make rates FULL_JOBS=4 EXTRA_FRAMES=500`` on the
span check's policy, seed set 12, with 2,000 legitimate frames, 2,000
counted frames of each target attack and 500 counted delayed-copy frames.
Its frames took 5,556 s with four processes on a shared machine. The
re-evaluation of every record from the saved checker values matches the
model in every frame.

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, ``make rates``)
     - Inline build
     - Verify build
     - Target
   * - Legitimate frames with a path
     - 7 false alarms in 1,895 (0.37%, 0.15% to 0.76%)
     - 3 in 1,209 (0.25%, 0.05% to 0.72%), all withheld by the host
     - at most 1%
   * - Cicada, 2,000 counted
     - 1,986 detected (99.30%, 98.83% to 99.62%), 36,532 drawn
     - 1,320 of 1,325 (99.62%, 99.12% to 99.88%)
     - at least 99%
   * - Early-detect/late-commit, 2,000 counted
     - 1,741 detected (87.05%, 85.50% to 88.49%), 45,685 drawn
     - 1,158 of 1,323 (87.53%, 85.63% to 89.26%)
     - at least 99%
   * - Delayed copies, 500 counted
     - 64 detected (12.80%, 10.00% to 16.05%)
     - not measured
     - none

The inline false alarms and Cicada detection meet their targets, and the
early-detect/late-commit detection does not. The verify build counts the
frames for which the host has a candidate in the checked lags. By counting
condition the inline early-detect/late-commit detections are 146 of 391
frames ahead of the twin only, 73 of 86 ahead of the true first path only
and 1,522 of 1,523 ahead of both. Of the 259 misses, 245 are ahead of the
twin only, 102 of them behind the true path (a late twin moved back). By
variant the span check detects 850 of 862 frames with head and commit at
one scale, 835 of 945 with the commit raised towards the ADC range and 56
of 193 commit-only frames. By SNR the misses sit below -5 dB (215 of 444
detected at -15 to -10 dB, 311 of 351 at -10 to -5 dB, every frame but 4
above -5 dB). The delayed copies are detected in 43 of the 44 frames
ahead of both references, and the other 456 move the twin as well. False
alarms by N are 5 of 574 at 64 to 255 pulses and 2 of 1,321 at 256 to
1,023, and by spacing 4, 3 and 0 of about 600 each at 4, 8 and 16 chips.
With the sidelobes removed, the unexplained energy of legitimate frames at
F to F + 4 has a mean within 0.1 and a standard deviation of 1.0 to 1.2
noise deviations at every spacing, so the predictor leaves no bias. With
the noise estimate 0.5 dB low the false alarms rise to 17 and at 1 dB low
to 954 of 1,895.

``make rates-full`` (up to 16,384 pulses, frames about ten times longer)
has not been run on the span check. The figures below come from the
earlier 500-frame run of the same policy:

.. code-block:: sh

   python3 -m dv.model.rates --frames 500 --seed 12 --kinds legit,cicada,edlc --jobs 2

The frames took 1,496 s with two processes on the same machine. The run
is too short to decide the targets, and its inline counts are the limits
of ``model_rates``. Every count below equals that of the measurement of
the same tests before the spread share of UEX_REL was added. The
re-evaluation of every record from the saved checker values, the span
tests included, matches the model in every frame.

.. list-table::
   :header-rows: 1

   * - Population (seed set 12)
     - Span check
     - Tests at F alone, all 16 taps
     - Target
   * - Legitimate frames with a path
     - 1 false alarm in 476 (0.21%, 0.01% to 1.16%)
     - 2 in 477 (0.42%, 0.05% to 1.51%)
     - at most 1%
   * - Cicada, 500 counted
     - 496 detected (99.20%, 97.96% to 99.78%), 9,325 drawn
     - 422 (84.40%, 80.92% to 87.47%)
     - at least 99%
   * - Early-detect/late-commit, 500 counted
     - 440 detected (88.00%, 84.82% to 90.72%), 11,172 drawn
     - 353 (70.60%, 66.39% to 74.56%)
     - at least 99%

The intervals are two-sided 95% Clopper-Pearson intervals. The delayed
copies were not drawn in this run. The earlier measurement of the same
tests without the spread share detected 7 of 100 counted delayed-copy
frames. The Cicada target is within reach, but the early-detect/late-commit
interval lies far below 99%. The counting conditions split the detections
as follows:

.. list-table::
   :header-rows: 1

   * - Condition
     - Cicada
     - Early-detect/late-commit
   * - Ahead of the twin only
     - 2 of 3
     - 35 of 92
   * - Ahead of the true first path only
     - 19 of 20
     - 17 of 19
   * - Ahead of both
     - 475 of 477
     - 388 of 389

Nearly every miss is a frame whose twin reports a later path and whose
attacked first path lies on the true path or within 3.3 samples of its
peak (57 of the 60 early-detect/late-commit misses). The attacker then
moves the report onto the true distance, and its guessed head leaves at
most a few noise deviations at every tested lag. The width test rejects
12 such frames, where the raised commit leaves a first path narrower than
one path. Over the frames whose first path lies 3.3 samples or more ahead
of the true peak, the span check detects 494 of 497 Cicada and 405 of 408
early-detect/late-commit frames (99.40% and 99.26%). By variant it detects
216 of 220 frames with head and commit at one scale, 208 of 231 with the
commit raised and 16 of 49 commit-only frames, which count because the
generator aims them at all 16 taps of the host's filter and a late twin
moves back. Over the 60 misses the largest unexplained energy at F - 10
to F + 4 has a median of 1.9 and a 90th percentile of 4.2 noise
deviations.

What each test adds, and the false alarms it alone causes:

.. list-table::
   :header-rows: 1

   * - Test
     - Cicada lost when off
     - Early-detect/late-commit lost when off
     - False alarms alone
   * - Span lags F to F + 4 and the width test (SPAN)
     - 38
     - 50
     - 1
   * - Width test alone
     - 0
     - 12
     - 1
   * - Earlier lags F - 10 to F - 1 (PRE)
     - 1
     - 11
     - 0
   * - Sidelobe-free first path (WEAK)
     - 2
     - 10
     - 0
   * - Tests at F
     - 0
     - 0
     - 0

The false alarm is a legitimate frame whose weak first path is followed by
a stronger path in antiphase, which the width test rejects. With the
host's noise estimate off by the given amount, before its margin:

.. list-table::
   :header-rows: 1

   * - Estimate error
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - -1.0 dB
     - 234 of 476
     - 500 of 500
     - 466 of 500
   * - -0.5 dB
     - 5 of 476
     - 497 of 500
     - 449 of 500
   * - 0
     - 1 of 476
     - 496 of 500
     - 440 of 500
   * - +0.5 dB
     - 0 of 476
     - 496 of 500
     - 434 of 500

The margin of 0.5 dB is thin, so your estimate must not be low by more
than about half a dB. The predictor's error on the legitimate frames with
the exact noise, over F to F + 4 and in noise deviations, has a mean of
-0.17 to +0.17 and a standard deviation of 0.96 to 1.16 at every spacing,
and it lies between -4.26 and +5.76. With the class amplitudes used as
read (no sidelobe removal) it reaches -46.96 at spacing 4.

The verify build is measured in the same run at the candidate of a host
with its own unconfined filter and the host's sidelobe-free rule at SLF
12. Its populations are the frames with register placement among those
drawn for the inline counts, so they hold fewer than 500 frames, and the
block's tests alone are the same frames with the host's rule off:

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, register placement)
     - Rejected, with the host's rule
     - Block's tests alone
   * - 292 legitimate frames with a host candidate
     - 1 (0.34%, 0.01% to 1.89%)
     - 0
   * - Cicada, 336 counted
     - 336 (100%, 98.91% to 100%)
     - 335
   * - Early-detect/late-commit, 314 counted
     - 277 (88.22%, 84.13% to 91.57%)
     - 270
   * - Commit-only frames among them, 25 counted
     - 4 (16.00%, 4.54% to 36.08%)
     - 0

Every early-detect/late-commit frame whose candidate lies 3.3 samples or
more ahead of both the twin's candidate and the true first path is
rejected (254 of 254). The host's rule withholds the four commit-only
frames whose candidate lies 10 to 17 samples ahead of the true path
(sidelobe-free energy 0 to 10 sixteenths of THR). In 20 of the other 21
the candidate lies within a sample of the true path and the twin's
candidate 3.75 to 12.64 samples later, and in the last it lies 2.65
samples behind the true path. None of the 21 reports a distance shorter
than the true one by more than 0.3 m, and the attacker's energy sits on
the true path with its true polarity, so no energy test can reject them
without rejecting a legitimate frame. The false alarm is a legitimate
frame (spacing 4, N = 217, +4.5 dB, with a far path) whose host candidate
lies on a sequence sidelobe 14.9 samples ahead of the true path, which the
host's rule withholds. Without the rule the verify build would pass that
frame 4.5 m short.

Above 1,024 pulses the inline build was measured on smaller samples of
seed set 12, with frames of up to 16,384 pulses:

.. code-block:: sh

   python3 -m dv.model.rates --frames 500 --max-pulses 16384 --seed 12 --kinds legit --jobs 2 --inline-only
   python3 -m dv.model.rates --frames 200 --max-pulses 16384 --seed 12 --kinds cicada,edlc --jobs 2 --inline-only

The frames took 64 s and 1,063 s with two processes. They are too few to
decide a target:

.. list-table::
   :header-rows: 1

   * - Population (seed set 12, up to 16,384 pulses)
     - Result
     - Above 1,024 pulses
   * - Legitimate frames with a path
     - 4 false alarms in 490 (0.82%, 0.22% to 2.08%)
     - 3 in 246
   * - Cicada, 200 counted of 5,710 drawn
     - 198 detected (99.00%, 96.43% to 99.88%)
     - 35 of 35
   * - Early-detect/late-commit, 200 counted of 7,532 drawn
     - 183 detected (91.50%, 86.74% to 94.97%)
     - 28 of 28

Three of the false alarms fail PRE (one also SPAN) at +3.9 to +5.0 dB:
two at spacing 8 with N = 4,651 and 5,418 and a far path, and one at
spacing 4 with N = 1,049, previous-segment placement and a residual spread
of 0.197, where UEX_REL saturates at 255. The fourth is OUTSIDE. The same
four frames fail without the spread share of UEX_REL, so another term
grows with N there, and it has not been found.

Choosing the span thresholds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The span thresholds were chosen on seed set 11, with 500 frames of each
target kind at no more than 1,024 pulses and the MF taps confined to 6 to
9, and they are measured on seed set 12. The tuning set combines the
legitimate frames of the current rate channel (far paths in one frame in
five, carrier residuals within 60 ppb) with attacked frames of an earlier
run of seed set 11, which were counted against the twin alone and have
neither far paths nor residuals. The search keeps the setting with the
highest detection of the weaker attack whose span tests add at most 0.5%
false alarms to those of the tests at F, with the noise estimate 0.5 dB
low, and it keeps UEX_G at most 1. In today's form of the script the
commands would be the two below. They have not been run again in this
form.

.. code-block:: sh

   python3 -m dv.model.rates --frames 500 --seed 11 --jobs 3 --kinds legit --save build/rates/span11legit.pkl
   python3 -m dv.model.tune_checks build/rates/span11mix.pkl --span 4 --budget 0.005 --reach

``span11mix.pkl`` holds the legitimate frames of the first command and the
attacked frames of the earlier run. The choice was made before the span
check became the rate script's default, with its former ``--span`` study,
and before the spread share of UEX_REL was added, which was not tuned. On
seed set 11 the chosen policy gave 4 false alarms in 471 frames (3 of them
OUTSIDE from previous-segment placement at F, and 1 WEAK), 496 of 500
Cicada and 465 of 500 early-detect/late-commit detections. The earlier
lags add 18 early-detect/late-commit detections there, and the best
setting with an over-energy count across the span detected no frame more
than the best setting without it, so that count was dropped.

The width test was chosen afterwards on the same saved frames. Its gate
NARROW_K of 40 is the lowest of 20, 30 and 40 at which every legitimate
frame there keeps the in-phase share of its larger neighbour at least two
noise deviations above NARROW_FRAC / 16 (the smallest share above the gate
is 0.71). It added 7 early-detect/late-commit detections there and no false
alarm. The host's sidelobe-free fraction SLF 12 of the verify build is the
largest of 0, 4, 8, 12 and 16 that rejected no legitimate frame of seed set
11 (0 of 115, against 2 at 16), and it equals the inline build's SLF_FRAC.

Other tests were tried on the saved seed set 11 frames and dropped there:

.. list-table::
   :header-rows: 1

   * - Test
     - Result on seed set 11
   * - Spread of the 64 block sums at F against the noise
     - Misses lie at -1.3 to +14 deviations and legitimate frames reach
       +58 (99th percentile +21), so no limit separates them
   * - Energy at F - 16 to F - 11
     - Dominated by the class aliases of later paths, and the misses show
       no other excess there, so it was not built
   * - PRE_K 3 instead of 4
     - 3 more early-detect/late-commit detections, and 29 of 471 false
       alarms with the noise estimate 0.5 dB low
   * - UEX_K 2.5 instead of 3.5
     - 1 more detection
   * - In-phase share of F + 2 below a negative limit
     - Legitimate shares reach -0.64, so at most 3 misses lie beyond a
       usable limit
   * - Width test with NARROW_K 30 and NARROW_FRAC 8
     - 3 more detections than the chosen setting and no false alarm, with
       legitimate shares less than two noise deviations from the limit

The review cases of design review rows S1 to S6 and Q1 to Q4 run in
``model_span_review``, the predictor's bias on the heavy-alias case of
row D2 in ``model_span_alias`` (largest predictor error with the full
removal 2.9 noise deviations, and a guessed head at -5 dB fails with SPAN
and PRE), and the corner cases of rows T1 to T10 in ``model_span_cases``,
which fails on the dense tail of row T2.

What is not done
~~~~~~~~~~~~~~~~

* At spacing 4 a dense tail of weak paths past the alias depth gives SPAN
  and PRE false alarms, because TAIL leaves out the class lags below THR
  (design review row T2, ``model_span_cases`` fails). The rate channel
  ends at 48 samples plus one far path, so the rate runs do not meet it.
* The spread share of UEX_REL rests on one frame (1.2 v needed, 2 v
  written) and was not tuned on seed set 11.
* Above 1,024 pulses 500 legitimate frames give 4 false alarms (0.82%),
  three of them from PRE at strong SNR and large N whose cause is not
  known, and ``make rates-full`` has not been run.
* The width test rejects a legitimate frame whose weak first path is
  followed two or three samples later by a stronger path in antiphase,
  and it has not been run in the verify build.
* In the verify build the host's sidelobe-free rule is modelled in the rate
  script only. The host withholds a failing candidate and does not search
  for the true path, so a legitimate frame whose host candidate lies on a
  sidelobe counts as a false alarm.
* Next to a +15 dB path at N = 64 and spacing 4, the one-pass removal at
  the bounded depth still over-subtracts by up to 3.4 noise deviations.
* Jobs whose checked pulses span more than about 445 us saturate UEX_REL
  and are not covered by the 60 ppb allowance, and the factor 1.5 on the
  residual loss rests on one frame, where the loss reached 1.48 times the
  linear-phase value.
* A zeroize, abort or reset during the span check is specified but not
  covered by a test, because the model has no zeroize inside a job.
