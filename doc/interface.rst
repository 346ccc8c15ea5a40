Marmande-UWB interface specification
====================================

Marmande-UWB correlates a keyed scrambled timestamp sequence (STS) against
the received signal, finds the first path of the channel impulse response
(CIR), checks per-pulse energy consistency at that path and writes one
record per job to memory. This page specifies everything you can see at the
ports and registers of the two builds, with the arithmetic that the
bit-exact reference model reproduces.

The inline build (``mrm_inline``) takes a parallel ADC port and computes the
whole CIR, the first path, the checks and the timestamp. The verify build
(``mrm_verify``) takes samples over AXI4-Stream with the host's first-path
candidate and returns the check metrics and a verdict. Both builds have a
32-bit AXI4-Lite register port, a 64-bit AXI4 write master and a level
interrupt.

Clock and reset
---------------

There is one clock, ``clk``, at 499.2 MHz. Every cycle carries two complex
samples (998.4 MS/s), so one sample period is 1.0016 ns.

``rst_n`` is active low. It is asserted asynchronously and released through
a two-flop synchronizer, so the block leaves reset on the second rising edge
of ``clk`` after ``rst_n`` rises. The cycle that follows that edge is the
first cycle after reset (cycle 0). While the block is in reset:

* ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and
  ``s_axil_bvalid`` and ``s_axil_rvalid`` are low.
* ``m_axi_awvalid`` and ``m_axi_wvalid`` are low and ``m_axi_bready`` is low.
* ``s_axis_tready`` (verify build) is low and the ADC port is ignored.
* ``irq`` is low.

Reset clears every register to the reset value given in the register map,
empties the job queue, clears all eight key slots and their high-water
marks, clears the MF taps and fp templates (generation 0, all zero) and
restarts the sample timestamp at zero. Every port refuses transfers
through its own ready flop, which rises one cycle after reset ends: the
ready outputs are low in cycle 0 and high from cycle 1, so a transfer
offered in cycle 0 is accepted at the end of cycle 1 and sees the reset
values. ``rst_n`` also resets the far side of the register, stream and
memory interfaces (the host port, the stream source and the memory or
interconnect port), so every transfer in flight, including owed responses,
is dropped on both sides. There is no other reset.

Ports
-----

