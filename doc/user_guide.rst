Marmande-UWB user guide
=======================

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
   * - SB_SPAN
     - 2 * spacing in chips - 1, one lag short of the pulse period
     - 7, 15 or 31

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
which measures seed set 12 with the policy above at no more than 1,024
pulses per frame. It prints one line per target with PASS or MISS and
fails when any target is missed. The CI test ``model_rates`` runs the same
measurement with 500 frames of each kind, because 2,000 draw about 52,000
frames.

The legitimate and Cicada frames are drawn exactly as they were before the
early-detect/late-commit model was made causal, so their ``make rates``
figures below still hold, and the 500-frame run repeats the earlier
500-frame figures for them exactly. The causal early-detect/late-commit
population has been measured with 500 counted frames only
(``python3 -m dv.model.rates --frames 500 --seed 12 --jobs 2``, the CI
form).

.. list-table::
   :header-rows: 1

   * - Population (seed set 12)
     - Result
     - Target
   * - 2,000 legitimate frames, 98 with no path (``make rates``)
     - 17 false alarms in 1,902 frames with a path (0.89%)
     - at most 1%
   * - Cicada, 47,198 drawn for 2,000 counted (``make rates``)
     - 1,680 detected (84.0%)
     - at least 99%
   * - 500 legitimate frames, 22 with no path (``model_rates``)
     - 2 false alarms in 478 frames with a path (0.42%)
     - at most 1%
   * - Cicada, 12,112 drawn for 500 counted (``model_rates``)
     - 421 detected (84.2%)
     - at least 99%
   * - Early-detect/late-commit, 10,853 drawn for 500 counted
       (``model_rates``)
     - 289 detected (57.8%)
     - at least 99%

Both detection targets are missed, and they are listed in
``dv/known_issues.txt``. On the tuning set (seed set 11, 1,000 frames of
each kind) the same policy gave 4 false alarms in 953 frames with a path
and 83.8% Cicada detection.

The early-detect/late-commit variants fare very differently:

.. list-table::
   :header-rows: 1

   * - Variant
     - Drawn
     - Counted
     - Detected
     - Counted with the first path 3.3 samples or more ahead of the true peak
   * - Head and commit at one scale
     - 3,669
     - 158
     - 134
     - 149
   * - Commit raised towards the ADC range
     - 3,611
     - 248
     - 141
     - 159
   * - Commit only
     - 3,573
     - 94
     - 14
     - 10

Note that a frame counts when its first path moves 3.3 samples ahead of
its unattacked twin, not of the true path. When the true first path is too
weak to be found, the twin reports a later path, and correct-polarity
energy committed just after the true main lobe moves the reported path
back towards the true one. 84 of the 94 counted commit-only frames and 89
of the 248 raised frames are of this kind, with their first path less than
3.3 samples ahead of the true path's peak. Their committed energy has the
right polarity and lies where a real first path is, so no per-pulse energy
test can reject it. Over the 318 counted frames that do move the first path
3.3 samples ahead of the true peak, detection is 271 of 318 (85.2%).

The over-energy count does almost all of the work. The table shows, on the
500-frame run, what each test adds to the policy: the counted frames that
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
     - 0
   * - Dispersion
     - 2
     - 0
     - 0
   * - Early-lag energy
     - 0
     - 10
     - 1
   * - Over-energy
     - 277
     - 198
     - 1

The coherence test and the noise correction earn no place in this policy.
With E_NOISE at N * pe_noise, the best setting that the search found at no
more than 0.5% false alarms on seed set 11 detected 80.0% of Cicada frames,
against 83.8% with the correction off.

Early-detect/late-commit detection rises with the attacker's power: 5 of 40
counted frames are detected at -10 to 0 dB, 32 of 111 at 0 to +10 dB and
252 of 349 at +10 to +20 dB. By the SNR of the true path it is 9 of 112 at
-15 to -10 dB and 141 of 173 at 0 to +5 dB. By spacing it is 56 of 177
(31.6%), 91 of 124 (73.4%) and 142 of 199 (71.4%) at 4, 8 and 16 chips.
Spacing 4 is the hardest case because the late paths of earlier pulses put
incoherent energy on every lag of a legitimate frame, so the over-energy
threshold cannot be low.