Common ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 499.2 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - AXI4-Lite write address handshake
   * - ``s_axil_awaddr``
     - in
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Must be 4'hF; any other value gives SLVERR and writes nothing
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - AXI4 write address handshake
   * - ``m_axi_awid``
     - out
     - 4
     - Always 0
   * - ``m_axi_awaddr``
     - out
     - 64
     - Burst start address, 8-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``m_axi_awsize``
     - out
     - 3
     - Always 3 (8 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - Always INCR (2'b01)
   * - ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 1, 4, 3
     - Always 0, 4'b0011 and 3'b000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``m_axi_wdata``
     - out
     - 64
     - Write data, little-endian
   * - ``m_axi_wstrb``
     - out
     - 8
     - Always 8'hFF
   * - ``m_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``m_axi_bid``
     - in
     - 4
     - Ignored
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY or EXOKAY count as success; SLVERR and DECERR are errors
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero

The master issues write channels only and has no read channels. It issues
at most four bursts whose responses are outstanding, and it never sends
write data ahead of the burst's address. Bursts never cross a 4 KB boundary.

Inline build ADC port
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``adc_valid``
     - in
     - 1
     - Both samples of this cycle are valid
   * - ``adc_frame_start``
     - in
     - 1
     - Frame-start strobe; a rising edge marks sample 0 of its cycle
   * - ``adc_i0``, ``adc_q0``
     - in
     - 8
     - Earlier sample of the cycle, two's complement
   * - ``adc_i1``, ``adc_q1``
     - in
     - 8
     - Later sample of the cycle

The ADC port is real time and has no backpressure. Sample 0 of a cycle
is one sample period earlier than sample 1.

Verify build stream port
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - AXI4-Stream handshake
   * - ``s_axis_tdata``
     - in
     - 64
     - Time tag or four samples
   * - ``s_axis_tuser``
     - in
     - 1
     - High on a time-tag beat
   * - ``s_axis_tlast``
     - in
     - 1
     - Last data beat of a capture

A capture is a time-tag beat followed by data beats, the last with TLAST.
A time-tag beat carries in ``tdata[47:0]`` the timestamp of the first sample
of the next data beat. A data beat carries four samples in time order,
sample k in ``tdata[16k+15:16k]`` with I in the low byte and Q in the high
byte. The port accepts at most one data beat every two cycles, which is
the full sample rate. Binding, discards and errors are given in
`Verify build jobs`_.

Sample timestamp and frames
---------------------------

The sample timestamp is a 48-bit count of sample periods. In the inline
build sample 0 of cycle 0 has timestamp zero, and the count advances by
two every cycle, whether or not ``adc_valid`` is high; sample 0 of cycle c after reset has
timestamp 2c and sample 1 has 2c + 1. It wraps modulo 2^48.

A rising edge of ``adc_frame_start`` (high in this cycle, low in the
previous cycle; the previous value resets to 0) is a frame-start edge, and
its frame timestamp is the timestamp of sample 0 of its cycle. A strobe held
for several cycles is one edge. Edges are handled as follows:

* When a job is armed and has not bound, the first edge whose timestamp is
  not earlier than the job's EARLIEST field (when EARLY_EN is set) binds the
  job. Earlier is wrap-safe: timestamp t is earlier than e when
  (t - e) mod 2^48 is 2^47 or more. The job's FRAME_TS is that edge's
  timestamp. CNT_FRAMES counts the binding.
* An edge from the binding until the job ends is counted in CNT_IN_JOB and
  in the record's STROBES. It changes nothing else.
* An edge while the head job waits for a free record ring slot is counted
  in CNT_MISSED and raises IRQ MISSED.
* Every other edge (no job armed, or earlier than EARLIEST) is counted in
  CNT_IGNORED.

Frame-relative sample index n is the sample's timestamp minus FRAME_TS. The
datapath works on n only, never on cycle counts.

Jobs
----

You describe each frame in a descriptor of 32 words, written to the DESC
staging registers and pushed with DESC_PUSH. The queue holds four jobs. A
job counts from its push until the DMA takes its record, which it does no
later than the cycle in which it first offers the record's write address.
The running job and a job whose record waits for the DMA both count. A push
while four jobs count gives SLVERR and pushes nothing. Each push takes the
next 16-bit sequence number (0 after reset) and records the MF and fp
table generations that were last committed, so a job always runs on the
taps and templates that were committed before its push.

The head job goes through these steps:

#. Validation. A descriptor that breaks a rule of `Descriptor`_ gives an
   INVALID record at once and touches nothing else.
#. Admission. The head job waits until the previous job has released the
   CIR and the checker's metrics (its snapshot and metrics blocks have
   been read out by the DMA), a record ring slot is free for it, and the
   table generations it needs are built.
#. Key check. The key slot must be loaded and the job's counter range must
   pass the high-water check of `Keystream`_. Otherwise the job gives a KEY
   record and no keystream is generated.
#. Arm. The keystream FIFO starts filling and the scheduler starts
   producing pulse events. The job waits for its frame-start edge.
#. Bind and run. At the edge the job's configuration takes effect in every
   unit (DC window, NCO, frame-relative index, new MF or fp tables when the
   job needs a newer generation). Samples flow until the end of the job's
   span.
#. Result. When the verdict is final the record is formed and handed to the
   DMA, which raises IRQ VERDICT. The record is written to the ring, then
   the optional CIR snapshot and metrics block.

Records leave in push order, one per job, whatever the outcome.

Abort
~~~~~

Writing 1 to CTRL.ABORT ends the armed or running job and every queued job
with ABORTED records, in order. A job whose record has already been formed
(the sequencer has offered it to the DMA) keeps that record. An abort with an empty queue and no job does
nothing. The abort flushes the keystream FIFO, squashes any AES block in
flight and empties the pulse event buffer. Counter ranges reserved by the
aborted job stay used.

Job end
~~~~~~~

At every job end, for any reason, the keystream FIFO is flushed, an AES
block in flight is squashed and the pulse event buffer is emptied, so the
next job never sees this job's polarities. The scheduler clears its
pipeline and scrubs the event buffer RAM after every job end as described
in `Zeroization`_, and it runs the same scrub from cycle 0 after a reset.

An abort or a zeroize that reaches an armed job whose binding edge (in the
verify build, the beat that holds EARLIEST) the ingress has already taken
does not undo the binding. The job ends as a bound job: its record carries
FRAME_TS, STROBES and SAT_CNT, CNT_FRAMES counts the binding, and the MF
and fp sets swap if the job needs a newer generation.

Descriptor
----------

The descriptor is 32 words (DESC0 to DESC31). Reserved bits are ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning and range
   * - 0
     - 1:0
     - SPACING
     - Pulse spacing: 0 = 4 chips, 1 = 8 chips, 2 = 16 chips; 3 is invalid.
       The spacing S in samples is 8, 16 or 32.
   * - 0
     - 3:2
     - NSEG
     - Segments minus one (1 to 4 segments)
   * - 0
     - 6:4
     - SLOT
     - Key slot
   * - 0
     - 7
     - PLACE
     - Checker placement: 0 = PLACE_LAG (register), 1 = previous segment
   * - 0
     - 8
     - SNAP_EN
     - Write the CIR snapshot (inline build)
   * - 0
     - 9
     - MET_EN
     - Write the metrics block
   * - 0
     - 10
     - DC_EN
     - Remove DC with a per-frame mean
   * - 0
     - 11
     - EARLY_EN
     - Bind only to an edge not earlier than EARLIEST
   * - 0
     - 15:12
     - DC_LOG2
     - DC window is 2^DC_LOG2 samples, 4 to 10
   * - 0
     - 19:16
     - MF_SHIFT
     - MF output shift, 0 to 12
   * - 0
     - 23:20
     - FP_SHIFT
     - CIR shift before lag energy, 0 to 10
   * - 0
     - 27:24
     - NF_LOG2
     - Noise-floor region is 2^NF_LOG2 lags, 3 to 8
   * - 1
     - 10:0
     - WINDOW
     - Lags W, a multiple of 128 from 256 to 1,024 and at most 128 times the
       spacing in chips
   * - 1
     - 31:16
     - STS_OFFSET
     - Frame-relative sample index of pulse 0
   * - 2
     - 12:0, 28:16
     - SEG_LEN0, SEG_LEN1
     - Pulses in segments 1 and 2, 64 to 4,096
   * - 3
     - 12:0, 28:16
     - SEG_LEN2, SEG_LEN3
     - Pulses in segments 3 and 4, 64 to 4,096 when used
   * - 4
     - 15:0, 31:16
     - GAP0, GAP1
     - Extra chips after segments 1 and 2
   * - 5
     - 15:0
     - GAP2
     - Extra chips after segment 3
   * - 5
     - 31:16
     - TAG
     - Software tag, copied to the record
   * - 6
     - 31:0
     - DRIFT
     - Timing drift, signed, in units of 2^-30
   * - 7
     - 31:0
     - NCO_INC
     - Carrier phase step per sample, signed, in turns times 2^32
   * - 8
     - 31:0
     - NCO_PHASE0
     - Carrier phase at n = 0, in turns times 2^32
   * - 9 to 12
     - 31:0
     - SEED
     - 128-bit counter seed; word 9 bits 31:24 is counter byte 0
   * - 13, 14
     - 31:0, 15:0
     - EARLIEST
     - Earliest frame timestamp, bits 31:0 and 47:32
   * - 14
     - 27:16
     - NARROW_MIN
     - Least coherent energy at F for the width test, in pe units (inline
       build)
   * - 14
     - 31:28
     - NARROW_FRAC
     - Least in-phase share of the larger neighbour of F, in sixteenths,
       0 for no width test (inline build)
   * - 15
     - 7:0
     - THR_FACTOR
     - Threshold factor over the noise floor, unsigned Q4.4
   * - 15
     - 17:8
     - SB_SPAN
     - Search-back span in lags, 0 to 1,023
   * - 15
     - 21:18
     - PK_LOG2
     - Peak-relative threshold e[peak] >> PK_LOG2 for 1 to 15, none for 0
   * - 16
     - 31:0
     - THR_MIN
     - Absolute minimum threshold
   * - 17
     - 10:0
     - PLACE_LAG
     - Placing first path for register placement (in the verify build, the
       host's candidate)
   * - 17
     - 21:16
     - PRE_OFFSET
     - Checked lags start PRE_OFFSET lags before the placing first path
   * - 17
     - 29:24
     - EARLY_SPAN
     - Early-lag span, at most PRE_OFFSET
   * - 18
     - 15:0
     - OVR_THR
     - Per-pulse energy threshold
   * - 18
     - 31:16
     - OVR_MAX
     - Largest passing count of over-energy pulses
   * - 19
     - 7:0
     - COH_THR
     - Coherence threshold, 1/256 units
   * - 19
     - 9:8
     - PHA_TOL
     - Phase tolerance shift
   * - 19
     - 22:16
     - PHA_MIN
     - Smallest passing count of agreeing blocks, 0 to 64
   * - 20
     - 31:0
     - E_FLOOR
     - Energy floor for the coherence test
   * - 21
     - 7:0, 15:8
     - DISP_HI, DISP_LO
     - Block energy bounds over the mean, unsigned Q4.4
   * - 21
     - 22:16
     - DISP_MAX
     - Largest passing count of outlying blocks
   * - 21
     - 31:24
     - EARLY_THR
     - Early energy bound over the first-path energy, unsigned Q4.4
   * - 22, 23
     - 31:0
     - SNAP_ADDR
     - CIR snapshot address, bits 31:0 and 63:32, 8-byte aligned
   * - 24, 25
     - 31:0
     - MET_ADDR
     - Metrics block address, 8-byte aligned
   * - 26
     - 31:0
     - E_NOISE
     - Noise energy expected at one checked lag over all N checked pulses,
       in pe units; 0 turns the noise correction off
   * - 27
     - 15:0, 31:16
     - EXPL_0, EXPL_1
     - Energy expected at F and at F + 1 that the block does not compute,
       in pe units over the N pulses
   * - 28
     - 15:0, 31:16
     - EXPL_2, EXPL_3
     - As EXPL_0, at F + 2 and F + 3
   * - 29
     - 15:0, 31:16
     - EXPL_4, EXPL_PRE
     - As EXPL_0, at F + 4 and at every lag before F
   * - 30
     - 0
     - SPAN_EN
     - Run the span check
   * - 30
     - 3:1
     - CHK_SPAN
     - Last tested lag after F, 0 to 4
   * - 30
     - 7:4
     - ALIAS_DEPTH
     - Class lags D on each side for the alias predictor, 0 to 8 (inline
       build)
   * - 30
     - 11:8
     - PRE_SPAN
     - Tested lags before F, 0 to 10
   * - 30
     - 15:12
     - PRE_SCALE
     - Limit of the lags before F, in quarters of UEX_THR
   * - 30
     - 23:16
     - UEX_REL
     - Share of the coherent and alias energy added to the limit, in
       1/1024, above the fixed 16/1024
   * - 30
     - 31:24
     - UEX_GAIN
     - Share of the alias energy added to the limit, in 1/4096
   * - 31
     - 15:0
     - UEX_THR
     - Limit on the unexplained energy at F to F + CHK_SPAN, in pe units
   * - 31
     - 27:16
     - COH_MIN
     - Least coherent energy at F, in pe units, 0 for no test
   * - 31
     - 31:28
     - SLF_FRAC
     - Least sidelobe-free energy at F in sixteenths of THR, 0 for no test
       (inline build)

Validation
~~~~~~~~~~

A descriptor gives an INVALID record when any of these holds:

* SPACING is 3.
* A used segment length is outside 64 to 4,096.
* WINDOW is not a multiple of 128, is below 256 or above 1,024, or is above
  128 times the spacing in chips.
* DRIFT is outside -42,950 to 42,950 (the specification's limit of
  40 ppm).
* DC_EN is set and DC_LOG2 is outside 4 to 10, or STS_OFFSET is below
  2^DC_LOG2 + 16. With DC_EN clear, STS_OFFSET is below 16.
* MF_SHIFT is above 12, FP_SHIFT is above 10, NF_LOG2 is outside 3 to 8.
* EARLY_SPAN is above PRE_OFFSET.
* PLACE is 0 and PLACE_LAG is below PRE_OFFSET or
  PLACE_LAG - PRE_OFFSET + 64 is above WINDOW.
* PLACE is 1 and there is one segment, or the build is the verify build.
* EARLY_EN is clear in the verify build.
* SNAP_EN or MET_EN is set and its address is not 8-byte aligned.

With SPAN_EN set the descriptor also gives an INVALID record when any of
these holds:

* CHK_SPAN is above 4, PRE_SPAN is above 10, or PRE_SPAN is above
  PRE_OFFSET.
* UEX_THR is 0, or PRE_SCALE is 0 while PRE_SPAN is not.
* The exponent of EXPL_0 to EXPL_4, EXPL_PRE or UEX_THR is above 21, or
  that of COH_MIN or NARROW_MIN is above 24.
* NARROW_FRAC is not 0 while NARROW_MIN is 0.
* In the inline build, ALIAS_DEPTH is above 8 or above N / 16 rounded down,
  with N the checked pulses.
* In the inline build, THR_FACTOR is below 16. THR is then never below FLOOR,
  so every term of TAIL is positive.
* In the verify build, ALIAS_DEPTH, SLF_FRAC or NARROW_FRAC is not 0, or
  COH_MIN is 0.
* An MF tap outside taps 6 to 9 of the generation that the job records at
  its push is not 0.

Keystream
---------

Key slots
~~~~~~~~~

There are eight write-only key slots. You write the key to KEY_STAGE0 to
KEY_STAGE3 (KEY_STAGE0 bits 31:24 is key byte 0, KEY_STAGE3 bits 7:0 is key
byte 15) and commit it with KEY_CMD.COMMIT. The commit copies the staging
words into the slot, marks the slot loaded, sets its high-water mark to
zero and clears the staging words. No register read or memory write ever
carries key or keystream bits.

A commit to the slot of the armed or running job gives SLVERR and changes
nothing. A KEY_CMD write with more than one of COMMIT, ZEROIZE and
ZEROIZE_ALL set also gives SLVERR and does nothing.

Counter range and high-water mark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job with Np pulses in all uses NB = ceil(Np / 128) counter blocks, with
counter values SEED to SEED + NB - 1. At the key check the range is
computed at 129 bits. The job is refused (KEY) when the slot is not loaded,
when SEED is below the slot's high-water mark, or when SEED + NB exceeds
2^128 (the range would wrap). Otherwise the mark becomes SEED + NB; a mark of
2^128 means the slot is exhausted (KEY_STATUS.EXHAUSTED) and refuses every
further job. The range stays used whether the job completes, fails or is
aborted, so no counter value is ever used twice under one key.

Bit order
~~~~~~~~~

Pulses are numbered p = 0 to Np - 1 across all segments. Counter block
i = p div 128 is AES-128 under the slot key of the 16-byte big-endian value
SEED + i. The keystream bit of pulse p is bit 7 - (p mod 8) of byte
(p div 8) mod 16 of that block (bit 7 is the byte's most significant bit).
Its polarity s_p is +1 when the bit is 0 and -1 when the bit is 1.

Zeroization
~~~~~~~~~~~

KEY_CMD.ZEROIZE clears one slot and KEY_CMD.ZEROIZE_ALL clears all eight.
A cleared slot holds zero, is not loaded and has its high-water mark at
zero. Every zeroize also clears the staging words. Every cleared item is
zero within 16 cycles of the KEY_CMD write handshake; KEY_STATUS.BUSY is
high until then.

When the zeroize covers the slot of the armed or running job, the job ends
with a ZEROIZED record. Within the same bound the AES state, round keys and
keystream FIFO are cleared, the pulse event buffer is emptied, and the
scheduler's keystream block, event pipeline and both event read queues hold
zero. The RAM of the event buffer is then overwritten with zero, one entry
a cycle. Every entry holds zero or an event of the next job within
272 + N cycles of the KEY_CMD write handshake, where N is the number of
events that the next job writes in that time, so within 528 cycles in every
case. KEY_STATUS.BUSY does not cover this scrub. The next job is not
delayed by it, because its events are written ahead of the scrub. The
output registers of the buffer's RAM macros and the read register of the
RAM wrapper hold no event of the ended job from the fourth cycle after the
cycle in which the job ends. After the scrub neither the RAM entries nor
the scheduler's registers hold a polarity of the ended job. A zeroize of
any other slot leaves the running job alone, and it completes normally.

Sample path arithmetic
----------------------

This section gives the arithmetic that the bit-exact reference model
reproduces. ``>>>`` is an arithmetic shift right (rounding toward minus
infinity) and ``>>`` a logical shift right.

Ingress
~~~~~~~

Input samples x[n] are 8-bit two's complement I and Q. With DC_EN set and
K = DC_LOG2, the DC estimate is taken from the first 2^K samples of the
frame, separately for I and Q:

``dc = (sum over n < 2^K of x[n] + 2^(K-1)) >>> K``

and the output is d[n] = x[n] - dc for n of 2^K or more and 0 for n below
2^K. With DC_EN clear, d[n] = x[n]. The output is 9-bit and cannot
overflow.

A sample is saturated when its I or Q is -128 or +127. Saturated samples
in the job's span are counted into the record's SAT_CNT (16 bits,
saturating) and into CNT_SAT. A job that never bound has SAT_CNT zero.

The job's span is samples n = 0 to t_last + W inclusive, where t_last is the
position of the frame's last pulse. (The correlator needs samples up to
t_last + W - 1; the span includes one more.) When ``adc_valid`` is low in
any cycle that holds a sample of the span, the job ends with SAMPLE_GAP,
and no sample at or after the hole is passed on.

Derotation
~~~~~~~~~~

The carrier phase of sample n is

``phase[n] = (NCO_PHASE0 + n * NCO_INC) mod 2^32``

The rotator uses the top ten bits a = phase[n][31:22] and a quarter-wave
table C[k] = round(255 * cos(2 pi k / 1024)) for k = 0 to 256, rounded to
the nearest integer. With q = a[9:8] and k = a[7:0]:

.. list-table::
   :header-rows: 1

   * - q
     - cos
     - sin
   * - 0
     - C[k]
     - C[256 - k]
   * - 1
     - -C[256 - k]
     - C[k]
   * - 2
     - -C[k]
     - -C[256 - k]
   * - 3
     - C[256 - k]
     - -C[k]

The output rotates by the negative phase:

``r_i = (d_i * cos + d_q * sin + 128) >>> 8``

``r_q = (d_q * cos - d_i * sin + 128) >>> 8``

Both are 10-bit and cannot overflow (the largest magnitude is 508).

Matched filter
~~~~~~~~~~~~~~

The matched filter is a 16-tap real filter, applied to I and Q alike, with
signed 8-bit taps h[0] to h[15] (MF_TAP0 to MF_TAP15):

``acc[n] = sum for k = 0..15 of h[k] * r[n - k]``, with r[n] = 0 for n < 0

The 22-bit sum is exact. With SH = MF_SHIFT, the output is

``y[n] = clamp((acc[n] + 2^(SH-1)) >>> SH, -2047, 2047)`` for SH > 0, and
``clamp(acc[n], -2047, 2047)`` for SH = 0.

The clamp is symmetric so that a negated sample always fits 12 bits. The
filter is causal, so the CIR includes its group delay (7.5 samples for a
symmetric filter). The record's timestamp does not remove it; you subtract
it in software.

The distributed-arithmetic tables keep every product bit, so the result is
the direct sum above exactly (see S. A. White, "Applications of
Distributed Arithmetic to Digital Signal Processing: A Tutorial Review",
section "Technical Overview of Distributed Arithmetic", for the
offset-binary tables and the Q(0) term). Because no partial sum is
truncated, the loss of LSBs at the accumulator shift that the tutorial
describes does not occur. Each table word needs 8 + log2(K) bits for a
group of K taps, and the adder tree grows to the 22 bits above.

Pulse positions
~~~~~~~~~~~~~~~

Pulse positions come from a Q.30 accumulator in samples. With
R = 2^30 + DRIFT and S the spacing in samples:

* A_0 = STS_OFFSET * 2^30.
* A_(p+1) = A_p + S * R, plus 2 * GAPs * R when pulse p + 1 is the first
  pulse of segment s + 2 (GAP0 before segment 2, GAP1 before segment 3,
  GAP2 before segment 4).
* The position is t_p = (A_p + 2^29) >> 30 and the residual is
  r_p = A_p - t_p * 2^30, in -2^29 to 2^29 - 1.

Because the rounding follows the drift, the spacing between two pulses is
occasionally one sample longer or shorter than S (a slip), and a slip can
fall at a segment gap.

CIR pulses and checked pulses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With register placement (PLACE = 0) every pulse forms the CIR and every
pulse is checked. With previous-segment placement (PLACE = 1) segment 1
only places the checker: the CIR of segment 1 gives the placing first path,
and then the CIR is restarted, so the final CIR, the first path, the
residual correction and the checker all use segments 2 onward. Every pulse
that forms the reported first path is therefore checked.

Correlation
~~~~~~~~~~~

For lag l from 0 to W - 1, over the CIR pulses:

``CIR[l] = sum over p of s_p * y[t_p + l]``

separately for I and Q. The 26-bit sums cannot overflow.

First path
~~~~~~~~~~

#. Lag amplitude: a[l] = clamp((CIR[l] + R) >>> FP_SHIFT, -131072, 131071)
   for I and Q, with R = 2^(FP_SHIFT - 1) when FP_SHIFT is above 0 and
   R = 0 otherwise. The amplitude is rounded to nearest with halves rounded
   toward plus infinity (-1.5 becomes -1) and kept as an 18-bit signed
   value. The lag energy
   e[l] = a_i[l]^2 + a_q[l]^2 is 36 bits unsigned.
#. Noise floor: F = (sum of e[l] for l < 2^NF_LOG2) >> NF_LOG2. The sum
   needs 44 bits and F 36 bits.
#. Peak: the smallest lag with the largest e.
#. Threshold: THR = max(THR_N, THR_MIN, THR_P), where
   THR_N = min((F * THR_FACTOR) >> 4, 2^36 - 1), THR_MIN is zero-extended,
   and THR_P = e[peak] >> PK_LOG2 when PK_LOG2 is 1 to 15 and 0 when
   PK_LOG2 is 0.
#. If e[peak] is not above THR, there is no path: status NO_PATH. THR_P is
   below e[peak] whenever e[peak] is not zero, so the peak-relative term
   never causes NO_PATH by itself.
#. Leading edge: L is the smallest lag l in max(0, peak - SB_SPAN) to peak
   with e[l] > THR.
#. Fit anchor: A is the smallest lag l in L to peak with e[l] >= e[l + 1],
   taking e[W] = 0. It is the first local maximum at or after the leading
   edge, and it is the peak when the energy rises all the way from L.
#. Fit inputs: for k = -4 to 3, u_k = e[A + k] - THR (37 bits signed), with
   e taken as 0 for a lag outside 0 to W - 1. A tap k is used when
   TPL0[k + 4] or TPL1[k + 4] is not zero. With m the largest abs(u_k) over
   the used taps (0 when no tap is used) and b the number of bits of m (0
   for m = 0), sh = max(0, b - 15) and v_k is u_k >>> sh taken as a 16-bit
   signed value (its low 16 bits). Every used v_k fits without wrapping.
#. Fit sums: NUM = sum of TPL1[k + 4] * v_k and DEN = sum of
   TPL0[k + 4] * v_k over k = -4 to 3, with the signed 8-bit templates
   FP_TPL1 and FP_TPL0. Both sums are exact and fit 27 bits signed.
#. Fraction: when DEN is zero or negative, f10 = 0. Otherwise
   q10 = min(floor((2048 * abs(NUM) + DEN) / (2 * DEN)), 1024), which is
   1024 * abs(NUM) / DEN rounded to nearest with halves rounded up, and
   f10 = q10 when NUM is zero or more, f10 = -q10 when NUM is negative.
   f10 is -1024 to 1024.
#. FP_Q10 = 1024 * A + f10, the first path in 1/1024 lag.
#. FP_Q6 = floor((FP_Q10 + 8) / 16), the first path rounded to 1/64 lag
   with halves rounded toward plus infinity. FP_Q6 is reported in the
   record, and FP_Q10 feeds the timestamp.

Previous-segment placement applies the same steps, with the same fields,
to the CIR of segment 1. L is not in the record, but the checker and the
placement use L, not A, as the first-path lag.

Rounding the amplitude moves e by at most abs(a_i) + abs(a_q) + 1/2, which
is at most sqrt(2 e) + 1/2. Near THR that is a fraction of about
sqrt(2 / THR) of THR, for example 0.3% when THR is 2^18.

When the words of each template sum to zero, THR cancels from NUM and DEN
and changes only the shift sh. The templates of the user guide fit a
parabola through e[A - 1], e[A] and e[A + 1], so f10 is its vertex,
512 (e[A + 1] - e[A - 1]) / (2 e[A] - e[A - 1] - e[A + 1]) rounded. Because
A is a local maximum, f10 stays within -512 to 512, except when A is the
first lag of the search-back range and e[A - 1] >= e[A].

The sums can be formed in RAM-based distributed arithmetic over the
signed inputs v_k, with offset-binary tables halved to 2^(K-1) words and
the Q(0) initial term (S. A. White, "Applications of Distributed
Arithmetic to Digital Signal Processing: A Tutorial Review", section
"Technical Overview of Distributed Arithmetic"). With b_kn the bits of
v_k (n = 15 is the sign) and c_kn = 2 b_kn - 1, every v_k satisfies
2 v_k = (sum over n < 15 of c_kn 2^n) - c_k15 2^15 - 1, so

``2 NUM = (sum over n < 15 of W_n 2^n) - W_15 2^15 - (sum of TPL1)``

with W_n = sum over k of TPL1[k + 4] c_kn, and likewise for DEN with TPL0.
W_n is the table word addressed by bit n of every input, stored at twice
its offset-binary value so that it is an integer, and W for the negated
address is -W_n, which halves the table. The initial term subtracts the
sum of the template words. A table word for a group of K taps needs
9 + log2(K) bits. No bit may be lost at the accumulator shift (section
"Increasing the Speed of DA Multiplication"), because the sums must be
exact, so the accumulator of one group over the 16 input bits grows to
24 + log2(K) bits before the final halving. The shipped templates sum to
zero, so only other templates exercise the initial term.

Timestamp
~~~~~~~~~

Over the N_c CIR pulses, RSUM is the sum of r_p and

``RESID_Q10 = floor((RSUM + N_c * 2^19) / (N_c * 2^20))``

which is the mean residual in 1/1024 sample, rounded to nearest with
halves rounded up (in -512 to 512). The record reports it rounded to
1/64 sample as

``RESID_Q6 = floor((RESID_Q10 + 8) / 16)`` (in -32 to 32).

The first-path timestamp in 1/64 sample is

``TS_Q6 = (FRAME_TS + STS_OFFSET) * 64 + floor((FP_Q10 - RESID_Q10 + 8) / 16)``

(64 bits, modulo 2^64). Every floor above is toward minus infinity, also
for negative values. The timestamp is rounded to 1/64 once, from the
fraction and the residual at 1/1024, because two separate roundings to
1/64 are each up to 1/2 of 1/64 sample off and together can reach the
1/64 sample that the timestamp is measured against. Note that TS_Q6 can
therefore differ by one from (FRAME_TS + STS_OFFSET) * 64 + FP_Q6 -
RESID_Q6 formed from the record fields.

Checker
~~~~~~~

The checker covers the 64 lags from base B to B + 63. With register
placement B = PLACE_LAG - PRE_OFFSET. With previous-segment placement, P is
the leading edge L found on the CIR of segment 1, or PLACE_LAG when
segment 1 has no path, and B = P - PRE_OFFSET, clamped to 0 to W - 64.

For every checked pulse p and lag l in B to B + 63 the checker forms
v = s_p * y[t_p + l] (complex, 12 bits) and accumulates:

* T[l], the sum of v (26 bits per component).
* E[l], the sum of pe = (v_i^2 + v_q^2 + 128) >> 8, the pulse energy
  rounded to nearest (pe is at most 32,736, and E at most 536,346,624).
* CNT[l], the count of pulses with pe > OVR_THR (it cannot exceed 16,384,
  so it never saturates).
* Block sums C_b[l]. With N checked pulses, q = N >> 6 and r = N mod 64,
  the checked pulses in order form 64 blocks: blocks 0 to r - 1 hold q + 1
  pulses and blocks r to 63 hold q. C_b is the sum of v over block b
  (20 bits per component).

The first-path lag is F = L (the leading edge of the final CIR) in the
inline build, or PLACE_LAG in the verify build, and i = F - B. When i is
negative, below EARLY_SPAN or above 63, REASON holds the OUTSIDE bit alone
and the other metrics read zero; N is still reported. Otherwise, at lag F:

* Noise correction. The signal energy at F is ES = E[F] - E_NOISE when
  E[F] is above E_NOISE and 0 otherwise.
* Coherence passes when ES > E_FLOOR and
  T_i^2 + T_q^2 >= COH_THR * N * ES, all exact (both sides fit 51 bits).
  With E_NOISE = 0 this is the ratio of squared coherent sum to N times
  summed pulse energy. Because the floor applies to ES, a lag whose energy
  is all noise fails the test.
* Block phase agreement. Take b_T as the bit count of
  max(abs(T_i), abs(T_q)), tsh = max(0, b_T - 15) and ts = T >>> tsh per
  component. For each block cs = C_b >>> 4 per component and
  z_r = cs_i * ts_i + cs_q * ts_q, z_i = cs_q * ts_i - cs_i * ts_q. The block
  agrees when z_r > 0 and abs(z_i) <= z_r >> PHA_TOL. AGREE counts agreeing
  blocks and the test passes when AGREE >= PHA_MIN.
* Block energy dispersion. P_b = cs_i^2 + cs_q^2 and
  M = (sum of P_b) >> 6. A block is outlying when 16 * P_b > M * DISP_HI or
  16 * P_b < M * DISP_LO. DISP_CNT counts outlying blocks and the test
  passes when DISP_CNT <= DISP_MAX.
* Early-lag energy. EARLY = sum of E[F - k] for k = 1 to EARLY_SPAN, and
  the excess over noise is EX = EARLY - EARLY_SPAN * E_NOISE when that is
  positive and 0 otherwise. The test passes when
  16 * EX <= EARLY_THR * ES. EARLY needs 35 bits and both sides of the
  compare fit 40 bits. The test uses the exact EARLY, and the record's
  EARLY field saturates, so with EARLY_SPAN above 8 you need the metrics
  block to recompute the test.
* Over-energy. The test passes when CNT[F] <= OVR_MAX.

The verdict passes when the status is OK and every test passes. Each
failing test sets its reason bit.

Span check
~~~~~~~~~~

With SPAN_EN set the checker also tests the lags around F once F is known.
It rejects energy that no legitimate cause explains at F - PRE_SPAN to
F + CHK_SPAN, a first path made only of the sequence sidelobes of later
paths, and, in the inline build, a first path narrower than one path. The
tests at F above are unchanged. With SPAN_EN clear the span fields are
ignored, and the record and the metrics block are exactly those of the
tests at F alone.

The span check runs when SPAN_EN is set, the status is OK and i passes the
OUTSIDE rule of `Checker`_. In the formulas below ``v / N`` stands for
``(v * RECIP + 2^(13 + Lb)) >>> (14 + Lb)``, with Lb the bit length of N and

``RECIP = floor((2^(14 + Lb) + floor(N / 2)) / N)``

which is 2^14 to 2^15 and fits 16 bits unsigned. The block forms RECIP from
N, so the host never writes it.

Tested lags
^^^^^^^^^^^

The tested lags are l = F + k for k from -min(PRE_SPAN, i) to CHK_SPAN.
When i + CHK_SPAN is above 63, REASON holds the OUTSIDE bit alone, the
other checker metrics read zero and no span beat is written, as for an F
outside the checked lags. A lag from F - PRE_SPAN to F - 1 that lies
before B is not tested. With register placement the rule PRE_SPAN at most
PRE_OFFSET keeps every earlier lag inside, and the verify build always
has F = B + PRE_OFFSET.

Unexplained energy
^^^^^^^^^^^^^^^^^^

At each tested lag the block forms, with E and T the checker's sums at
that lag and no signal divided:

``U[k] = 256 N^2 (E - EXPL_k) - N (T_i^2 + T_q^2) - ALIAS[l] - ((SLOPE[l] * JITTER) >> 10)``

``LIMIT[k] = 256 N^2 THR_k + ((max(ALIAS[l], 0) * UEX_GAIN) >> 12) + (((N (T_i^2 + T_q^2) + max(ALIAS[l], 0)) * (UEX_REL + 16)) >> 10)``

EXPL_k is the value of field EXPL_k for k = 0 to CHK_SPAN and of EXPL_PRE
for k below 0. THR_k is the value of UEX_THR for k = 0 to CHK_SPAN and
``(UEX_THR * PRE_SCALE) >> 2`` for k below 0. EXPL_0 to EXPL_4, EXPL_PRE
and UEX_THR are coded as an 11-bit mantissa (bits 10:0) shifted left by
a 5-bit exponent (bits 15:11). The lag fails when U[k] is above LIMIT[k],
or when ALIAS[l], the timing term, U[k] or LIMIT[k] does not fit its width
in `Span widths`_. A failing lag from F to F + CHK_SPAN sets REASON bit 7
(SPAN), and a failing lag before F sets bit 8 (PRE).

The fixed 16/1024 of the relative term is added in the block, so the limit
keeps it when UEX_REL is 0.

Alias predictor
^^^^^^^^^^^^^^^

In the inline build ALIAS[l] predicts the energy that the paths at the
lags l + m P of the residue class of l put on lag l with an unrelated
polarity, with P = 8 << SPACING the pulse period in samples and m from -D
to D, D = ALIAS_DEPTH. The verify build takes ALIAS[l] = 0.

Polarity sums. For a checked pulse p and an offset d, the partner p - d is
the pulse d places earlier in the job's pulse order (later for negative
d), checked or not, and it counts only when it sits exactly d P samples
before pulse p. Pairs across a segment gap or a timing slip are therefore
left out. With s the pulse polarities and s'(p - d) = s(p - d) for a
partner that counts and 0 otherwise, summed over the checked pulses p:

* ``C(d) = sum of s(p) s'(p - d)`` for d = -2D to 2D, so C(0) = N.
* ``R[j, k] = sum of s'(p - m_j) s'(p - m_k)`` for the offsets m_j and m_k
  of -D to D other than 0.

Class amplitudes. x(m) = a[l + m P], the lag amplitude of `First path`_,
for a class lag inside 0 to W - 1, and 0 for one outside. Each class lag
also carries the sequence sidelobes of the other paths of its class, and
the block takes them out in one pass, with the sums over k taken over
class lags inside the window, k not m:

``xh(m) = sat18(x(m) - (sum of C(k - m) x(k)) / N + ((x(m) * G(m) + 2^23) >>> 24))``

``G(m) = (((sum of C(k - m) C(m - k)) << 24) / N) / N``

sat18 clamps to -2^17 to 2^17 - 1, and xh(m) is 0 for a class lag outside
the window. The last term gives back the mean of the second-order error
that the first pass leaves.

Alias energy. With the quadratic form
``Q = sum over j, k of R[j, k] (xh_i(m_j) xh_i(m_k) + xh_q(m_j) xh_q(m_k))``
and ``S = sum over m != 0 of C(m) xh(m)`` (complex):

``ALIAS[l] = (Q - (S_i / N) S_i - (S_q / N) S_q + N * TAIL[l]) << (2 FP_SHIFT)``

The S terms take off the share of the alias sidelobes that the coherent
sum already holds. TAIL[l] covers the paths of the class past the depth:

``TAIL[l] = sum over lags j = l mod P, 0 <= j < W, |j - l| > D P, e[j] > THR of (e[j] - FLOOR)``

with e[j], THR and FLOOR (the noise floor F) those of `First path`_ at
their full 36 bits, not the saturated record fields. With D = 0, Q and S
are 0.

Timing term
^^^^^^^^^^^

In the inline build

``SLOPE[l] = ((a_i[l + 1] - a_i[l - 1])^2 + (a_q[l + 1] - a_q[l - 1])^2) << (2 FP_SHIFT)``

and SLOPE[l] is 0 when l - 1 or l + 1 lies outside 0 to W - 1. JITTER is
formed from the residuals r_p of the checked pulses (`Pulse positions`_,
in 2^-30 sample). With ``S1 = sum of (r_p >>> 14)`` and
``S2 = sum of (r_p >>> 14)^2``:

``JITTER = min(max(S2 - (S1 * S1) / N, 0) >> 24, 2^24 - 1)``

The clamp at 0 is needed because the rounded ``(S1 * S1) / N`` can exceed
S2 by a few units when the residuals are nearly equal. The verify build
takes SLOPE and JITTER as 0.

Weak first path
^^^^^^^^^^^^^^^

REASON bit 9 (WEAK) is set when either rule holds:

* SLF_FRAC is not 0 and ``(|xh(0)|^2 << (2 FP_SHIFT)) * 16 < THR * SLF_FRAC``,
  with xh(0) of the class of F and THR at its full 36 bits (inline build
  only).
* COH_MIN is not 0 and ``T_i^2 + T_q^2 < 256 N * COH_MIN`` at F.

COH_MIN and NARROW_MIN are coded as a 7-bit mantissa (bits 6:0 of the
field) shifted left by a 5-bit exponent (bits 11:7).

Width of the first path
^^^^^^^^^^^^^^^^^^^^^^^

In the inline build, with NARROW_FRAC not 0 and
``T_i^2 + T_q^2 >= 256 N * NARROW_MIN`` at F, REASON bit 7 (SPAN) is also
set when

``max(Re(T[F - 1] conj(T[F])), Re(T[F + 1] conj(T[F]))) << 4 < NARROW_FRAC * |T[F]|^2``

A neighbour outside the checked lags is left out, and the test passes when
both are. The verify build does not run this test.

Span widths
^^^^^^^^^^^

Every product and sum below is exact at its width for N up to 2^14, lag
amplitudes of 18 bits, MF outputs up to 2^11 per component, FP_SHIFT up to
10 and D up to 8. A term that would not fit fails its lag, so an overflow
always resolves towards a rejected frame.

.. list-table::
   :header-rows: 1

   * - Value
     - Bound
     - Width
   * - C(d), R[j, k]
     - at most N
     - 16 bits signed
   * - RECIP
     - 2^14 to 2^15
     - 16 bits unsigned
   * - Sum of C(k - m) x(k)
     - 2^35
     - 37 bits signed
   * - Its product with RECIP
     - 2^50
     - 52 bits signed
   * - Sum of C(k - m) C(m - k), shifted by 24, times RECIP
     - 2^71
     - 72 bits unsigned
   * - G(m)
     - 16 * 2^24
     - 29 bits unsigned
   * - x(m) G(m)
     - 2^45
     - 47 bits signed
   * - xh(m)
     - saturated
     - 18 bits signed
   * - Q
     - 2^57
     - 59 bits signed
   * - S
     - 2^35
     - 37 bits signed
   * - (S_i / N) S_i + (S_q / N) S_q
     - 2^57
     - 59 bits signed
   * - N * TAIL
     - 2^14 * 63 * 2^35
     - 56 bits unsigned
   * - ALIAS, after the shift by 2 FP_SHIFT
     - 2^78.2
     - 80 bits signed
   * - SLOPE
     - 2^57
     - 58 bits unsigned
   * - S1, S2
     - 2^30, 2^44
     - 31 bits signed, 45 bits unsigned
   * - JITTER
     - saturated
     - 24 bits unsigned
   * - Timing term
     - 2^71
     - 72 bits unsigned
   * - ``256 N^2 E``, ``256 N^2 EXPL_k``, ``N |T|^2``
     - 2^65, 2^68, 2^65
     - 69 bits unsigned
   * - U and LIMIT
     - below 2^79
     - 84 bits signed
   * - ``Re(T[F +- 1] conj(T[F]))`` and ``|T[F]|^2``
     - below 2^51
     - 53 bits signed
   * - Both sides of the width comparison
     - below 2^55
     - 57 bits signed
   * - ``256 N * NARROW_MIN``, ``256 N * COH_MIN``
     - below 2^53
     - 54 bits unsigned
   * - ``|xh(0)|^2 << (2 FP_SHIFT)``
     - below 2^56
     - 56 bits unsigned

Span state at a job end
^^^^^^^^^^^^^^^^^^^^^^^

The polarity window of the pair sums, C(d), R[j, k], S1, S2, the class
sums of TAIL and every span term in flight belong to one job. They are
cleared at every job start and at every job end, whatever ends the job,
and by reset, so nothing of a job outlives it. A zeroize of the job's slot
or an abort that arrives while the span check runs ends the job with a
ZEROIZED or ABORTED record as in `Zeroization`_ and `Abort`_. Its REASON
is 0 and no metrics block is written. The span state is cleared when the
job ends, which for a zeroize is within the 16-cycle bound of
`Zeroization`_. A job whose record has already been formed keeps it.

Records
-------

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - OK
     - The job ran to its verdict (which may still be a reject)
   * - 1
     - INVALID
     - Descriptor broke a validation rule
   * - 2
     - KEY
     - Key slot empty or exhausted, or counter range refused
   * - 3
     - ZEROIZED
     - The job's key slot was zeroized while the job was armed or running
   * - 4
     - SAMPLE_GAP
     - A sample of the span was missing
   * - 5
     - OVERRUN
     - Correlator or checker sample window overrun, or a late pulse event.
       A descriptor that passes validation cannot cause it, because W / 128
       correlator tasks per pulse never exceed the cycles between pulses and
       the event buffer keeps the scheduler ahead of both readers, so it
       marks a fault
   * - 6
     - NO_PATH
     - No lag above the threshold
   * - 7
     - ABORTED
     - Ended by CTRL.ABORT

Reason bits: 0 COHERENCE, 1 PHASE, 2 DISPERSION, 3 EARLY, 4 OVER_ENERGY,
5 OUTSIDE, 6 NO_PATH, 7 SPAN, 8 PRE, 9 WEAK. Bits 7 to 9 come from the
`Span check`_ and are 0 with SPAN_EN clear.

Record format
~~~~~~~~~~~~~

A record is eight 64-bit beats (64 bytes). Fields that a status does not
produce are zero. An INVALID or KEY record, and an ABORTED or ZEROIZED
record of a job that never bound, carry only SEQ, STATUS and TAG. A job that
bound and then ended with ABORTED, ZEROIZED, SAMPLE_GAP or OVERRUN also
carries FRAME_TS, STROBES and SAT_CNT. When several causes end a job in the
same cycle, the status is the first of ABORTED, ZEROIZED, OVERRUN,
SAMPLE_GAP, NO_PATH and OK.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 15:0
     - SEQ, the job's sequence number
   * - 0
     - 23:16
     - STATUS
   * - 0
     - 24
     - PASS
   * - 0
     - 41:32
     - REASON
   * - 0
     - 63:48
     - TAG
   * - 1
     - 47:0
     - FRAME_TS
   * - 1
     - 63:48
     - STROBES, extra edges during the job (saturating)
   * - 2
     - 63:0
     - TS_Q6
   * - 3
     - 31:0
     - FP_Q6, sign-extended
   * - 3
     - 47:32
     - RESID_Q6, sign-extended
   * - 3
     - 63:48
     - PEAK_LAG
   * - 4
     - 31:0
     - Noise floor F, saturating at 2^32 - 1
   * - 4
     - 63:32
     - Threshold THR, saturating at 2^32 - 1
   * - 5
     - 31:0
     - E[F]
   * - 5
     - 63:32
     - EARLY, saturating at 2^32 - 1
   * - 6
     - 15:0
     - N, checked pulses
   * - 6
     - 22:16
     - AGREE
   * - 6
     - 30:24
     - DISP_CNT
   * - 6
     - 47:32
     - CNT[F], saturating
   * - 6
     - 63:48
     - SAT_CNT
   * - 7
     - 31:0
     - T_i at F, sign-extended
   * - 7
     - 63:32
     - T_q at F, sign-extended

For NO_PATH, TS_Q6, FP_Q6, N and the other checker fields are zero; F, THR,
PEAK_LAG and RESID_Q6 are valid. The checker still accumulates every checked pulse, so
the metrics block of a NO_PATH job holds the per-lag sums.

Record ring
~~~~~~~~~~~

Records go to a ring of RING_SIZE slots of 64 bytes at RING_BASE. The DMA
writes slot RING_WR and advances RING_WR (modulo RING_SIZE) after the
record's write response, whether the response was OKAY or an error. The
ring is full when (RING_WR + 1) mod RING_SIZE equals RING_RD; a record
then waits, and no job is admitted until a slot is free for its record.
A record that has been formed but not yet written holds its slot, so the
next job is admitted only when the ring has a slot for both records.

CIR snapshot and metrics block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a job with status OK or NO_PATH, the CIR snapshot (SNAP_EN) and then
the metrics block (MET_EN) follow the record. The snapshot is W beats at
SNAP_ADDR, beat l holding CIR[l] with I sign-extended in bits 31:0 and Q in
63:32. The metrics block is 128 beats at MET_ADDR, two per checked lag
B + j: beat 2j holds T_i and T_q sign-extended (31:0 and 63:32), beat
2j + 1 holds E in 31:0 and CNT in 47:32.

When the span check ran, PRE_SPAN + CHK_SPAN + 2 span beats follow beat
127, so the metrics block holds up to 144 data beats:

.. list-table::
   :header-rows: 1

   * - Beat
     - Contents
   * - 128 to 128 + PRE_SPAN + CHK_SPAN
     - U[k] - LIMIT[k] for k = -PRE_SPAN to CHK_SPAN in order, saturated to
       64 bits two's complement, and 2^63 (the most negative value) for a
       lag that was not tested
   * - 129 + PRE_SPAN + CHK_SPAN
     - The energy of the WEAK test, ``|xh(0)|^2 << (2 FP_SHIFT)`` in the
       inline build and ``T_i^2 + T_q^2`` at F in the verify build,
       saturated to 2^64 - 1

The span check does not run for a NO_PATH job, an F outside the checked
lags or a span past B + 63, and their metrics blocks hold the 128 beats
alone. The trailer beat follows the last data beat and counts the span
beats too, so the block takes up to 145 beats at MET_ADDR.

Each block ends with a trailer beat right after its data, written after
every data beat of the block has its response: bits 15:0 hold SEQ, bit 16
is set when any data beat had an error response, bits 31:24 hold 8'hA5 and
bits 63:32 hold the data beat count.

Interrupts and errors
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - REC_WRITTEN
     - RING_WR advanced after a record's write response
   * - 1
     - VERDICT
     - A record was handed to the DMA (verdict final)
   * - 2
     - DMA_ERR
     - Any write response was SLVERR or DECERR
   * - 3
     - MISSED
     - A frame-start edge arrived while the head job waited for a ring slot
   * - 4
     - BLOCK_DONE
     - A snapshot or metrics trailer was written

A bit is set in IRQ_STATUS, and ``irq`` follows, by the third cycle after
the handshake or write response that causes it (for REC_WRITTEN and
BLOCK_DONE, the response that completes the record or the trailer).
Software waits on REC_WRITTEN to read records; a record is in memory when
its REC_WRITTEN is set. On the first DMA_ERR since the bit was last
cleared, DMA_ERR_INFO captures the sequence number and the kind of write.

Verify build jobs
-----------------

The verify build has no frame-start strobe and no correlator. The host
modem captures the frame, finds its own first-path candidate and streams
the samples with their time tags. A job binds at FRAME_TS = EARLIEST, so
frame-relative index n is the sample timestamp minus EARLIEST, and the
job's span is n = 0 to t_last + W as in the inline build. All timestamp
compares are modulo 2^48 and wrap-safe, with "earlier" as defined in
`Sample timestamp and frames`_.

Stream timing
~~~~~~~~~~~~~

A time-tag beat sets the timestamp of the next data beat's first sample.
Each data beat then advances it by four. ``s_axis_tready`` is low while no
job is armed or running. It is high from the cycle after a job is armed
until the job's span has been received, and the port takes at most one
beat every two cycles. When the span ends inside a capture, the rest of
that capture is accepted and dropped up to its TLAST, and then
``s_axis_tready`` is low again until the next job is armed. A stream that
offers one data beat every two cycles is never stalled inside an armed
span, so no sample is ever dropped.

Data beats that arrive while no capture is open (after reset, or after a
TLAST with no tag beat since) are accepted and dropped. A tag beat inside
a capture whose value equals the timestamp of the next sample is accepted
and changes nothing. Before the job binds, a tag beat with another value
restarts the timestamp as a new capture would. When a job ends for any
reason inside a capture, the rest of that capture is accepted and dropped
up to its TLAST.

Binding and errors
~~~~~~~~~~~~~~~~~~

The armed job looks at each capture as it arrives:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - The capture ends (TLAST) before its data reaches EARLIEST
     - Dropped without error; the job stays armed
   * - The capture's first sample is at or before EARLIEST and the capture
       reaches EARLIEST
     - The job binds at the sample with timestamp EARLIEST; earlier samples
       are dropped. CNT_FRAMES counts the binding.
   * - A data beat whose first sample is after EARLIEST arrives before
       the job has bound
     - SAMPLE_GAP, the job never bound
   * - After binding, a tag beat whose value is not the next sample's
       timestamp, inside the span
     - SAMPLE_GAP
   * - After binding, TLAST before the last sample of the span
     - SAMPLE_GAP

A SAMPLE_GAP job that bound carries FRAME_TS, STROBES (always 0 in this
build) and SAT_CNT in its record, where SAT_CNT counts the saturated
samples of the span received before the gap. CNT_IGNORED, CNT_IN_JOB and CNT_MISSED
stay at zero in this build, and IRQ MISSED is never raised.

Abort, zeroize of the running job's slot, key errors and DMA errors behave
as in the inline build. An abort or zeroize of an armed job that has not
bound ends it without binding, unless the ingress has already taken the
beat that holds EARLIEST (see `Job end`_).

Results
~~~~~~~

The checker uses PLACE_LAG as the first path F, with the base and tests of
`Checker`_. The record's TS_Q6, FP_Q6, PEAK_LAG, noise floor F and THR are
zero. RESID_Q6 is reported as in the inline build, so the host can
correct its own timestamp. SNAP_EN is ignored and no CIR snapshot is
written, although a set SNAP_EN with an unaligned SNAP_ADDR still gives
INVALID. The metrics block is written when MET_EN is set. The verdict is
final within 2,048 cycles of the last sample of the span.

Registers
---------

All registers are 32 bits. An address outside the map, a write to a
read-only register or a write with WSTRB other than 4'hF gives SLVERR and
changes nothing. Bits outside a register's fields are ignored on writes and
read 0, and write-only registers (CTRL, DESC_PUSH, KEY_STAGE, KEY_CMD) read
0. A read and a write accepted in the same cycle are ordered read first. A
read accepted after a write and before that write's response may return the
register before or after the write.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D524D01
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - build
     - 0 VERIFY, 15:8 correlator lanes (0 in the verify build), 31:16
       largest window
   * - 0x008
     - CTRL
     - WO
     - 0
     - 0 ABORT (write 1)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 2:0 jobs in the queue, as QUEUE; 3 ARMED, armed and not yet bound;
       4 RUNNING, from the binding until the job ends; 5 DMA_BUSY,
       6 KEY_BUSY, 7 MF_PENDING, 8 FP_PENDING
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - Bits of `Interrupts and errors`_
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits
   * - 0x018
     - DMA_ERR_INFO
     - RO
     - 0
     - 15:0 SEQ, 16 VALID, 18:17 kind (0 record, 1 snapshot, 2 metrics);
       cleared when IRQ_STATUS.DMA_ERR is cleared
   * - 0x020
     - CNT_FRAMES
     - RO
     - 0
     - Jobs bound to a frame
   * - 0x024
     - CNT_IGNORED
     - RO
     - 0
     - Ignored frame-start edges
   * - 0x028
     - CNT_IN_JOB
     - RO
     - 0
     - Frame-start edges during a running job
   * - 0x02C
     - CNT_MISSED
     - RO
     - 0
     - Frame-start edges while the head job waited for a ring slot
   * - 0x030
     - CNT_RECORDS
     - RO
     - 0
     - Records written
   * - 0x034
     - CNT_SAT
     - RO
     - 0
     - Saturated samples in job spans
   * - 0x040
     - DESC_PUSH
     - WO
     - 
     - Any write pushes the staged descriptor; SLVERR when the queue is full
   * - 0x044
     - QUEUE
     - RO
     - 0
     - 2:0 jobs in the queue, counted as `Jobs`_ gives, 31:16 sequence
       number of the next push
   * - 0x080 to 0x0FC
     - DESC0 to DESC31
     - RW
     - 0
     - 31:0 descriptor word, reserved bits included; a push leaves it
       unchanged
   * - 0x100, 0x104
     - RING_BASE_LO, RING_BASE_HI
     - RW
     - 0
     - Ring base; bits 5:0 read 0
   * - 0x108
     - RING_SIZE
     - RW
     - 2
     - 15:0 slots, 2 or more
   * - 0x10C
     - RING_WR
     - RO
     - 0
     - 15:0 hardware write index
   * - 0x110
     - RING_RD
     - RW
     - 0
     - 15:0 software read index, below RING_SIZE
   * - 0x200 to 0x23C
     - MF_TAP0 to MF_TAP15
     - RW
     - 0
     - 7:0 tap h[k], signed
   * - 0x240
     - MF_COMMIT
     - RW
     - 0
     - Write 1 to bit 0 to commit; reads 3:0 active generation,
       7:4 committed generation, 8 PENDING, 9 BUILDING
   * - 0x280 to 0x29C
     - FP_TPL0_0 to FP_TPL0_7
     - RW
     - 0
     - 7:0 template TPL0[k], signed
   * - 0x2A0 to 0x2BC
     - FP_TPL1_0 to FP_TPL1_7
     - RW
     - 0
     - 7:0 template TPL1[k], signed
   * - 0x2C0
     - FP_COMMIT
     - RW
     - 0
     - As MF_COMMIT, for the templates
   * - 0x300 to 0x30C
     - KEY_STAGE0 to KEY_STAGE3
     - WO
     - 0
     - Key staging
   * - 0x310
     - KEY_CMD
     - WO
     - 0
     - 2:0 SLOT, 8 COMMIT, 9 ZEROIZE, 10 ZEROIZE_ALL; one of 10:8 per write,
       and a write with none of 10:8 does nothing
   * - 0x314
     - KEY_STATUS
     - RO
     - 0
     - 7:0 LOADED, 15:8 EXHAUSTED, 16 BUSY

Tables and generations
~~~~~~~~~~~~~~~~~~~~~~

MF taps and fp templates each have a shadow set (the registers) and an
active set. Writing 1 to the commit register starts the table builder on
the shadow set and gives it the next generation number (4 bits, wrapping).
BUILDING is high while the tables are built (at most 256 cycles) and
PENDING is high from the
commit until a job that needs the new generation binds, when the sets swap.
PENDING is low from the fourth cycle after the binding edge (inline build)
or the second cycle after the binding beat is accepted (verify build).
Tap or template writes and a second commit while PENDING is high give
SLVERR and write nothing. A job that needs a generation that is still
BUILDING is not admitted until the build ends.

RING_BASE and RING_SIZE writes give SLVERR unless the queue is empty and no
job is armed, running or being written out. A RING_SIZE write sets RING_WR
and RING_RD to zero. A RING_SIZE write below 2 gives SLVERR, because a
full ring still keeps one slot free. A RING_RD write of RING_SIZE or more
gives SLVERR. A write that gives SLVERR changes no ring register.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Push into a full queue, including while a formed record waits for
       the DMA
     - SLVERR, nothing pushed, staging unchanged
   * - Tap or template write while a committed set waits
     - SLVERR, nothing written
   * - Zeroize of the running job's slot
     - Job ends ZEROIZED, keystream state flushed, slot cleared
   * - Zeroize of another slot during a job
     - Slot cleared, the job completes normally
   * - Zeroize and key commit
     - The register port takes one write at a time, so they apply in bus
       order; a commit during KEY_STATUS.BUSY gives SLVERR
   * - Two or more of COMMIT, ZEROIZE and ZEROIZE_ALL in one KEY_CMD write
     - SLVERR, no command applied, slots and staging unchanged
   * - RING_SIZE write of 0 or 1
     - SLVERR, RING_SIZE, RING_WR and RING_RD unchanged
   * - Key commit to the armed or running job's slot
     - SLVERR, nothing written. The job's slot counts as armed from the
       cycle before its key check starts
   * - Zeroize of the job's slot during its key check
     - The check fails and the job ends with KEY; after a successful check
       the job ends with ZEROIZED
   * - Abort during a key check
     - A range that has already passed the check stays reserved
   * - Abort at a job's end
     - A record already handed to the DMA stands; otherwise ABORTED
   * - Zeroize of the job's slot or abort while the span check runs
     - Job ends ZEROIZED or ABORTED with REASON 0 and no metrics block,
       and every span sum and term is cleared at the job end
   * - Frame-start edge during a job
     - Counted in CNT_IN_JOB and STROBES; the job is not re-bound
   * - Strobe held for two or more cycles
     - One edge
   * - Full record ring
     - The record waits; no job is admitted; edges for the waiting head job
       are counted as missed
   * - fp and the DMA both want the CIR
     - fp reads first; the snapshot follows the record
   * - Next job while the DMA still reads metrics or CIR
     - The next job is not admitted until both are read out