False alarms and misses by the number of checked pulses N (500-frame run):

.. list-table::
   :header-rows: 1

   * - N
     - False alarms
     - Cicada missed
     - Early-detect/late-commit missed
   * - 64 to 255
     - 1 of 148
     - 30 of 184
     - 75 of 185
   * - 256 to 1,024
     - 1 of 330
     - 49 of 316
     - 136 of 315

On the 2,000-frame run, false alarms were 9 of 579 (1.55%) for N of 64 to
255 and 8 of 1,323 (0.60%) for 256 to 1,024, so the false-alarm target is
met for frames of 256 pulses or more and missed below 256 pulses.

Cicada detection rises with the attacker's own per-pulse SNR (its power
relative to the true path plus the SNR of the path). On seed set 12 it is
98.1% (1,410 of 1,437) for attackers at +10 dB per pulse or more and 99.3%
(805 of 811) at +15 dB or more, so the Cicada target holds only for
attackers at +15 dB per pulse or more. Even a strong ghost is checked far
out on the skirt of its pulse, because the leading edge is the first lag
above a threshold set from the noise floor, and there the per-pulse energy
of the attack is small.

A second attempt set the thresholds for each frame from its spacing and
from whether N is below 256, with one setting per group chosen on seed
set 11 (``python3 -m dv.model.tune_checks build/rates/tune11.pkl --budget
0.003 --restarts 3 --groups``, policy ``--grouped`` in the rate script).
On seed set 12 it detects 91.3% of Cicada frames but gives 1.47% false
alarms (28 of 1,902), because a group of about 150 tuning frames cannot
hold false alarms to 1% on fresh frames. These figures were re-evaluated
from the saved seed set 12 run with ``python3 -m dv.model.rates --load
<run> --reevaluate --grouped``. The test itself keeps the single policy.
Its early-detect/late-commit figures were measured with the earlier attack
model, whose committed copy preceded the true pulse, and are not repeated
here.

``make rates-full`` draws frames of up to 16,384 pulses. It was run once
with ``FULL_FRAMES=200 FULL_JOBS=3`` (200 legitimate frames and 200 counted
frames of each kind, seed set 12), because 2,000 counted frames at full
length would take several hours on a shared machine. It gave 1 false alarm
in 197 frames with a path (0.51%) and 89.0% Cicada detection (178 of 200,
5,954 drawn). It has not been run with the causal early-detect/late-commit
model.

Accuracy of the noise estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the measured policy E_NOISE is 0, so the noise estimate sets only
OVR_THR. The rate script recomputes every field from an estimate that is
off by a given amount and measures seed set 12 again. The legitimate and
Cicada columns are from ``make rates`` and the early-detect/late-commit
column from the 500-frame run:

.. list-table::
   :header-rows: 1

   * - Estimate error
     - False alarms
     - Cicada detected
     - Early-detect/late-commit detected
   * - -1.0 dB
     - 27 of 1,902 (1.42%)
     - 1,782 of 2,000
     - 300 of 500
   * - -0.5 dB
     - 22 of 1,902 (1.16%)
     - 1,728 of 2,000
     - 294 of 500
   * - 0
     - 17 of 1,902 (0.89%)
     - 1,680 of 2,000
     - 289 of 500
   * - +0.5 dB
     - 13 of 1,902 (0.68%)
     - 1,619 of 2,000
     - 273 of 500

An estimate that is 0.5 dB low already takes false alarms past 1%, so
your estimate must not be low by more than a few tenths of a dB. Each
0.5 dB that it is high costs about 3 points of Cicada detection. If you
turn the noise correction on, the accuracy needed is much tighter, because
E_NOISE is then subtracted from an energy in which the signal of a
-15 dB path is only 3% of the noise.
