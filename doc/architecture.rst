Marmande-UWB architecture
=========================

The block is eleven units on one clock. Samples enter two per cycle, are
cleaned, derotated and matched-filtered, and then feed two consumers: the
correlator, which builds the CIR in lag-parallel banks, and the checker,
which sees the same samples later through a delay line and accumulates
per-pulse statistics at 64 candidate lags. The scheduler turns the keyed
STS into pulse events that both consumers read with their own pointers.
The sequencer runs one job at a time from a queue of descriptors and forms
one record per job, which the DMA writes to memory.

.. code-block:: text

   ADC / AXIS -> ingress -> derot -> mf -+-> corr ---rows---> fp ---+
                                         |                          | first path
                                         +-> delay -> chk <---------+
   key store -> stsgen -> sched -> event buffer -> corr, chk
   regs <-> seq (queue, record) -> dma -> AXI4 write master

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
   * - ``mrm_ingress``
     - ADC front end, frame-start edges and binding, DC removal, saturation
       count, sample timestamp, frame-relative index, sample-gap detection
   * - ``mrm_derot``
     - Sliced 32-bit NCO with two phases per cycle, table-and-multiplier
       rotator on both samples
   * - ``mrm_mf``
     - 16-tap matched filter in RAM-based distributed arithmetic, four real
       outputs per cycle, shadow tables with generations
   * - ``mrm_stsgen``
     - Key slots, high-water marks, iterative AES-128, keystream FIFO,
       zeroization
   * - ``mrm_sched``
     - Fractional position accumulator, pulse events, event buffer with two
       read pointers, residual mean
   * - ``mrm_corr``
     - Row-task CIR accumulator with 128 sign-add lanes over eight RAM banks
       of 16 lanes
   * - ``mrm_fp``
     - Lag energy, noise floor, threshold with its peak term, peak,
       search-back, fit anchor, template fit
   * - ``mrm_chk``
     - Delay line, 16-lane checker over 64 lags, block sums, metrics and
       verdict
   * - ``mrm_seq``
     - Job queue, validation, admission, binding, record
   * - ``mrm_dma``
     - AXI4 write master for records, CIR snapshots and metrics blocks
   * - ``mrm_regs``
     - AXI4-Lite slave, register map, interrupts, counters

Verify build
~~~~~~~~~~~~

``mrm_verify`` is built from the same unit RTL with parameters. The ingress
runs its stream front end (``STREAM = 1``, ``mrm_ingress_stream``), the
checker runs without its delay line (``DELAY_EN = 0``) and takes PLACE_LAG
as the first path, and the sequencer and register slave run their verify
variants (``VERIFY = 1``). There is no correlator and no first-path search.
The fp template registers and their commit stay, so FP_TPL and FP_COMMIT
read back as the register map says. The core holds the checker's done pulse
until ingress reports the whole span received, so SAT_CNT and a late
SAMPLE_GAP cover every sample of the span when the checked lags end early.

Hierarchy
---------

Both tops instance one shared core, ``mrm_core``, which contains every unit
that the two builds have in common. A top keeps only its sample port, its
front end and the units of its own build, and it connects them to the core
by named ports.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Build
   * - ``core``
     - ``mrm_core``
     - both
   * - ``core.reset_sync``, ``core.regs``, ``core.seq``, ``core.dma``
     - ``mrm_rst_sync``, ``mrm_regs``, ``mrm_seq``, ``mrm_dma``
     - both
   * - ``core.frame``
     - ``mrm_core_frame``
     - both
   * - ``core.frame.derot``, ``core.frame.mf``, ``core.frame.stsgen``,
       ``core.frame.sched``, ``core.frame.chk``
     - ``mrm_derot``, ``mrm_mf``, ``mrm_stsgen``, ``mrm_sched``, ``mrm_chk``
     - both
   * - ``ingress``
     - ``mrm_ingress`` (``STREAM = 0`` inline, 1 verify)
     - both
   * - ``corr``, ``fp``
     - ``mrm_corr``, ``mrm_fp``
     - inline
   * - ``templates``
     - ``mrm_fp_tpl``
     - verify

The core is split into two modules to keep each file short.
``mrm_core_frame`` holds the units that run a frame and, in the verify
build, the hold of the checker's done. The core's build parameters are:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Inline
     - Verify
     - Use
   * - ``VERIFY``
     - 0
     - 1
     - Verify variants of regs and seq, checker without its delay line, done
       hold
   * - ``LANES``
     - ``LANES``
     - 128
     - Splits the DMA's snapshot beat into row and lane. CONFIG reports 0
       lanes when ``VERIFY`` is 1.
   * - ``WMAX``
     - ``WMAX``
     - ``WMAX``
     - Largest window

The core's ports carry the unit signal names of the tables below, grouped
by the unit at the far end.

.. list-table::
   :header-rows: 1

   * - Group
     - Dir
     - Signals
     - Verify top
   * - Host
     - in, out
     - ``s_axil_*``, ``m_axi_*``, ``irq``
     - Top ports
   * - Reset
     - out
     - ``rst_sync_n``, the synchronized reset of the top's own units
     - Used
   * - Job and span
     - out
     - ``seq_desc``, ``seq_arm``, ``seq_end``, ``seq_fp_gen``,
       ``sch_span_valid``, ``sch_span_end``
     - Used
   * - Front end
     - in
     - ``ing_edge``, ``ing_bind``, ``ing_frame_ts``, ``ing_gap``,
       ``ing_span_done``, ``ing_sat_count``, ``ing_sat_inc``, ``ing_``
       sample bus
     - Used
   * - Correlator
     - out
     - ``mf_`` sample bus, ``sch_c_valid``, ``sch_c_event``, ``dma_rd_req``,
       ``dma_rd_row``, ``dma_rd_lane``
     - Unread
   * - Correlator
     - in
     - ``sch_c_ready``, ``cor_overrun``, ``cor_lane_valid``, ``cor_lane_i``,
       ``cor_lane_q``
     - ``sch_c_ready`` tied to 1, the rest to 0
   * - First path
     - out
     - ``reg_fp_tpl_we``, ``reg_fp_tpl_idx``, ``reg_fp_tpl_wdata``,
       ``reg_fp_commit``
     - To ``templates``
   * - First path
     - in
     - ``fp_tpl``, ``fp_gen_active``, ``fp_gen_committed``, ``fp_pending``,
       ``fp_building``, ``fp_place_*``, ``fp_done``, ``fp_no_path``,
       ``fp_lag``, ``fp_q10``, ``fp_peak_lag``, ``fp_floor``, ``fp_thr``,
       ``fp_busy``
     - Table status from ``templates``, the rest tied to 0

When a unit inside the core gains a port whose far end is in a top, you
add it to the core's port list in that unit's group, to ``mrm_core_frame``
if the unit sits there, and to both tops. The bound checkers bind by
module, so they need no change when the hierarchy changes.

Conventions
-----------

Every unit has ``clk`` and ``rst_n`` (the synchronized reset). Signals are
named after the unit that drives them (``ing_``, ``rot_``, ``mf_``,
``sts_``, ``sch_``, ``cor_``, ``fp_``, ``chk_``, ``seq_``, ``dma_``,
``reg_``). A valid/ready pair transfers when both are high, and data is
stable while valid waits for ready. A pulse is high for one cycle. Widths
and field positions come from ``rtl/include/mrm_defs.vh``.

Job signals
~~~~~~~~~~~

The sequencer drives the job signals that every datapath unit uses.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``seq_desc``
     - 1024
     - Descriptor of the current job, stable from the key check to the job's
       end
   * - ``seq_arm``
     - 1
     - Level, high from arm to job end, and low for at least one cycle
       between jobs; units start a job on its rising edge. An armed job
       that ends unbound drops it one cycle before ``seq_end``
   * - ``seq_bound``
     - 1
     - Level, high from the binding to job end
   * - ``seq_end``
     - 1
     - Pulse, job ends; every unit drops per-job state, flushes its FIFOs
       and returns to idle. The CIR banks and the checker's per-lag results
       stay readable.
   * - ``seq_mf_gen``, ``seq_fp_gen``
     - 4
     - Table generations the job needs

Sample bus
~~~~~~~~~~

Ingress, derot and mf pass two samples per cycle with the same bus,
prefixed ``ing_``, ``rot_`` and ``mf_``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``_valid``
     - 1
     - Both samples valid
   * - ``_sof``
     - 1
     - First pair of the frame (index 0)
   * - ``_idx``
     - 20
     - Frame-relative index of sample 0 (even)
   * - ``_i0``, ``_q0``, ``_i1``, ``_q1``
     - 9, 10, 12
     - Samples of index idx and idx + 1

There is no backpressure. Within a job, pairs arrive in index order from
index 0 without holes; a hole ends the job with SAMPLE_GAP before it
reaches derot. Ingress sends only samples of the bound job's span.

Unit ports
----------

mrm_ingress
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``adc_*``
     - in
     -
     - ADC port of `interface.rst` (``STREAM = 0``)
   * - ``s_axis_*``
     - in, out
     - 1, 64
     - Stream port of `interface.rst` (``STREAM = 1``); the unused port of
       each build is tied off at its top
   * - ``seq_desc``, ``seq_arm``, ``seq_end``
     - in
     -
     - Uses DC_EN, DC_LOG2, EARLY_EN, EARLIEST
   * - ``sch_span_valid``, ``sch_span_end``
     - in
     - 1, 20
     - Last sample of the span, t_last + W, valid once the last event
       exists
   * - ``ing_edge``
     - out
     - 1
     - Pulse, any frame-start edge (constant 0 in the stream build)
   * - ``ing_bind``
     - out
     - 1
     - Pulse, the armed job binds to this edge
   * - ``ing_frame_ts``
     - out
     - 48
     - FRAME_TS, valid from ``ing_bind`` to the next bind
   * - ``ing_gap``
     - out
     - 1
     - Pulse, sample gap inside the span; in the stream build it can also
       come while the job is armed and unbound, and the sequencer then ends
       the job with SAMPLE_GAP
   * - ``ing_span_done``
     - out
     - 1
     - Level, from the cycle in which the last pair of the span is on the
       ``ing_`` bus
   * - ``ing_sat_count``
     - out
     - 16
     - Saturated samples of the current job's span, saturating; cleared at
       ``ing_bind``, and nothing is added from the ``seq_end`` cycle until
       the next bind
   * - ``ing_sat_inc``
     - out
     - 2
     - Saturated samples counted this cycle, for CNT_SAT
   * - ``ing_*`` sample bus
     - out
     - 9
     - DC-removed samples

mrm_derot
~~~~~~~~~

Inputs ``seq_desc`` (NCO_INC, NCO_PHASE0) and the ``ing_`` bus; output the
``rot_`` bus. The phase restarts at NCO_PHASE0 on ``ing_sof``.

mrm_mf
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``seq_desc``, ``seq_mf_gen``, ``ing_bind``
     - in
     -
     - Uses MF_SHIFT; swaps to the shadow tables at ``ing_bind`` when
       ``seq_mf_gen`` differs from the active generation
   * - ``rot_`` bus
     - in
     -
     -
   * - ``reg_mf_tap_we``, ``reg_mf_tap_idx``, ``reg_mf_tap_wdata``
     - in
     - 1, 4, 8
     - Shadow tap write
   * - ``reg_mf_commit``
     - in
     - 1
     - Pulse, commit the shadow taps
   * - ``mf_taps``
     - out
     - 128
     - Shadow taps for read-back, tap k in bits 8k+7:8k
   * - ``mf_gen_active``, ``mf_gen_committed``
     - out
     - 4
     -
   * - ``mf_pending``, ``mf_building``
     - out
     - 1
     -
   * - ``mf_`` bus
     - out
     - 12
     - Filtered samples

mrm_stsgen
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``reg_key_stage_we``, ``reg_key_stage_idx``, ``reg_key_stage_wdata``
     - in
     - 1, 2, 32
     - Key staging word write
   * - ``reg_key_cmd_we``, ``reg_key_cmd``
     - in
     - 1, 11
     - KEY_CMD write (already checked by regs)
   * - ``sts_loaded``, ``sts_exhausted``
     - out
     - 8
     -
   * - ``sts_busy``
     - out
     - 1
     - Zeroize in progress
   * - ``seq_desc``, ``seq_key_req``
     - in
     - 1024, 1
     - Pulse, check and reserve the job's counter range
   * - ``sts_key_ack``, ``sts_key_ok``
     - out
     - 1
     - Pulse with the result; on success the FIFO starts filling
   * - ``seq_arm``, ``seq_end``
     - in
     - 1
     - ``seq_end`` flushes the FIFO and squashes a block in flight
   * - ``sts_zeroize_job``
     - out
     - 1
     - Pulse, a zeroize covered the armed or running job's slot
   * - ``sts_blk_valid``, ``sts_blk_ready``, ``sts_blk_data``
     - out, in, out
     - 1, 1, 128
     - Keystream blocks in counter order, byte 0 in bits 127:120

mrm_sched
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``seq_desc``, ``seq_arm``, ``seq_end``
     - in
     -
     - Starts at arm, before the binding
   * - ``sts_blk_*``
     - in
     -
     - Keystream blocks
   * - ``sch_c_valid``, ``sch_c_ready``, ``sch_c_event``
     - out, in, out
     - 1, 1, 52
     - Events for the correlator
   * - ``sch_k_valid``, ``sch_k_ready``, ``sch_k_event``
     - out, in, out
     - 1, 1, 52
     - Events for the checker
   * - ``sch_span_valid``, ``sch_span_end``
     - out
     - 1, 20
     - t_last + W
   * - ``sch_resid_valid``, ``sch_resid_q10``
     - out
     - 1, 16
     - Level once RESID_Q10 is known
   * - ``sch_n_checked``
     - out
     - 16
     - N, valid with ``sch_resid_valid``
   * - ``sch_jit_valid``, ``sch_jit_s1``, ``sch_jit_s2``
     - out
     - 1, 31, 45
     - Level once S1 (signed) and S2 of the span check are final

Both event streams carry every pulse of the frame in order. The event
fields (``MRM_EV_*``) are: pulse index, position t_p, NEG (polarity -1),
segment, checker block, CIR (pulse forms the final CIR), CIR_FIRST (the
pulse's first task on each row writes instead of adding: pulse 0, and with
PLACE = 1 the first pulse of segment 2), CHECKED, CHK_FIRST (first checked
pulse), BLOCK_LAST (last pulse of its block), SEG1_LAST (last pulse of
segment 1), LAST (last pulse of the frame) and SEG_FIRST. SEG1_LAST is set whatever PLACE is. BLOCK and BLOCK_LAST are 0
on unchecked pulses, and with PLACE = 1 pulse 0 has CIR_FIRST set and CIR
clear. The buffer holds 256 events, and the scheduler stalls when either
reader is 256 events behind. ``seq_end`` empties the buffer.
``sch_resid_valid``, RESID_Q10 and N hold until the next arm, and
``sch_span_valid`` drops at ``seq_end``.

The residual sum RSUM is kept in two 22-bit slices, the high slice one
cycle behind the low one. After the last pulse the unit takes
floor(RSUM / 2^19), adds N and halves the result, which leaves
floor((RSUM + N 2^19) / 2^20) to be divided by N. It then adds 512 N, so
that the dividend is never negative, and a restoring divider on a 26-bit
work register forms eleven quotient bits, one a cycle, from which 512 is
subtracted. RESID_Q10 is known 16 cycles after the last residual enters
the unit.

``mrm_sched_jitter`` forms the two sums that the checker needs for JITTER
in the span check: S1 is the sum of r_p >> 14 and S2 the sum of its square,
over the checked pulses. The residual r_p is the low 30 bits of the
position accumulator read as a signed value, which equals the
specification's residual in 2^-30 sample because the position rounds half
up. r_p >> 14 is taken from the top 16 bits, so the unit never sees the
fraction below 2^-16 sample. The square is formed from the magnitude in
two stages without a wide multiplier. Three 8 x 8 products of its halves
come first, then one 23-bit add places the cross product, which enters
twice, one bit above the half width. S1 (31 bits) and S2 (45 bits) are each
kept in two slices with a registered carry, like RSUM. ``sch_jit_valid``
rises five cycles after the last event enters and follows the rules of
``sch_resid_valid``: it holds until the next arm, and a job that ends
before its last pulse leaves it low. The bound checker asserts that the
sums hold once final, stay within N 2^15 and N 2^30, and that S1^2 is at
most N S2. ``sched_unit`` checks the sums of every job against the
testbench's own position model, and ``sched_jitter`` against the
reference model's, including residuals of exactly -1/2 sample and the
longest frames at both drift limits.

The checker sets the pace of the buffer. It reads its samples through the
1,280-sample delay line and takes pulse event k only once its tasks for
event k - 2 have read their last sample, that is once the correlator's
writer has passed t(k-2) + 1,280 + B + 64 plus about eight samples of
pipeline, where B is the checker base. The scheduler can then write every
event up to k + 256, whose position lies 258 pulse intervals (516 S
samples at a spacing of S chips) past t(k-2). Because B is at most W - 64,
the correlator always holds events at least 516 S - W - 1,288 samples
ahead of its writer. The smallest lead, 264 samples (132 cycles), is at
spacing 4 with W = 512, and the scheduler refills within a few cycles of
each checker read. Gaps only add samples between pulses, and drift at the
specification's limit shortens 258 intervals by at most one sample. At
spacing 8 and 16 the correlator's 128-entry open-pulse table limits the
lead first, to about 1,000 samples at W = 1,024. No legal configuration
therefore runs the correlator out of events. The scheduler waits on a full
buffer for most of such a frame, which is the intended backpressure and
never delays the correlator. The scheduler's unit test measures the lead
with sample-timed readers (smallest lead 246 samples at spacing 4,
W = 512 and base 448 over 16,384 pulses at -40 ppm).

No polarity outlives its job in the scheduler. ``seq_end`` clears the held
keystream block (also one taken in the ``seq_end`` cycle, which both sides
drop, because ``sts_blk_ready`` leaves ``seq_end`` out to keep inputs off
the output's logic), the NEG bit of the issue stage and the packed event of the
write stage, and the read queues (``mrm_fifo`` with ``CLEAR_DATA``) zero
their entries on the flush. The buffer RAM is too large to clear at once,
so a scrub pointer then writes zero to one entry a cycle through the
wrapper's write port. The next job may start at once. Its writes keep the
port, and when the next job writes the entry that the scrub pointer
addresses, the pointer steps past it together with the job's write
pointer. The scrub pointer therefore never falls behind the job's write
pointer, never overwrites a new event, and finishes within 256 + N cycles,
where N is the number of events the next job writes meanwhile (at most
512 cycles).

The buffer's 256 x 52 RAM is two rows of the 128 x 64 register file macro
(``ROW_DEPTH``), and each macro row keeps the word of its last read at its
output until its next read. After a job end the scrub therefore reads every
row once at its first entry. The job end cycle has no job write, so it
zeroes entry 128, the first entry of the second row. The sweep zeroes
entry 0 one cycle later, or the next job writes its first event there. A
row is read back in a cycle that neither reader wants, once its first entry
has been written after the job end and that write has reached the macro.
Entry 128 is first read in the cycle after the job end, while its write is
still in the wrapper's write stage, so that read does not count and the row
is read again in the next cycle. Entry 0 is read in the third cycle after
the job end. These reads find the port free because the scheduler's issue
pipeline writes the next job's first event no earlier than the third cycle
after the job end, so neither reader wants the port before the fourth. From the fourth cycle after the job end neither macro row output
nor the wrapper's read register therefore holds an event of the ended job,
however long the next job's readers then hold the port.

A read that reaches a row after the job end also counts, because a reader
fetches only events of the next job. A read of the entry that the wrapper
still holds in its write stage does not, because the wrapper forwards it
from that stage and leaves the macro unread, which keeps a read and a write
of one word at the same edge away from the macro. After a reset the second
row waits until the sweep has zeroed entry 128 and the port is free, or
until a reader has fetched from that row.

The buffer keeps no copy of the wrapper's rules. It takes ``ROW_DEPTH``
from the sizing functions of ``rtl/include/mrm_ram_macros.vh``, which also
choose the wrapper's form and macro, and it learns that a read is forwarded
from the wrapper's ``forward`` output. A RAM in flops has a single read
register, so there the whole array is one row. The parameter ``FLOP_ROWS``
splits a flop RAM into more rows, which adds only reads. The proof
``mrm_sched_evbuf`` uses it to reach two rows at a depth of 8, and the
builds leave it at 1.

The scrub runs after every job end and every reset rather than only after
a zeroize. The scheduler sees ``seq_end`` but not the end reason, and the
scrub costs the next job no cycle, only 256 RAM writes. A second job end
during a scrub restarts it from entry 0. The bound checkers
``mrm_sched_evbuf_checker`` and ``mrm_sched_checker`` keep a shadow of
which entries still hold an event of an ended job and assert that none is
left at the bound, that the read register, the queues and the pipeline
registers hold zero, and that the scrub never writes an entry of the
running job. The buffer's checker also follows the word at each macro
row's output from the reads that reach the macro, and asserts that a row
the buffer counts as read back holds no ended job's event and that both
rows are clean from the fourth cycle after a job end.

mrm_corr
~~~~~~~~

Parameters ``LANES`` (128) and ``WMAX`` (1024); rows = WMAX / LANES.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``seq_desc``, ``seq_arm``, ``seq_end``
     - in
     -
     - Uses WINDOW and PLACE
   * - ``mf_`` bus, ``sch_c_*``
     - in
     -
     -
   * - ``cor_done``
     - out
     - 1
     - Level, every task of the frame has landed; low no later than the
       cycle after ``seq_arm`` rises
   * - ``cor_overrun``
     - out
     - 1
     - Pulse, window overrun or late event
   * - ``cor_wb_valid``, ``cor_wb_row``, ``cor_wb_i``, ``cor_wb_q``
     - out
     - 1, 3, LANES x 26
     - Row written by the last pulse of segment 1 (PLACE = 1 only). Two
       rows come at least LANES / MRM_FP_PAR = 32 cycles apart, whatever
       the event stream
   * - ``fp_rd_req``, ``fp_rd_row``
     - in
     - 1, 3
     - Row read request, fp
   * - ``dma_rd_req``, ``dma_rd_row``, ``dma_rd_lane``
     - in
     - 1, 3, 7
     - Lane read request, DMA. The DMA reads only after fp has finished
       with the CIR, so the two never ask in one cycle
   * - ``cor_rd_valid``, ``cor_rd_tag``, ``cor_rd_row``, ``cor_rd_i``, ``cor_rd_q``
     - out
     - 1, 1, 3, LANES x 26
     - Row read data for fp. A request is answered exactly two cycles
       later, and fp must take it. A DMA request also raises
       ``cor_rd_valid``, with tag 1, and fp ignores it. The row is defined
       only in the cycle that ``cor_rd_valid`` is high with tag 0
   * - ``cor_lane_valid``, ``cor_lane_i``, ``cor_lane_q``
     - out
     - 1, 26, 26
     - Lane read data for the DMA, from a register, exactly three cycles
       after the request. The DMA must take it. The lane is defined only in
       the cycle that ``cor_lane_valid`` is high

fp and the DMA read only while ``cor_done`` is high, because tasks own the
bank read port. An fp request reads the row from all eight banks. A DMA
request enables only the bank that holds its lane (lane / 16), and the
other seven banks stay idle. The correlator selects the lane from that
bank's output in the cycle that it arrives and registers it, so the wide
row stays inside the unit and the DMA's read port is 64 bits wide. The
bank's read enable is registered from the request, as before, so
``cor_lane_valid`` still follows the request by exactly three cycles. The
bound checker asserts that the two readers never ask in one cycle
(``a_read_exclusive``), because fp would win and the DMA's request would be
lost, and that a DMA request enables exactly the lane's bank and an fp
request every bank (``a_lane_one_bank``, ``a_row_every_bank``,
``a_bank_requested``).
The lane register loads only for a DMA request and holds its value between
DMA answers, so the row reads of fp do not toggle its 52 flops
(``a_lane_held``).

Lane k of a row holds lag 128 j + k in bits 26k+25:26k. Row numbers are
log2(WMAX / LANES) bits wide. The open-pulse table holds 128 pulses (W / S
+ 1 = 65 at most are open, plus the events delivered ahead) and the sample
window holds 256 samples, LANES plus 64 cycles of backlog. An event is late
when its position is below the number of samples already written.

The issue logic keeps two write-back rows at least LANES / MRM_FP_PAR
cycles apart (32 at full size), the time that fp takes for one row.
MRM_FP_PAR is defined once in ``mrm_defs.vh`` and sizes the fp row reader
too. Each row of the issue logic keeps a flag that marks its head task as
a write-back task, which is a task of a SEG1_LAST pulse taken while PLACE
is set. The flag is carried with the task from issue to the bank update,
where it raises ``cor_wb_valid`` five cycles after the issue. When a
write-back task issues, a counter holds every write-back task for the next
LANES / MRM_FP_PAR - 1 cycles. A held row does not take part in the
oldest-first choice, so the other rows go on issuing. Only ``rst_n``
clears the counter, and the spacing therefore also holds across a job end.

At full size a legal event stream never meets the hold. The rows of the
last pulse become ready LANES samples apart, each task issues within the
backlog bound B, which is at most 56 samples, and the writer adds at most
two samples a cycle. Two rows therefore come at least (128 - B) / 2 = 36
cycles apart, and the hold costs no latency. The bound checker asserts
this (``a_wb_hold_idle``), and the worst verdict latency is still 1,356
cycles (``top_latency_sweep``, ``top_latency_sweep_fp``). At the 4 and 8
lanes of the unit tests the backlog bound is too coarse to say the same. A
stream outside the specification's limits (several SEG1_LAST pulses, or
pulses closer than the window allows) can hold a task until the writer
reaches its samples. The job then ends with OVERRUN, as for any other
window overrun.

mrm_fp
~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``seq_desc``, ``seq_arm``, ``seq_end``, ``seq_fp_gen``, ``ing_bind``
     - in
     -
     - Template swap at ``ing_bind`` as for the MF
   * - ``reg_fp_tpl_we``, ``reg_fp_tpl_idx``, ``reg_fp_tpl_wdata``
     - in
     - 1, 4, 8
     - Index 0 to 7 is TPL0, 8 to 15 is TPL1
   * - ``reg_fp_commit``
     - in
     - 1
     -
   * - ``fp_tpl``, ``fp_gen_active``, ``fp_gen_committed``, ``fp_pending``, ``fp_building``
     - out
     - 128, 4, 4, 1, 1
     - As for the MF
   * - ``cor_wb_*``, ``cor_done``, ``cor_rd_*``
     - in
     -
     -
   * - ``fp_rd_req``, ``fp_rd_row``
     - out
     -
     -
   * - ``fp_place_valid``, ``fp_place_found``, ``fp_place_lag``
     - out
     - 1, 1, 11
     - Pulse with the leading edge of segment 1's CIR (PLACE = 1)
   * - ``fp_done``
     - out
     - 1
     - Pulse, final first path known
   * - ``fp_no_path``, ``fp_lag``, ``fp_q10``, ``fp_peak_lag``, ``fp_floor``, ``fp_thr``
     - out
     - 1, 11, 22, 11, 32, 32
     - Results, stable from ``fp_done`` to the next arm. F and THR are 36
       bits inside the unit and saturate at 2^32 - 1 here, as the record
       fields do
   * - ``fp_thr_full``
     - out
     - 36
     - THR at full width (THR_FULL), stable from ``fp_done`` to the next arm
   * - ``fp_busy``
     - out
     - 1
     - fp still reads the CIR, in the final pass or in the span pass
   * - ``fp_span_valid``, ``fp_span_ready``
     - out, in
     - 1, 1
     - Span beat handshake. A beat is held, unchanged, until it is taken
   * - ``fp_span_first``, ``fp_span_last``, ``fp_span_end``
     - out
     - 1, 1, 1
     - Beat m = -D of a tested lag, beat m = +D, and the last beat of the
       last tested lag (k = CHK_SPAN)
   * - ``fp_span_inside``, ``fp_span_x_i``, ``fp_span_x_q``
     - out
     - 1, 18, 18
     - Class lag l + m P inside the window, and its amplitude a (0 outside)
   * - ``fp_span_tail``, ``fp_span_slope``
     - out
     - 42, 38
     - TAIL[l] and the raw slope of the tested lag, on the last beat only
       (0 on the others)

The unit makes one pass over a CIR for the placement (segment 1's
write-back rows, PLACE = 1) and one for the final first path (rows read
after ``cor_done``). The row reader (``mrm_fp_reader``) takes W / LANES
rows. It reads the row count from WINDOW above bit log2(LANES), so every
power-of-two LANES covers the whole window. A row is shifted out four lags
a cycle, and the next row is requested from registers alone as the last
group leaves, so ``fp_rd_req`` has no path from an input port. A row
takes LANES / MRM_FP_PAR = 32 cycles, which is why write-back rows must
be 32 cycles apart. A pass
streams W / 4 energy words, which are written to the energy RAM and feed
the floor and the peak tracker. A job end (``seq_end``) returns the
passes, the edge search, the fit and its divider to idle in the next
cycle.

Every 36-bit compare is split into 18-bit halves whose flags are
registered before they are combined, and every wider sum is split with a
registered carry, so no stage holds an add of more than 26 bits.

.. list-table::
   :header-rows: 1

   * - Stage
     - Energy lanes (four lags a cycle)
   * - s1
     - Shift I and Q right by FP_SHIFT, keeping the last bit shifted out
   * - s2
     - Add that bit, which rounds half up, and clamp to 18 bits
   * - s3
     - Split I and Q into a signed high and an unsigned low 9-bit part and
       form the three 9 x 9 products of each square
   * - s4
     - Join each square's products with one 25-bit add
   * - s5
     - Add the low 18 bits of the squares and register the carry
   * - s6
     - Add the high halves and the carry, giving the 36-bit energy

The floor sums the four lanes per 18-bit half in two stages and keeps one
26-bit accumulator per half, enough for 256 lags. After the last word of
the noise-floor region the halves are joined once into the 44-bit sum, and
seven steps follow: the shift by NF_LOG2, two 18 x 8 partial products of F
and THR_FACTOR, their sum and the shift by four, the saturation at
2^36 - 1, and the split compare with THR_MIN.

The peak tracker takes the largest of each word's four energies in two
split compares, the earlier lag on a tie. It keeps one running maximum for
even words and one for odd words. Words arrive in order, so each maximum
sees a new word at most every other cycle and its split compare has a
registered cycle before the update. The two are merged after the last word.
The same scheme keeps the maximum of every block of 32 lags (eight words),
32 registers of 36 bits at WMAX = 1,024. A block maximum is written only
when the last valid word of its block leaves the tracker's pipeline. Words
that a reset, a job end or a pass clear leaves in the pipeline have lost
their valid bit and write nothing. The bound checker asserts this for every
block (``a_block_written``).

THR has a term in the peak energy, so it is complete only after the pass.
Five steps then form THR_P, THR and the no-path compare. When there is a
path, the edge search (``mrm_fp_edge``) compares every block maximum with
THR and picks the first block after the block of the search-back start, up
to the peak's block, whose maximum is above THR. The leading edge lies in
the start's block or in that block, so only these two are read back from
the energy RAM, at most 16 words, and compared with THR into the 1,024-bit
lag bitmap. A full read-back of the window would take up to 256 cycles,
which previous-segment placement cannot afford. The search masks the bitmap to the
search-back span and finds L with a two-level priority encoder in four
cycles. The start's block is always read, because its maximum can come from
lags below the start.

While the pass streams, a second bitmap marks every lag whose energy is at
least that of the next lag, from split compares of neighbouring lanes. The
last lane of a word is compared with the first lane of the next word when
that word arrives, and the window's last lag is always marked. A second
priority encoder, masked to L up to the peak, gives the fit anchor A in
four more cycles. The peak's own bit is always set, so A always exists.

The fit reads the three words around A, subtracts THR from the eight
energies in two 18-bit slices and takes their magnitudes in two more. The
normalizing shift comes from the OR of the magnitudes of the taps that the
active templates use. That mask is taken from the shadow templates in the
cycle after PENDING falls, when the shadow set still holds the set that was
swapped in. NUM and DEN are then formed in RAM-based distributed arithmetic
(S. A. White, "Applications of Distributed Arithmetic to Digital Signal
Processing: A Tutorial Review", section "Technical Overview of Distributed
Arithmetic").

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Inputs
     - Eight 16-bit two's complement values v_k, one bit plane a cycle, LSB
       first
   * - Tables
     - One NUM and one DEN table of 128 words of 12 bits, offset-binary,
       halved to 2^(K-1) words with tap 0 choosing the sign. Word a is
       TPL[0] plus the sum over k = 1 to 7 of TPL[k] when bit k - 1 of a is
       set and -TPL[k] otherwise. An active and a shadow bank share one
       256 x 24-bit RAM.
   * - Initial term
     - Q(0) = -(sum of TPL[k]), the all-ones word negated
   * - Accumulator
     - 14 bits, starting at Q(0). Planes 0 to 14 are added and the sign
       plane is subtracted, each sum shifted right by one with the bit that
       leaves kept, so NUM and DEN come out exact as 28-bit values
   * - Fraction
     - Restoring divider on 14-bit slices, two cycles per quotient bit,
       eleven bits of 2048 abs(NUM) / DEN, rounded to f in -1,024 to 1,024
   * - Result
     - FP_Q10 = 1,024 A + f, 22 bits signed. The record rounds it to FP_Q6

.. list-table::
   :header-rows: 1

   * - Operation
     - Width
     - Split
   * - Lag energy
     - 18 x 18 squares, 36-bit sum
     - Three 9 x 9 products per square, joined in the next stage by one
       25-bit add, then the sum in 18-bit halves with a registered carry
   * - Floor sum
     - 44 bits
     - Two 26-bit accumulators of 18-bit halves, joined once
   * - F x THR_FACTOR
     - 36 x 8 bits
     - Two 18 x 8 partial products, then one 26-bit add
   * - Compares with THR, the peak, THR_MIN and neighbours
     - 36 bits
     - 18-bit halves, flags registered, then combined
   * - e - THR and its magnitude
     - 37 bits, eight taps
     - 19-bit slices over two cycles each
   * - Largest used magnitude
     - 36 bits
     - OR of the magnitudes, whose bit length equals that of the largest
   * - Energy RAM word
     - 144 bits
     - Four 36-bit energies

The fp unit test measures the worst final pass at W = 1,024 as 404 cycles
from ``cor_done`` to ``fp_done``, and the worst placement as 81 cycles from
the last write-back row to ``fp_place_valid`` (test ``fp_unit``). The
placement skips the anchor search, because only L places the checker.

Span pass
^^^^^^^^^

When the job has SPAN_EN set and its final pass finds a path, fp reads the
CIR a second time (``mrm_fp_span``) and streams the class amplitudes of
the tested lags to the checker. Here P = 8 << SPACING samples, D is
ALIAS_DEPTH and F is the final leading edge. The tested lags are
l = F + k for k = -PRE_SPAN to CHK_SPAN, every one of them, including lags
that the checker will not test. For each tested lag the stream carries
2 D + 1 beats, m = -D to +D in that order, with the amplitude a[l + m P].

The amplitude is the one that the energy lanes form (CIR >> FP_SHIFT,
rounded half up and clamped to 18 bits) and e = a_i^2 + a_q^2. A class
lag outside 0 to W - 1 gives a beat with ``fp_span_inside`` low and a
zero amplitude. A tested lag outside the window gives 2 D + 1 such beats,
and its TAIL and slope are 0.

.. list-table::
   :header-rows: 1

   * - Result
     - Definition
   * - Class sum S(c)
     - Sum of e - FLOOR over every lag of residue c mod P with e > THR,
       43 bits signed
   * - TAIL[l]
     - S(l mod P) less the same sum over the inside class lags l + m P,
       |m| <= D. This equals the model's class tail
   * - Slope
     - (a_i[l + 1] - a_i[l - 1])^2 + (a_q[l + 1] - a_q[l - 1])^2, not
       shifted, 0 when l < 1 or l + 1 >= W

FLOOR and THR are the unit's full-width values. When THR is below FLOOR
(THR_FACTOR below 16 and THR_MIN below FLOOR) a term, and so a TAIL, can
be negative. The TAIL field then carries the low 42 bits of the two's
complement value, which the checker reads as a large unsigned number.

The scan starts as soon as the final pass has a path, five cycles after
its last word, and runs beside the edge search and the fit. The row reader
and the main energy lanes are reused at four lags a cycle. While the scan
runs, its energy words are kept from the energy RAM, the floor, the peak
tracker and the edge search. Every lane's term is formed in two stages
from split compares and 18-bit subtractions. The sums are kept as a 22-bit
low slice and a 21-bit high slice, added one stage apart with a registered
carry, in eight entries per lane. A class's first word writes its entry
instead of adding to it, so the sums need no clear.

The stream starts when the scan has finished and ``fp_done`` has come.
Every slot reads its row through the unit's own read port, one slot a
cycle. A PREV slot reads a[l - 1] for the first tested lag, and every
tested lag then has a NEXT slot for a[l + 1] and its 2 D + 1 beats. The
lag before each NEXT slot comes from the previous lag's centre beat, so
each lag needs one extra read. The slot's lane is selected from the
returned row and passes through a one-lane copy of the energy lanes.
Per-lag sums of the inside terms and TAIL are again split into 22-bit and
21-bit slices, and each square of the slope is joined from 9 x 9 products
with one 26-bit add. A slot's tag waits in a four-entry FIFO for its row,
so the stream does not depend on the read latency. The flags and
amplitudes of every beat go into a 20-entry FIFO, and TAIL and the slope
of each last beat into an 8-entry FIFO beside it. The slot pipeline cannot
stall, so room in both is counted when a slot issues. A beat's place comes
back 17 cycles after its issue at the earliest, which 20 entries cover at
a read latency of up to five cycles.

The scan reads rows only while the reader holds ``final_pass``. A
write-back row arrives only while the placement pass runs, so the span
pass never meets one. A job end (``seq_end``) or a new arm flushes the
three FIFOs and returns the pass to idle in the next cycle, and a request
issued in the cycle of the job end is still answered and dropped. The DMA
reads the CIR only after the job has ended, so the two never read
together. ``fp_busy`` covers the span pass, which keeps the next job from
being admitted while fp still reads.

.. list-table::
   :header-rows: 1

   * - Job (test ``fp_span``)
     - Last beat after ``fp_done``
     - Last beat after ``cor_done``
   * - W = 1,024, D = 8, PRE_SPAN = 10, CHK_SPAN = 4, P = 16 or 32
     - 499 cycles
     - 863 cycles
   * - W = 512, D = 8, PRE_SPAN = 10, CHK_SPAN = 4, P = 8
     - 363 cycles
     - 591 cycles
   * - W = 256, D = 0, PRE_SPAN = 0, CHK_SPAN = 0
     - 27 cycles
     - 187 cycles

The stream takes (PRE_SPAN + CHK_SPAN + 1)(2 D + 2) + 1 slots, 271 at the
largest fields, plus 16 cycles from the last issue to the last beat. At
W = 1,024 the scan runs from 292 to 578 cycles after ``cor_done`` and
``fp_done`` comes at 364, so the stream starts 214 cycles after
``fp_done``. At D = 0 the eight-entry FIFO slows the stream by about two
cycles. The test ``fp_span`` fails when the last beat comes more than 512
cycles after ``fp_done`` with the checker always ready.

Synthesized alone (``make synth DESIGN=mrm_fp``), ``mrm_fp_span`` takes
33,703 cells and 3,817 um2, of which the two beat FIFOs take 8,003 cells,
the one-lane energy copy 3,814 and the tag FIFO 502. Most of the rest is
the 128-to-1 lane selection of I and Q. Its worst setup slack before
placement is 437.9 ps, and the unit's worst stays 278.0 ps, in the floor.

mrm_chk
~~~~~~~

Parameter ``DELAY_EN`` (1 inline, 0 verify).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``seq_desc``, ``seq_arm``, ``seq_end``
     - in
     -
     -
   * - ``mf_`` bus, ``sch_k_*``
     - in
     -
     -
   * - ``fp_place_*``, ``fp_done``, ``fp_no_path``, ``fp_lag``
     - in
     -
     - Placement and final first path (inline)
   * - ``sch_jit_valid``, ``sch_jit_s1``, ``sch_jit_s2``
     - in
     - 1, 31, 45
     - Residual sums S1 and S2 of the span check (inline)
   * - ``fp_thr_full``
     - in
     - 36
     - THR at full width, valid from ``fp_done`` (inline)
   * - ``fp_span_*``
     - in, ``fp_span_ready`` out
     -
     - Class amplitude stream of the first path's span pass (inline)
   * - ``chk_done``
     - out
     - 1
     - Pulse, metrics and verdict final
   * - ``chk_overrun``
     - out
     - 1
     - Pulse, checker window overrun or late event
   * - ``chk_reason``
     - out
     - 6
     - Reason bits 5:0
   * - ``chk_base``, ``chk_n``, ``chk_e_fp``, ``chk_early``, ``chk_agree``, ``chk_disp``, ``chk_cnt``, ``chk_t_i``, ``chk_t_q``
     - out
     - 11, 16, 32, 32, 7, 7, 16, 26, 26
     - Record fields, stable from ``chk_done`` to the next arm
   * - ``chk_span_reason``
     - out
     - 3
     - REASON bits 9:7 (SPAN, PRE, WEAK), stable like the record fields
   * - ``chk_span_beats``
     - out
     - 5
     - Span metrics beats, PRE_SPAN + CHK_SPAN + 2 when the span check ran,
       else 0
   * - ``dma_met_req``, ``dma_met_idx``
     - in
     - 1, 8
     - Metrics beat request; indices 128 to 143 read span beat i - 128
   * - ``chk_met_valid``, ``chk_met_data``
     - out
     - 1, 64
     - The metrics beat in its memory format, two cycles after the request

The checker registers ``seq_desc`` at its input in every cycle (``desc_q``)
and takes every descriptor field from that copy, so in a unit layout the
port's input budget ends at a flop. The sequencer holds the descriptor
from the key request, which comes at least one cycle before ``seq_arm``
rises, so the copy is already the job's own in the job-start cycle and the
checker's outputs do not change. The bound assertion ``a_desc_current``
checks that the copy equals ``seq_desc`` from the job start to the job's
end. Each field is first used as follows:

.. list-table::
   :header-rows: 1

   * - Fields
     - First use after the job start
   * - PLACE, PLACE_LAG, PRE_OFFSET
     - In the job-start cycle, to load the base
   * - WINDOW
     - At ``fp_place_valid`` with PLACE = 1, to clamp the placed base
   * - OVR_THR
     - In the lanes, for the pulse energies of the first task
   * - EARLY_SPAN, COH_THR, E_FLOOR, E_NOISE, PHA_TOL, PHA_MIN, DISP_HI,
       DISP_LO, DISP_MAX, EARLY_THR, OVR_MAX
     - In the evaluation after the last task, where the verify build also
       takes PLACE_LAG as the first-path lag
   * - SPACING, ALIAS_DEPTH
     - At the job start, in the polarity sums (inline)
   * - SPAN_EN, UEX_REL, COH_MIN, NARROW_MIN, UEX_THR, PRE_SCALE
     - From the evaluation's start, to form N^2, N REL and the limits
   * - The other span fields and FP_SHIFT
     - After the evaluation, in the span check and the alias engine

With SPAN_EN set, the span check runs after the evaluation (section
``mrm_chk_span``). ``chk_done`` then waits for it, and it is not raised
for the evaluation alone. The span check takes the lanes' lag read port
from the evaluation once the evaluation is done, so the two never read at
once. When the evaluation reports OUTSIDE or the job found no path, the
span check does not run, and in the inline build the first path's span
stream is then taken and dropped. When F - B + CHK_SPAN is above 63, the
span check reports OUTSIDE alone: ``chk_reason`` is then OUTSIDE, the
metric outputs (``chk_e_fp`` to ``chk_t_q``) are zero, and
``chk_span_reason`` and ``chk_span_beats`` are zero, as in the model's
``run_frame``.

mrm_chk_pairs
~~~~~~~~~~~~~

This unit keeps the polarity sums of the span check's alias predictor
(see the user guide, Checking the span after the first path). The
checker's span path instantiates it in the inline build. While the
pulses stream, it counts over the checked pulses p:

* the sequence correlation C(d), the sum of s(p) s(p - d) for d = -16 to 16,
  and
* the pair sums R[j, k], the sum of s(p - m_j) s(p - m_k) for the offsets
  -8 to -1 and 1 to 8, with j <= k (136 sums).

A partner p - d counts only when its position is exactly d P samples from
t_p, with P = 8 << SPACING, so pairs across a segment gap or a slip are
left out as in ``core.alias_pairs`` and ``core.sequence_correlation``.
ALIAS_DEPTH (D) is taken at the job start, and the sums beyond it
(|d| > 2 D, |m| > D) stay zero. A value above 8 acts as 8.

The unit is meant to see every event as the checker loads or drops it
from its event register (``event_take`` with ``event_q``), checked or not,
because an unchecked pulse can still be a partner. It subtracts p P from
each position, and two pulses are exact partners when these excesses are
equal, which one 20-bit compare decides at any distance. A pulse entering
the history is compared with the 16 before it and keeps one exact flag for
each. It is summed once it reaches the anchor slot 16 entries later, when
the flags of its later partners are known too. After the event with LAST,
16 empty entries are shifted in so that the last pulses reach the anchor.

The 169 counters share 43 adders. An anchor's terms are held for four
cycles, and in phase k adder u steps counter 4 u + k. This relies on the
checker, which loads a checked event at most once every four cycles (one
task for each of its four lag groups), and on the checked pulses ending the
frame, so that a checked pulse reaches the anchor only when a checked event
arrives. Unchecked events can come every cycle. The empty entries of the
drain step once every four cycles. Note that two ``sch_k`` transfers of
checked events can come in adjacent cycles, so the unit must not be fed
from the ``sch_k`` handshake.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``job_start``
     - in
     - 1
     - Pulse, clears every sum and takes ``spacing`` and ``alias_depth``
   * - ``job_end``
     - in
     - 1
     - Pulse, drops the history and the events in flight and clears every
       sum
   * - ``spacing``, ``alias_depth``
     - in
     - 2, 4
     - SPACING and ALIAS_DEPTH of the job
   * - ``in_valid``, ``in_event``
     - in
     - 1, 52
     - An event that the checker loads or drops. POS, NEG, CHECKED and
       LAST are used. Checked events must be at least four cycles apart.
   * - ``done``
     - out
     - 1
     - Level, sums final, until the next job start, job end or reset
   * - ``corr_sums``
     - out
     - 33 x 16
     - C(d) at bits (d + 16) x 16, for d = -16 to 16, with C(0) = N
   * - ``pair_sums``
     - out
     - 136 x 16
     - R of slots a <= b at bits (16 a - a (a - 1) / 2 + b - a) x 16,
       where the offset m has slot m + 8 for m < 0 and m + 7 for m > 0

Each sum is a 16-bit two's complement counter that moves by -1, 0 or +1
per checked pulse, so its magnitude never exceeds N (at most 16,384). The
unit's sizes and widths are in ``rtl/include/mrm_span_defs.vh``, apart
from ``mrm_defs.vh``, so that the other units' files are unchanged.

``done`` rises 72 cycles after the cycle of the last event, which covers
two input stages, the history entry, 16 drain steps of four cycles, the
term load and the four counter phases. The history and every sum are
cleared at a job end (the sequencer's ``seq_end``, which a zeroize and an
abort also raise) as well as at a job start, so no polarity and no sum
outlives its job. The alias engine must therefore finish with the sums
before the job ends, which it does because the record waits for the span
check.

The bound checker ``mrm_chk_pairs_checker`` asserts that no event comes
outside a job or after LAST, that no unchecked event follows a checked one,
that checked events are at least four cycles apart and no anchor loads
while the counters still take the previous one, that at most 18 pulses wait
between the input and the anchor slot, that ``done`` comes within 72 cycles
of the last event and only once every pulse has been summed and no update
is in flight, that it holds until the job end, that C(0) then equals the
checked events taken, that every sum stays within plus or minus the checked
events taken since the job start and those within 16,384, that a job start
clears every sum, and that every read is answered in the next cycle.

.. list-table:: Synthesis of ``mrm_chk_pairs`` alone, slow corner, before placement
   :header-rows: 1

   * - Cells
     - Area (um2)
     - Flops
     - Worst setup slack (ps)
   * - 29,952
     - 3,804
     - 3,562
     - 613.4

The figures come from ``make synth DESIGN=mrm_chk_pairs
DESIGN_LIST=rtl/chk/mrm_chk_pairs.f SYNTH_DIR=build/synth_pairs`` on the
unit as it was then, with a read port (a 256-way multiplexer to a 16-bit
register) in place of the flat outputs; the worst path ran through that
multiplexer. The unit has not been synthesized alone since. A first
version with one adder per counter took 33,961 cells and 4,262 um2.

mrm_chk_span
~~~~~~~~~~~~

The span check tests the unexplained energy U of each tested lag F + k
against its limit, the strength of the first path (WEAK) and, in the
inline build, the width of the peak at F (NARROW). It computes exactly
what ``core.checker_span``, ``weak_first_path``, ``narrow_peak`` and
``span_beats`` compute, and the user guide (Checking the span after the
first path) gives the formulas. The tested lags run from k =
-min(PRE_SPAN, F - B) to CHK_SPAN. ``mrm_chk_span_path`` holds the unit
with, in the inline build, the polarity sums and the alias engine
(``mrm_chk_alias``). Its parameter ``ALIAS_EN`` is the checker's
``DELAY_EN``.

At the evaluation's start N is final, and the unit forms RECIP in 16
shift-and-subtract steps (``mrm_chk_recip``), N^2, N (UEX_REL + 16) and
the COH_MIN and NARROW_MIN limits 256 N E. In the inline build it forms
JITTER (``mrm_chk_jitter``) once RECIP is known and ``sch_jit_valid`` is
high, 21 cycles later, and the path starts the alias engine once RECIP
and the polarity sums are final.

When the evaluation is done, the unit reads T(F) and then issues one item
per cycle to its lag datapath (``mrm_chk_span_lag``). With NARROW_FRAC set
the first two items are the width test's Re(T(F - 1) conj T(F)) and
Re(T(F + 1) conj T(F)), left out where the neighbour is not a checker lag.
In the verify build the tested lags follow at one per cycle with ALIAS
and SLOPE zero. In the inline build each tested lag is issued in the cycle
that the alias engine gives its result. The engine gives a result for
every lag of the first path's stream, from k = -PRE_SPAN, and the unit
drops those of lags before B. The path lets the stream into the engine as
soon as the engine has started, and a 16-entry queue (``mrm_fifo``) holds
the results until the unit takes them, so the engine runs beside the
evaluation. One job gives at most 15 results, so the queue never refuses
one while the job runs (asserted by ``mrm_chk_span_path_checker``). A
result offered in the cycle of a job start or end meets the queue's flush
and is dropped.

The lag datapath takes one item per cycle and gives its fail bit and
margin 30 cycles later. Every product runs on the shared pipelined
multiplier ``mrm_chk_mul``, which ``mrm_chk_span_mul`` pads to a latency
of 7 cycles, and every add longer than 26 bits is sliced with
``mrm_chk_add`` (at most 23 bits per stage). U and LIMIT are formed at 90
bits. The widths of their terms keep |U| below 2^81 and LIMIT between 0
and 2^82, so both always fit their 84 bits (``mrm_chk_span_lag_checker``
asserts it), and only the timing term is tested against its width of 72
bits. A lag fails when the timing term is past its width, when the alias
engine flags its ALIAS or SLOPE as wide, or when U is above LIMIT. The
margin U - LIMIT is saturated to 64 bits for its metrics beat. After the
last item the unit waits for the results and takes 15 more cycles for the
weak and width compares, each a sliced subtract on held values.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``job_start``, ``abort``
     - in
     - 1
     - Job start and job end (``seq_end``). An abort stops the check at once;
       the results are cleared only at the next job start
   * - ``prepare``, ``count``
     - in
     - 1, 16
     - N is final (the evaluation's start)
   * - ``recip_valid``, ``recip``, ``count_len``
     - out
     - 1, 16, 5
     - RECIP of N and the bit length of N, held until the next job start
   * - ``go``, ``index``
     - in
     - 1, 6
     - Start at the first path, F - B
   * - ``busy``, ``lag_rd``
     - out
     - 1, 6
     - The unit holds the lanes' lag read port
   * - ``alias_ready``, ``alias_*``
     - out, in
     -
     - Alias engine results, taken only while ``alias_ready`` is high
   * - ``done``
     - out
     - 1
     - Pulse, results final
   * - ``outside``, ``reason``, ``beats``
     - out
     - 1, 3, 5
     - OUTSIDE rule, REASON bits 9:7 and the span beat count, stable from
       ``done`` to the next job start
   * - ``beat_rd``, ``beat_data``
     - in, out
     - 4, 64
     - Span metrics beat i: U - LIMIT of lag k = i - PRE_SPAN (the most
       negative value for a lag before B), then the first-path energy
       (the sidelobe-free energy inline, |T(F)|^2 in the verify build)

The EXPL values and the threshold are formed at 32 bits and the earlier
lags' threshold at 34 bits, which holds every value that validation
admits (an EXPL or UEX_THR shift of at most 21). The COH_MIN and
NARROW_MIN limits are exact for every field value.

The bound checker ``mrm_chk_span_checker`` asserts that an alias result is
offered only while the unit takes it, that items are issued only while the
unit holds the lag port, that every result has an item in flight, that
``done`` is a one-cycle pulse and comes within 50 cycles of the last lag,
that an abort or a job start returns the unit to idle at once, that the
results hold while the unit is idle, and that OUTSIDE comes with no reason
bit and no beat.

The unit tests (``chk_span_*`` and ``chk_span_verify_*`` in
``dv/tests.txt``) compare RECIP, JITTER, the reason bits and every beat
with the model over random lag results, ALIAS and SLOPE and over edge
cases: U at its limit and one unit either side, earlier lags cut at B,
every CHK_SPAN from 0 to 4 with every PRE_SPAN from 0 to 10, wide and
saturating terms, the OUTSIDE rule, the COH_MIN and SLF_FRAC boundaries,
the NARROW_FRAC boundary and residual spreads up to 2^29. In these tests
``done`` comes at most 118 cycles after ``go`` in the inline build, with
the alias results stalled at random, and at most 73 cycles in the verify
build. The checker tests ``chk_span_verify_jobs`` and
``chk_span_outside_jobs`` run whole jobs with SPAN_EN set and read the span
beats through the metrics port.

With the span check on in every frame that finds a path, the latency
sweeps give a worst verdict latency of 1,904 cycles in the inline build
(``top_latency_sweep``, spacing 8, W = 1,024, four segments, checker base
960, 16,384 pulses; 1,903 cycles in ``top_latency_sweep_fp``) and 270
cycles in the verify build (``top_verify_latency_sweep``), against the
specification's 2,048. In the inline build the alias engine's work after
the polarity sums are final sets the verdict at the largest checker base.

.. list-table:: Synthesis of ``mrm_chk`` at full size, inline, slow corner, before placement
   :header-rows: 1

   * - Part
     - Cells
     - Area (um2)
   * - Whole checker
     - 453,604
     - 76,200
   * - Span path, of which
     - 292,523
     - 44,307
   * - Alias engine
     - 152,981
     - 21,857
   * - Span unit (lag datapath 60,733 cells)
     - 85,233
     - 15,168
   * - Polarity sums
     - 25,644
     - 3,360
   * - Alias result queue
     - 17,162
     - 2,360

The figures come from ``make synth DESIGN=mrm_chk
SYNTH_DIR=build/synth_chk NUM_CORES=2``, which also gives a worst setup
slack of +540.3 ps, in the span path (+540.6 ps). Without the span check the checker
took 159,488 cells and 31,476 um2, so the span check nearly triples it.
The lag datapath takes one item per cycle although the alias engine gives
a result every few cycles at most, so sharing its multipliers over two or
more cycles per lag would save area at a small cost in latency.

Note that a lag whose ALIAS is past its 80 bits (the engine's
``out_wide``) fails as in the model, but its margin beat is formed from
the truncated ALIAS and so differs from the model's. The unit tests do not
compare those beats.

mrm_chk_mul and mrm_chk_dot
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These two pipelined arithmetic units serve the span check. ``mrm_chk_mul``
multiplies two operands, and ``mrm_chk_dot`` sums TERMS products plus an
addend, which is how the alias engine forms its sums of products and folds
a rounding constant into a product. Both accept new operands every cycle
and have no stall. Every partial product bit is formed from the registered
operands, bits of negative weight are inverted (Baugh-Wooley), and their
constants are summed into one row at elaboration. A tree of 3:2 carry-save
compressors takes the rows down to two, with a register after every six
levels, and ``mrm_chk_add`` adds the last two rows in slices of at most 24
bits, one slice per cycle. No stage holds a carry-propagate add wider than
24 bits.

.. list-table:: Parameters and ports
   :header-rows: 1

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``A_W``, ``B_W``
     - parameter
     -
     - Operand widths. The rows grow with ``B_W``, so ``b`` should be the
       narrower operand.
   * - ``SIGNED_A``, ``SIGNED_B``
     - parameter
     -
     - 1 for a two's complement operand, 0 for an unsigned one
   * - ``TERMS``, ``SUM_W``
     - parameter
     -
     - ``mrm_chk_dot`` only: products summed, and the sum width, at least
       ``A_W + B_W``. The sum is exact modulo 2^SUM_W.
   * - ``clk``
     - in
     - 1
     -
   * - ``rst_n``
     - in
     - 1
     - ``mrm_chk_mul`` only: clears the valid pipeline
   * - ``in_valid``, ``a``, ``b``
     - in
     - 1, ``A_W``, ``B_W``
     - ``mrm_chk_mul``: operands. ``mrm_chk_dot`` has no valid and takes
       ``TERMS`` operands of each width, term t at bits ``t A_W`` and
       ``t B_W``, and an ``addend`` of ``SUM_W`` bits.
   * - ``out_valid``, ``product``
     - out
     - 1, ``A_W + B_W``
     - ``mrm_chk_mul``: the exact product, ``mrm_mul_latency(A_W, B_W)``
       cycles after its operands. ``mrm_chk_dot`` gives ``sum`` after
       ``mrm_dot_latency(TERMS, B_W, SUM_W)`` cycles.

The latencies are constant functions of the widths in
``rtl/include/mrm_mul_defs.vh``, which you include in the module that
instantiates either unit. With L(r) the number of 3:2 levels that take r
rows down to two (17 rows take 6 levels, 274 rows take 13):

``mrm_mul_latency(A_W, B_W) = 1 + ceil(L(B_W + 1) / 6) + ceil((A_W + B_W) / 24)``

``mrm_dot_latency(TERMS, B_W, SUM_W) = 1 + ceil(L(TERMS B_W + 2) / 6) + ceil(SUM_W / 24)``

A 16 x 16 multiply takes 4 cycles, a 37 x 16 one 5 and a 72 x 16 one 6.
``mrm_chk_mul`` has no reset of its data pipeline, and its valid pipeline is
cleared by ``rst_n`` only, so a product in flight at a job end still comes
out and the user discards it.

The test ``chk_mul_random`` runs seven width pairs of ``mrm_chk_mul``
(16 x 16, 37 x 16 and 72 x 16 among them, every signedness) and four shapes
of ``mrm_chk_dot`` for 40,000 cycles with random valid gaps and two resets
in mid-traffic. The operands are random, and one in three is a corner (0,
all ones, the most negative value, the most positive value, 1). Every
result is compared at exactly the latency with the simulator's own wide
product.

.. list-table:: Synthesis of ``mrm_chk_mul`` alone, slow corner, before placement
   :header-rows: 1

   * - Widths
     - Cells
     - Area (um2)
     - Flops
     - Worst setup slack (ps)
     - Worst in the final adder (ps)
   * - 37 x 16, both signed
     - 3,462
     - 517.1
     - 371
     - 1,103.8
     - 1,500.6
   * - 72 x 16, A signed
     - 6,533
     - 991.8
     - 751
     - 1,103.8
     - 1,410.3

The figures come from ``make synth DESIGN=mrm_chk_mul
DESIGN_LIST=rtl/chk/mrm_chk_mul.f SYNTH_DIR=build/synth_mul37
VERILOG_TOP_PARAMS="A_W 37 B_W 16 SIGNED_A 1 SIGNED_B 1"`` and the same with
``A_W 72`` and ``SIGNED_B 0``. In both the worst path ends at the output
port, with 40% of the cycle budgeted outside the unit by the earlier SDC.
The last column is the worst endpoint inside ``mrm_chk_add`` from the synth
target's per-unit report.

mrm_chk_alias
~~~~~~~~~~~~~

The alias engine turns the class amplitudes of each tested lag into ALIAS,
the scaled slope and the sidelobe-free centre energy of the user guide's
section "Checking the span after the first path". It matches the model's
``inline_alias`` (through ``remove_sidelobes`` and ``class_alias``) bit for
bit. It is built and tested alone and is not yet instantiated in
``mrm_chk``.

The engine works on 17 class lags u = 0 to 16, which hold the offsets
m = u - 8, and uses only those with |m| <= D. Each lag passes through two
passes, and each pass takes one step per cycle for every class lag in
range and each channel, I first, so a lag takes 2 (2 D + 1) cycles in each
(34 at D = 8). The two passes work on different lags at the same time.

1. The beats of a lag are written into one of two amplitude buffers. TAIL,
   SLOPE and END go into a ring of eight lag entries that holds them until
   the lag's result.
2. The sidelobe pass takes one buffered lag. Step (c, u) forms
   s = sum over k of C(k - u) x_c(k) over the class lags inside (a 17-term
   dot product with C(0) forced to zero), G(u) from the products
   C(e) C(-e), and writes xh_c(u) into one of three holds. The products
   C(e) C(-e) for e = 1 to 16 are formed once per job by one 16 x 16
   multiplier in the 21 cycles after ``start``, and the first step waits
   for them.
3. The form pass starts on a hold once its I amplitudes are in, and its Q
   steps wait for the Q amplitudes. Step (c, u) sums R[u, k] xh_c(k) over
   the other class lags, weighs the sum by xh_c(u) and accumulates it in
   carry-save form. At the centre (u = 8) the step sums C(k - 8) xh_c(k)
   instead, which is S, and subtracts (S / N) S. The last step adds N TAIL
   and starts the centre energy.
4. The result is shifted left by 2 FP_SHIFT and written to the outputs.

Every ``v / N`` of the model is ``(v RECIP + 2^(13 + L)) >> (14 + L)``
with an arithmetic shift, and the engine forms it the same way, with the
rounding constant as the addend of the product. The gain's first scaling
of ``v << 24`` is formed as ``((v RECIP + a) << 9) >> (L - 1)``, where
a = 2^(L - 11) when 14 + L > 24 and 0 otherwise, which is the same value
without a 73-bit product.

.. list-table:: Ports
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     -
   * - ``start``
     - in
     - 1
     - Pulse. Drops any work in flight and takes the job values below,
       which must then be held until the next ``start``.
   * - ``abort``
     - in
     - 1
     - Pulse. Drops any work in flight. No result follows it, and
       ``in_ready`` stays low until the next ``start``.
   * - ``alias_depth``
     - in
     - 4
     - D. A value above 8 acts as 8.
   * - ``count``, ``recip``, ``count_len``
     - in
     - 16, 16, 5
     - N, RECIP of N and the bit length L of N
   * - ``fp_shift``
     - in
     - 4
     - FP_SHIFT
   * - ``corr_sums``
     - in
     - 33 x 16
     - C(d) at bits ``(d + 16) 16``, d = -16 to 16. C(0) is not used.
   * - ``pair_sums``
     - in
     - 136 x 16
     - R in the read address order of ``mrm_chk_pairs``
   * - ``in_valid``, ``in_ready``
     - in, out
     - 1
     - One class amplitude per beat, 2 D + 1 beats per tested lag
   * - ``in_first``, ``in_last``, ``in_end``
     - in
     - 1
     - m = -D, m = D, and with ``in_last`` the last tested lag
   * - ``in_inside``, ``in_x_i``, ``in_x_q``
     - in
     - 1, 18, 18
     - The class lag is inside the window, and its amplitude
   * - ``in_tail``, ``in_slope``
     - in
     - 42, 38
     - TAIL and the unshifted slope of the lag, with ``in_last``
   * - ``out_valid``, ``out_last``
     - out
     - 1
     - One result per lag, in stream order, and the lag with END
   * - ``out_alias``
     - out
     - 80
     - ALIAS << 2 FP_SHIFT, two's complement
   * - ``out_slope``
     - out
     - 58
     - SLOPE << 2 FP_SHIFT
   * - ``out_centre``
     - out
     - 56
     - (xh_i(0)^2 + xh_q(0)^2) << 2 FP_SHIFT of this lag
   * - ``out_wide``
     - out
     - 1
     - ALIAS does not fit 80 bits, or the slope or centre energy does not
       fit its field. The lag must fail.

``in_ready`` is low until the first ``start`` and after an ``abort``, and it
is low while both amplitude buffers are full or eight lags are held. Every
beat must be held with ``in_valid`` until it is taken. A result has no
ready and comes out for one cycle.

The terms are sized for |C(d)| <= N and |R[j, k]| <= N, which the polarity
sums always meet, and for any 16-bit RECIP. The widest is the accumulated
quadratic form, at most 2^59 in magnitude, which is kept in 62 bits. With
FP_SHIFT at most 10, as the validation rules require, the slope and centre
energy always fit. A larger FP_SHIFT can only raise ``out_wide``.

At D = 8 the engine takes one lag every 34 cycles. The sidelobe pass has a
latency of 25 cycles, the form pass 22, and the result register one more.
With a stream that offers a beat every cycle, ``chk_alias_timing`` measures
597 cycles from the first beat taken to the 15th result, which is
343 cycles after the last beat would have arrived at one beat a
cycle (255 cycles), against a budget of 350. Because the engine holds the
stream back, the last beat is in fact taken 117 cycles before the
last result.

The engine holds 45 multiplier arrays: a 17-term 18 x 16 dot product in
each pass, 9 single products from 16 x 16 to 46 x 16 and the two-term
18 x 18 centre energy. The gain sum over the class lags is a 17-term dot
product with 1-bit weights, which needs adders only.

The bound checker ``mrm_chk_alias_checker`` asserts that ``count_len`` is
the bit length of N at ``start`` and every polarity sum is within plus or
minus N, that no beat is taken without a job, that FIRST and LAST frame
every lag at 2 D + 1 beats, that a beat is held until taken, that no beat
enters a full buffer, that at most eight lags and three holds are in use,
that each pass starts only on a filled buffer or hold, that no result comes
with no lag held or in the cycle after ``start`` or ``abort``, and that a
held lag leaves within 400 cycles.

.. list-table:: Unit tests of the alias engine (``dv/units/chk_alias``)
   :header-rows: 1

   * - Test
     - Jobs
   * - ``chk_alias_random``, ``chk_alias_random_2``
     - Random D, N and FP_SHIFT, random C and R within plus or minus N,
       some lags cut by a window edge
   * - ``chk_alias_edges``
     - Every D from 0 to 8 with every lag cut by a window edge at either
       end, and one lag in four with an arbitrary inside mask
   * - ``chk_alias_clamp``
     - Amplitudes, TAIL and SLOPE at their limits, FP_SHIFT 10 and 11 to 15,
       where the terms outgrow their fields
   * - ``chk_alias_real``
     - C and R from real polarity sequences with a gap and a slip, and a
       random CIR, expected results from ``inline_alias``
   * - ``chk_alias_timing``
     - 15 lags at D = 8 with no stall, against the 350-cycle budget
   * - ``chk_alias_stall``
     - Stream with 30% to 90% idle cycles
   * - ``chk_alias_abort``
     - An abort at a random beat, then a job that must be exact
   * - ``chk_alias_back``
     - Jobs back to back, with 0 to 5 idle cycles between them
   * - ``chk_alias_reset``
     - A reset at a random beat, then a job that must be exact
   * - ``chk_alias_small``
     - N from 1 to 64 at every D, below the validation rule of N >= 16 D

The vector script ``alias_vectors.py`` takes every expected value from the
model (``remove_sidelobes``, ``class_alias``, ``per_pulse``,
``recip_field`` and, for ``chk_alias_real``, ``inline_alias``, which it
also checks against the first three).

.. list-table:: Synthesis of ``mrm_chk_alias`` alone, slow corner, before placement
   :header-rows: 1

   * - Cells
     - Area (um2)
     - Flops
     - Worst setup slack (ps)
   * - 150,318
     - 21,703
     - 17,511
     - 744.1

The figures come from ``make synth DESIGN=mrm_chk_alias
DESIGN_LIST=rtl/chk/mrm_chk_alias.f SYNTH_DIR=build/synth_alias3
NUM_CORES=2``, whose Yosys step took 11 minutes. The worst path runs from
the ``in_first`` port to an amplitude buffer, with 40% of the cycle
budgeted outside the unit by the earlier SDC. Inside the passes the worst
endpoint has 891.9 ps of slack in the sidelobe pass and 963.3 ps in the
form pass. The two 17-term dot products take 28,283 cells each, and 41,908
cells are the engine's own buffers, holds, windows and selects. The engine
is about two thirds of the area of the rest of the checker, so it is the
first place to look for area.

mrm_seq
~~~~~~~

The sequencer takes ``reg_desc`` (1024), ``reg_push`` and ``reg_abort``
from regs and reports ``seq_queue_count`` and ``seq_next_seq``. It drives
the job signals, ``seq_key_req``, and the record hand-off to the DMA:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``seq_rec_valid``, ``dma_rec_ready``, ``seq_rec_data``
     - out, in, out
     - 1, 1, 512
     - Record
   * - ``seq_rec_snap``, ``seq_rec_met``, ``seq_rec_window``
     - out
     - 1, 1, 11
     - Blocks to write after the record
   * - ``seq_rec_snap_addr``, ``seq_rec_met_addr``
     - out
     - 64
     -
   * - ``dma_src_busy``
     - in
     - 1
     - The DMA still reads a job's CIR or metrics
   * - ``dma_ring_free``
     - in
     - 1
     - A ring slot is free beyond the records already accepted
   * - ``seq_cnt_frames``, ``seq_cnt_ignored``, ``seq_cnt_in_job``, ``seq_cnt_missed``
     - out
     - 1
     - Counter pulses
   * - ``seq_irq_verdict``, ``seq_irq_missed``
     - out
     - 1
     - Interrupt pulses
   * - ``seq_armed``, ``seq_running``
     - out
     - 1
     - STATUS bits
   * - ``seq_slot_busy``, ``seq_slot``
     - out
     - 1, 3
     - Key slot of the job, from the cycle before the key request to the
       job's end, for the key-commit SLVERR
   * - ``mf_taps``
     - in
     - 128
     - MF shadow taps, read for the span check's reach rule
   * - ``chk_span_reason``, ``chk_span_beats``
     - in
     - 3, 5
     - REASON bits 9:7 and the span metrics beats, valid with ``chk_done``
   * - ``seq_rec_met_beats``
     - out
     - 5
     - Span beats of the record's metrics block, 0 unless status OK

The validator (``mrm_seq_validate``) takes two cycles. Its first stage
registers one flag per rule, and with SPAN_EN set it adds the span rules
and two pair sums of the checked segment lengths (segment 1 is left out
when PLACE is set). Its second stage adds the pair sums to N and fails an
inline job whose ALIAS_DEPTH is above N / 16, which needs only the bits of
N from 4 up. The verify build checks ALIAS_DEPTH, SLF_FRAC and NARROW_FRAC
for zero and COH_MIN for nonzero instead.

The reach rule needs the taps of the generation that the job will run on,
which is the one committed before its push. The shadow taps hold still
from a commit until the swap, so the sequencer samples their reach while
``mf_building`` is high and keeps the last value, which tap writes after
the swap cannot change. A push in the first cycle of a build takes the
reach from the taps directly, because the register has not caught up yet.
Each queue entry stores the flag beside its generations. ``seq_unit`` and
``seq_unit_verify`` push one descriptor per rule and boundary with the
verdict of the reference model (``dv/units/seq/span_cases.py``), write
taps that are not committed after every commit, and push in the first
cycle of a build.

The record former (``mrm_seq_record``) takes FP_Q10 from fp and RESID_Q10
from the scheduler and rounds to 1/64 sample only at the end, so TS_Q6 is
rounded once. It walks six steps per record, each with one add of at most
26 bits per path:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 1
     - FRAME_TS + STS_OFFSET on the low 24 bits, D = FP_Q10 - RESID_Q10
       (23 bits), and FP_Q10 + 8 and RESID_Q10 + 8 for the FP_Q6 and
       RESID_Q6 fields
   * - 2
     - The high 24 bits of the start sample with the carry, and D + 8
       shifted right by four
   * - 3 to 5
     - 64 (FRAME_TS + STS_OFFSET) plus the rounded D in 22, 22 and 20-bit
       slices with registered carries
   * - 6
     - Pack the record

``seq_end`` pulses at every job end, also for INVALID and KEY records and
for jobs aborted before arming, and ``seq_arm`` is low in that cycle.
Every ``ing_bind`` is a binding, because the tables swap on it. The
ingress binds while ``seq_arm`` is high and reports it one cycle later, so
an end request for an armed job without ``ing_bind`` in that cycle only
drops ``seq_arm``, and the job ends in the next cycle. An ``ing_bind`` that
arrives then, or with the end request, is taken, and the job ends as a
bound job with FRAME_TS, CNT_FRAMES and SAT_CNT. SAT_CNT is copied from
``ing_sat_count`` in the ``seq_end`` cycle, from which on the ingress adds
nothing to it or to ``ing_sat_inc``. A job
counts in ``seq_queue_count`` from its push until the DMA takes its record
(``seq_rec_valid`` and ``dma_rec_ready`` both high). A formed record can wait
for the DMA through a whole snapshot and metrics write-out, and its job
still counts while it waits.

mrm_dma
~~~~~~~

The DMA takes the record hand-off, ``reg_ring_base``, ``reg_ring_size``,
``reg_ring_rd`` and ``reg_ring_clear`` (a pulse with every RING_SIZE write,
in the cycle the new size appears), drives ``m_axi_*`` and ``dma_ring_wr``,
reads the CIR through ``dma_rd_*`` and ``cor_lane_*`` and the metrics
through ``dma_met_*``, and reports ``dma_irq_rec_written``, ``dma_irq_block_done``, ``dma_irq_err``
with ``dma_err_seq`` and ``dma_err_kind``, ``dma_busy``,
``dma_src_busy`` and ``dma_ring_free``. The free flag is registered, so in
each cycle it reflects the DMA's ring state of that cycle against
``reg_ring_rd`` of the cycle before, and it is low in the first cycle after
reset.

Snapshot beat l is read as lane l mod 128 of row l / 128, one request a
cycle. A CIR beat enters the beat FIFO five cycles after the fetch issues
it, and the fetch keeps up to eight beats in flight or queued, so the
snapshot still leaves at one beat a cycle while the AXI port takes it. The
DMA tests, whose correlator stub answers in one or three cycles
(``dma_full_lat1``, ``dma_full_lat3``, ``dma_small``), fail on any cycle in
which W is ready but the fetch has no beat for a snapshot that is still
being read.

The metrics block has 128 beats plus the span beats that the sequencer
hands over with the record (``seq_rec_met_beats``, at most 16), and its
trailer counts them all. ``dma_met_idx`` is 8 bits wide, so the checker
sees indices 128 to 143 for the span beats. The DMA tests draw the span
beat count of every metrics block from 0 to 16, and the bound checker
asserts the block length, the index range and an outstanding request for
every metrics answer.

``dma_irq_rec_written`` and ``dma_irq_block_done`` are high in the second
cycle after the write response that completes the record or trailer. They
are decoded from the block state, not registered, because the register
slave adds a stage and IRQ_STATUS must show them by the third cycle. RING_WR
advances at the edge that sets REC_WRITTEN, so software never sees
REC_WRITTEN before the ring index. ``dma_irq_err`` is registered and is high
in the cycle after the error response.

mrm_regs
~~~~~~~~

The register slave owns the AXI4-Lite port, the register map, the
interrupt logic and the counters, and drives the ``reg_*`` signals above.
It computes every SLVERR case from the status inputs (queue count, MF and
fp PENDING, key BUSY, the armed job's slot).

The slave itself (``mrm_regs``) holds the handshake, the write decode, the
staging and ring registers and the read mux. Two
modules take the accepted write from it. ``mrm_regs_commands`` turns it
into the push, abort, commit, table, key and ring-clear pulses one cycle
later, and holds a key word only for the cycle of its pulse. IRQ_STATUS,
IRQ_ENABLE, DMA_ERR_INFO and the six event counters sit in
``mrm_regs_events``, which takes the decoded IRQ_STATUS clear and
IRQ_ENABLE write from the slave and the event pulses from the other units.
Each counter (``mrm_regs_counter``) is split into two 16-bit halves, and
the upper half steps on a compare of the lower half, so no path holds a
32-bit add.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size at full scale
     - Implementation
   * - CIR banks
     - 8 banks of 8 x 832 bits (16 lanes of 52 bits a word)
     - RAM wrapper, 19 fakeregfile 32 x 46 macros a bank
   * - Correlator sample window
     - 128 banks, a few hundred samples
     - Flops
   * - Event buffer
     - 256 events of 52 bits
     - RAM wrapper
   * - Checker delay line
     - 1,280 samples of 24 bits
     - RAM wrapper, macros
   * - Checker sample window
     - 16 banks of 16 x 24 bits
     - RAM wrapper with ``FORCE_MACROS``, one fakeregfile 32 x 46 per bank
   * - Block-sum RAM
     - 256 x 640 bits
     - Single-port RAM wrapper, three 256 x 256 macros
   * - fp energy RAM
     - 256 x 144 bits (four 36-bit energies a word)
     - RAM wrapper, macros
   * - Job queue
     - 4 descriptors
     - Flops
   * - Key slots
     - 8 x 128 bits
     - Flops

Budgets
-------

No pipeline stage holds more than one add of 26 bits. Wider accumulators
(NCO phase, timestamp, position accumulator, 64-bit TS_Q6) are split into
slices with a registered carry. The correlator issues at most one task per
cycle, and W / 128 tasks per pulse never exceed the spacing in chips. The
first-path verdict must be final within 2,048 cycles of the last pulse's
nominal sample.

Physical design
---------------

The block is built with the stock OpenROAD flow for ASAP7 from one
configuration (``syn/pnr/config.mk``) and one SDC
(``syn/pnr/constraint.sdc``). The SDC has one clock of 2,003 ps on ``clk``
and budgets half of the cycle and 60 ps to the logic outside the block on
every input and output for setup, with a minimum delay of -20 ps on every
port for hold. Timing is signed off at the slow corner (WC, SS
libraries) and the fast corner (BC, FF libraries), for setup and hold at
both. The RAM wrappers keep arrays of up to 4,096 bits in flops and tile
larger ones from the platform's fakeram7 and fakeregfile macros. An
instance that sets the wrapper parameter ``FORCE_MACROS`` is tiled from
macros at any size. The limit, the macro tables and the choice of macro are
constant functions in ``rtl/include/mrm_ram_macros.vh``, which the wrappers,
the tiles and the event buffer include.

Synthesis
~~~~~~~~~

``make synth`` synthesizes ``mrm_inline`` at full size with the unit
hierarchy kept and times the netlist at the slow corner, data pins only,
because the reset nets have no buffer tree before placement.

.. list-table:: Full-size synthesis of ``mrm_inline`` (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Worst setup slack (ps)
   * - ``mrm_ingress``
     - 3,455
     - 540
     - 766
     - 0
     - 1,147.2
   * - ``mrm_derot``
     - 7,437
     - 1,004
     - 710
     - 0
     - 947.4
   * - ``mrm_regs``
     - 9,292
     - 1,247
     - 1,484
     - 0
     - 996.7
   * - ``mrm_sched``
     - 11,485
     - 2,109
     - 1,577
     - 2
     - 992.0
   * - ``mrm_dma``
     - 25,948
     - 2,907
     - 2,333
     - 0
     - 863.2
   * - ``mrm_seq``
     - 29,951
     - 4,282
     - 6,010
     - 0
     - 1,289.0
   * - ``mrm_stsgen``
     - 31,870
     - 3,987
     - 3,209
     - 0
     - 1,051.8
   * - ``mrm_mf``
     - 49,859
     - 6,763
     - 5,940
     - 0
     - 1,193.7
   * - ``mrm_fp``
     - 84,678
     - 13,517
     - 12,070
     - 6
     - 590.3
   * - ``mrm_chk``
     - 191,539
     - 34,551
     - 22,374
     - 8
     - 555.4
   * - ``mrm_corr``
     - 310,316
     - 54,041
     - 41,308
     - 152
     - 450.9
   * - ``mrm_inline``
     - 995,779
     - 147,928
     - 144,279
     - 16
     - 516.3

The cell counts include every submodule and the area includes the macros.
The reset synchronizer and the top hold six more cells. The ``mrm_corr``
row comes from ``make synth DESIGN=mrm_corr`` after its CIR banks moved to
RAM macros (see below), with the SDC's port budgets on the unit's own
ports. The other rows and the ``mrm_inline`` row come from the inline run
before that move, in which ``mrm_corr`` had 550,259 cells, 77,021 um2,
87,804 flops and +516.3 ps. The slack is that
of the synthesized netlist at the slow corner before placement, so it has
no wire load. The macros are
13 fakeregfile 128 x 64 (event buffer, checker delay line, fp energy RAM
and fit templates) and three fakeram7 256 x 256 (block-sum RAM).

The table was measured before the checker's sample window moved to
macros. The RTL of commit 350082a, with both moves, synthesizes
(``make synth``) to 750,102 cells and 126,621 um2 with 186 macros, at
+360.1 ps worst setup slack before placement, and the verify build to
318,928 cells and 52,669 um2 with 23 macros, at +315.8 ps. The cells,
area and slack per unit of both builds are in the README. The checker alone, synthesized with ``make synth DESIGN=mrm_chk
SYNTH_DIR=build/synth_chk``, compares as follows:

.. list-table:: Full-size synthesis of ``mrm_chk`` alone (``make synth DESIGN=mrm_chk``)
   :header-rows: 1

   * - Sample window
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Worst setup slack (ps)
   * - Flop banks (commit 35fdea1)
     - 191,128
     - 34,481
     - 22,374
     - 8
     - 164.7
   * - One fakeregfile 32 x 46 per bank
     - 160,910
     - 31,582
     - 16,710
     - 24
     - 164.8
   * - Same, at the RTL before the descriptor register (commit 350082a)
     - 159,576
     - 31,441
     - 16,710
     - 24
     - 164.8
   * - Descriptor registered at the input
     - 159,488
     - 31,476
     - 16,889
     - 24
     - 433.6

Synthesized alone before the descriptor register, the checker's worst path
ran from the port ``seq_desc[611]`` (a COH_THR bit), which the earlier SDC
gave 40% of the period, into the coherence scale register in the evaluation
(+164.8 ps). The run of the whole inline build, where the port is an
internal net, gave 555.4 ps there. With the descriptor registered, every
path from ``seq_desc`` ends at ``desc_q`` with +1,185.4 ps or more, and the
COH_THR path starts at ``desc_q[611]`` with +832.8 ps. The register keeps
179 flops, one per bit of the fields that the checker uses. The move of the
sample window to macros had taken the window's own worst slack from 920.4
ps to 1,031.3 ps.

The worst path of that run (+433.6 ps) goes from ``running_q`` through
the sample window's read enable to its forward registers. In this mapping
one AND3x1 drives the enable's 144 loads with no buffer (1,012.6 ps). The
run before had a buffer on that net and gave the same path +1,031.3 ps.
Its RTL did not change, and placement buffers such nets. The worst path
between registers of the evaluation has +556.0 ps in both runs.

Three units are above 50,000 cells. Most of their cells hold or select
state that is written as many small arrays or as one wide register:

.. list-table::
   :header-rows: 1

   * - Unit
     - Where the cells go
   * - ``mrm_corr``
     - The eight CIR banks take 58,160 cells (7,270 each, with the
       wrapper's 832-bit write stage and forward register, their selects
       and 19 macros). The lane adders, sum selects and forward register
       take 74,133, the sample window with its 128-lane rotator 108,888
       and the task issue logic 69,070.
   * - ``mrm_chk``
     - The lane accumulators take 112,006 cells, with 8,960 flops for the
       64 lags, their adders and two 64-to-1 read ports. The evaluation
       datapath (ratios, block statistics, limits) takes 39,147, of which
       12,719 are adder cells. The 16 sample-window banks of 16 x 24 bits
       took 33,968 cells in flops. Each is now one fakeregfile 32 x 46, and
       with the wrappers' write and forwarding stages the banks take 3,792
       cells (``make synth DESIGN=mrm_chk``).
   * - ``mrm_fp``
     - The top of the unit holds 41,567 cells, of which the CIR row
       register takes 6,656 flops and about as many three-input mux cells
       for its load and shift. The energy lanes take 16,646, with 5,073
       adder cells, the search 9,546 and the fit 8,297.
   * - ``mrm_mf``
     - In the release run (56,737 cells) the four lanes, one per sample
       and rail, take 12,523 to 12,796 cells each for their table lookups
       with the lookup, pair and plane registers and the adder tree, the
       shared tables with their shadow set 4,636 and the top 1,736. The
       tables are small and the four lanes read them at many addresses in
       each cycle, so they stay in flops.

Storage and RAM macros
~~~~~~~~~~~~~~~~~~~~~~

Every array above 4,096 bits goes through a RAM wrapper to macros. The CIR
sums of ``mrm_corr`` are read and written at one row for all lanes in a
cycle, so each group of 16 lanes keeps them in one ``mrm_ram_1r1w`` of
8 words by 832 bits, in an ``mrm_corr_bank``. The wrapper tiles each
of the eight banks from 19 fakeregfile 32 x 46, 152 macros in all. Sixteen
lanes is the smallest group whose RAM is above the wrapper's limit, and it
keeps the write, read and forwarding selects inside the wrapper at
832 loads each. One RAM for all 128 lanes would take 145 macros but would
put 6,656 loads on each of these selects.

The read port carries the task read and the fp and DMA reads. Tasks and
fp read all eight banks, and a DMA read only the bank of its lane.
The macro read takes 218 ps from the clock, and the sum path from the macro
output through the wrapper's forward select, the lane's sum select and the
26-bit add ends in the wrapper's write stage in the same cycle. A task that
follows another on the same row takes its previous sum from the lanes'
forward register, because the RAM returns the old data when it is read at
the edge that writes it. A write one cycle older comes back through the
wrapper's forwarding. The ports of ``mrm_corr`` therefore behave as they
did with the flop banks, with the same latency, except that ``cor_rd_i``
and ``cor_rd_q`` are undefined outside ``cor_rd_valid`` (the flop banks
held the last row read). The contents are undefined after a reset, because
the wrapper can lose a write of the last cycle before the reset. The
correlator allows this, because the first task of a row ignores the bank.

Each bank registers its read and write controls in its
``mrm_corr_bank`` instance. Synthesis merges equal flops within a module,
so with the controls in ``mrm_corr_lanes`` the eight copies became one
flop that drove the write and read stages of every bank through one gate,
and ``make synth`` failed by 4.8 ns on that net.

At the sizes of the correlator's unit tests (4 and 8 lanes) and of its
proof (2 lanes) a bank holds at most 1,664 bits, which the wrapper keeps in
flops. Only ``corr_full`` and the top-level tests run the macro form.

.. list-table:: Full-size synthesis of ``mrm_corr`` alone (``make synth DESIGN=mrm_corr SYNTH_DIR=build/synth_corr NUM_CORES=2``)
   :header-rows: 1

   * - CIR storage
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Worst setup slack (ps)
   * - 128 flop banks (commit 35fdea1)
     - 547,020
     - 76,773
     - 87,804
     - 0
     - 391.7
   * - 8 RAM banks (commit 7d2c625)
     - 310,316
     - 54,041
     - 41,308
     - 152
     - 450.9
   * - 8 RAM banks, DMA lane select inside (commit 610d163)
     - 325,702
     - 55,341
     - 41,375
     - 152
     - 450.9

Both runs time the unit alone, so the earlier SDC's 40% input and output
budgets apply to the unit's ports. In both, the worst path is the same path
of the task issue logic, from ``mf_valid``, whose RTL did not change. The
lanes with their banks go from +516.3 ps to +906.6 ps and the sample window
from +683.8 ps to +699.8 ps. In the banks, the path from a macro read
through the add to the write stage has +995.3 ps, and the read enable,
which one gate drives to 25 loads at the wrapper's port, has +906.6 ps. The
area includes the macros without halos.

The DMA's 128-to-1 lane select and its register add 15,386 cells and
67 flops to the correlator, while the DMA loses 14,169 cells. The path
from a bank's read data through the select to the lane register has
+1,358.6 ps, and the unit's worst paths are those of the run before.
The per-bank read enables of DMA reads came after these runs and have not
been synthesized. Each adds a 3-bit compare of the registered
``dma_rd_lane`` in front of its bank's read-enable flop.

The 16 sample-window banks of ``mrm_chk`` (16 samples of 24 bits each)
read different rows in one cycle, so each bank sets the wrapper parameter
``FORCE_MACROS``, which tiles an array of any size from macros, and is one
fakeregfile 32 x 46. The 16 macros take 1,319 um2, about 3,400 um2 with
their halos, against 4,790 um2 of flop banks, and the checker went from
191,128 to 160,910 cells.

The other flop arrays are not worth a macro. The correlator's sample
window banks are two rows deep, the checker's lane accumulators are four
rows deep with reads at three pipeline stages and two random read ports,
and the fp row register is loaded whole in one cycle and shifted.

The checker's window keeps the read and write timing of its flop banks,
so every output of ``mrm_chk`` is unchanged. A task reads its 16 samples
in the cycle it issues, and the lanes get them two cycles later. The
wrapper holds each write for one cycle before the macro and forwards it to
a read of the same row in the next cycle, which the window needs because a
task can issue in the cycle after its last sample is written. The issue
compare comes late in the cycle, so the banks are read whenever a task is
pending (``task_pending``), and only the reads of an issued task carry a
valid to the lanes. The other reads can hit rows that the job has not
written yet, and their data is dropped. The macro read takes 218 ps from
the clock at the slow corner and feeds only the forwarding mux and the
lane rotation.

The macro contents are undefined after reset, and a bank still holds the
samples of earlier jobs. A task issues only once its last sample has been
written in the job and is dropped on an overrun, so every read that
reaches the lanes finds its rows written in the running job. The bound
checker ``mrm_chk_checker`` keeps a written flag per bank and row, cleared
at reset and at every job start, and asserts on every such read that its
rows are written (``a_window_read_written``) and that the banks were read
(``a_window_read_enabled``). Both run in the ``chk_`` unit tests and in
every top-level test, which bind all the checkers.

Read data of both RAM wrappers is valid only in the cycle after a read. If
you add a consumer, take the data in that cycle. In the checker, the window
passes its bank data on only with the read valid, the block statistics take
the block RAM data one cycle after each read, and the delay line and the
FIFO's RAM form read every cycle.

The read register of the flop form and the output latch of a macro both
hold the word through cycles without a read, which a consumer must not rely
on. In simulation both forms of both wrappers therefore poison their read
data in every cycle that does not follow a read (a write or an idle cycle).
They return the held word XORed with a mask that changes from cycle to
cycle and always inverts bit 0, so a consumer that samples late gets wrong
data in every test that builds the wrapper, whichever form the size
selects. The mask is a 32-bit counter stepped by an odd constant and mixed
by a multiply, repeated across the word. It is made in one module,
``mrm_ram_poison``, which takes the read enable and the held word. Both
forms of a wrapper drive one held word (``held_data``), which is the read
register in flops and the tile output in macros. In the macro form of
``mrm_ram_1r1w`` it is the output of the forwarding mux, so the forwarded
data of a read of the address being written is valid in the same cycle as
data from the tiles, and is poisoned after it in the same way.

Each wrapper has one ``mrm_ram_poison`` instance after its generate block,
under ``ifndef SYNTHESIS``, and otherwise drives its read data straight
from the held word. Yosys' ``read_slang`` defines SYNTHESIS by
default and the OpenROAD flow passes it, so ``make elab``, ``make synth``,
the layout runs, the proofs and the mutant equivalence proofs all see the
plain read path, and the synthesized netlist of a wrapper is the same as
without the poison. Verilator and slang do not define it, so ``make lint``
and every RTL simulation see the poison, except ``common_wrappers_synth``,
which defines SYNTHESIS to simulate the synthesized wrappers.

The two-port wrapper reports which reads it forwards. Only the event
buffer connects this output, and every other instance leaves it open.

.. list-table:: Extra output of ``mrm_ram_1r1w``
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``forward``
     - 1
     - High when the write of the cycle before went to ``rd_addr``, so a
       read in this cycle is answered from the write stage and leaves the
       macros unread. It does not depend on ``rd_en``, and it is always low
       in the flop form.

The bound checker ``mrm_ram_checker`` is bound to every ``mrm_ram_1r1w``
and ``mrm_ram_sp`` in every simulation. It mirrors the contents and asserts
the following:

* the data in the cycle after a read is that of the last write before the
  read edge, which is the old data when a write of the same edge collides
  (``a_read_data``);
* a read of the entry written one edge earlier returns that write, which in
  the two-port macro form is the forwarded pending write
  (``a_forward_pending``);
* ``forward`` is high only when the write of the edge before went to the
  read address (``a_forward_flag``);
* every write and read address is below DEPTH, so the row select of the
  tiles stays in range (``a_write_in_range``, ``a_read_in_range``).

An entry whose write a reset can drop is not checked until it is written
again. ``mrm_ram_tiles_checker`` adds that a single-port tiling never reads
and writes in one cycle and that the row held for a read exists. Neither
checker sees when a consumer samples the data. A late sample shows up
instead as wrong data in the consumer's own checks, through the poison.

``mrm_fifo`` wraps its pointers at DEPTH, so DEPTH need not be a power of
two. ``mrm_fifo_checker`` asserts that both pointers stay below DEPTH and
that their distance matches the count, and ``common_wrappers`` runs a
6-deep flop FIFO and a 96-deep RAM FIFO beside the power-of-two sizes.

Layout
~~~~~~

The whole inline build (750,102 cells) is far past the 60,000 cells that
one layout run routes in 18 GB, so every unit is laid out on its own from
the same configuration and SDC, with the unit as the top. A unit passes
when it is routed with no DRC error or antenna violation and has no
negative setup or hold slack at either corner. The slacks are read from
the routed database with the extracted parasitics of the finish step
(``syn/pnr/corners.tcl``).

The SDC times every port from the clock arrival at one of the unit's own
flops, the first by name (``-reference_pin``), because the flops that drive
and take a unit's ports sit in the neighbouring units on the same clock
tree. That arrival is zero while the clock is ideal and follows the built
tree at each corner once it is propagated.

Every input and output has a maximum delay of half the period, so the
output logic of one unit and the input logic of the next share one cycle.
For hold, a unit holds each output until the clock edge, which is the
earliest change that each input assumes, so a port driven straight from a
flop is repaired in the unit that drives it. Each port delay also carries a
margin for the skew between two units' trees and the wire between them,
60 ps for setup and 20 ps for hold, so the maximum delay is 1,061.5 ps and
the minimum -20 ps. A path that crosses a boundary gets the margin in both
units. The margin is not a clock uncertainty, because that would also
apply to every path inside the unit, whose skew the propagated clock
already gives. Hold is repaired before detailed routing with a margin of
40 ps (``HOLD_SLACK_MARGIN`` in ``syn/pnr/config.mk``), and of 10 ps for
``mrm_seq`` and ``mrm_dma`` (``PNR_HOLD_MARGIN_<unit>`` in the Makefile),
whose many input bits that go straight into flops would otherwise take
more hold buffers than the resizer allows. ``make synth`` times the ports
with the same SDC on ideal clocks. Because both sides of a boundary take
half the cycle, no unit output may depend on an input through logic
alone. ``mrm_chk``, which has not been laid out, breaks this rule with
``chk_done`` and ``chk_overrun``, which it gates with ``seq_end`` so that
nothing of an ended job leaves it in the end cycle.

.. list-table:: Unit layouts (``make pnr-units``, ``make pnr-table``) of the latest run of each unit
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2), utilization
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - DRC errors
     - Result
   * - ``mrm_ingress`` (RTL of 79396f8)
     - 4,616
     - 605, 42.8%
     - +173.5, +76.5
     - +596.3, +35.5
     - 0
     - Pass, peak memory 2.0 GB, power 0.80 and 1.28 mW, on 2 cores
   * - ``mrm_derot`` (RTL of 94bc699)
     - 8,550
     - 1,062, 39.1%
     - +19.8, +87.2
     - +510.8, +36.4
     - 0
     - Pass, peak memory 3.4 GB, power 7.11 and 11.90 mW, 23 min on
       3 cores. 974 hold buffers in clock tree synthesis. The worst setup
       path runs from the port ``seq_desc[239]`` into ``high0_s2``
   * - ``mrm_regs`` (RTL of 94bc699)
     - 13,216
     - 1,530, 42.2%
     - +157.9, +83.5
     - +561.1, +37.9
     - 0
     - Pass, peak memory 4.8 GB, power 2.14 and 3.39 mW, 1 h 27 min on
       3 cores. 644 hold buffers in clock tree synthesis. The worst setup
       path runs from the port ``seq_queue_count[2]`` into ``reg_desc``
   * - ``mrm_sched`` (RTL of 3bde3c5)
     - 16,440
     - 2,537, 39.1%
     - -1.8, +83.6
     - +502.1, +35.5
     - 0
     - Fails setup at WC with a setup repair margin of 20 ps
       (``SETUP_SLACK_MARGIN=20``), peak memory 5.0 GB, power 8.80 and
       10.70 mW, 31 min on 2 cores. The failing path runs from the port
       ``seq_desc[2]`` through about 900 ps of the pulse position logic
       into ``acc_low_q[24]``. Without the margin the same path failed by
       7.0 ps. The run before both (RTL of 9e88417) failed by 261.6 ps
       at WC and 194.3 ps at BC on ``seq_end`` through logic alone to the
       port ``sts_blk_ready``, which no longer depends on ``seq_end``
   * - ``mrm_dma`` (RTL of cbd3ddb)
     - 15,973
     - 1,963, 42.6%
     - +236.3, +34.4
     - +612.9, +7.9
     - 0
     - Pass with a hold margin of 10 ps, peak memory 4.5 GB, power 5.64
       and 9.05 mW, 1 h 41 min on 1 core. 1,903 hold buffers in clock
       tree synthesis. With the 40 ps margin the run stopped there at the
       resizer's buffer limit (2,815 buffers). The worst setup path runs
       from the port ``reg_ring_base[29]`` into ``slot_mid_q``
   * - ``mrm_stsgen`` (RTL of 9e88417)
     - 32,031
     - 3,916, 37.3%
     - +33.2, +85.2
     - +475.5, +32.0
     - 0
     - Pass, peak memory 10.1 GB, power 3.59 and 5.69 mW, 2 h on 3 cores.
       917 hold buffers in clock tree synthesis. The worst setup path runs
       from the port ``seq_desc[5]`` into slice 1 of the AES counter
   * - ``mrm_seq`` (RTL of 30307dd)
     - 43,406
     - 5,257, 42.6%
     - +173.0, +43.0
     - +544.4, +5.6
     - 0
     - Pass with a hold margin of 10 ps, peak memory 11.4 GB, power
       15.10 and 24.20 mW, on 2 cores. 3,704 hold buffers in clock tree
       synthesis. With the 40 ps margin the run stopped there at the
       resizer's buffer limit (7,934 buffers), because about 5,000 input
       bits go straight into the descriptor queue and the record
   * - ``mrm_mf``
     - 81,233 after synthesis
     - Not routed flat
     - Not routed flat
     - Not routed flat
     - Not routed flat
     - Stopped in synthesis, about 24 GB expected. Laid out with its four
       lanes as hard blocks instead (section "Hierarchical layout")
   * - ``mrm_fp``
     - 116,287 after synthesis
     - Not run
     - Not run
     - Not run
     - Not run
     - Not run, about 35 GB expected
   * - ``mrm_chk``
     - 160,615 after synthesis
     - Not run
     - Not run
     - Not run
     - Not run
     - Not run, about 48 GB expected
   * - ``mrm_corr`` at LANES 8
     - 28,495 after synthesis
     - Not run flat
     - Not run flat
     - Not run flat
     - Not run flat
     - Laid out with three hard blocks instead (section "Hierarchical
       layout")

Every routed row is on the present SDC, made on 1 to 3 cores beside other
layouts on a machine shared with other builds at a load of 10 to 45. The
RTL of each run is that of the present tree for its unit. An earlier SDC
gave every unit port a maximum delay of 40% of the period and minimum
delays of 5% (inputs) and 2% (outputs), with no margin for the skew
between trees, and the hierarchical layouts below were made on it. The cell
counts of routed units include tap cells, clock buffers and the buffers
that timing repair added. Power is the flow's estimate at its default
switching activity, not from a simulation. The expected memory of a unit
that was not run follows from the 60,000 cells per 18 GB above.

The ports are not timed against a virtual clock, because OpenSTA has no
per-corner clock latency. A latency for the neighbours' tree that fits WC
(250 ps) is about twice a unit's own tree at BC (about 120 ps), and hold
repair then delays every output by the difference, which stopped the
clock tree synthesis of ``mrm_regs`` at the resizer's buffer limit.

Detailed routing takes most of the runs of ``mrm_seq`` and ``mrm_stsgen``
and about 10 to 12 GB, so one such unit runs at a time beside the other
work on this machine. The first-path unit, the checker and the full-size
correlator (325,702 cells) cannot be routed flat in the 24 GB of one
machine. The correlator's unit tests use 4, 8 and 128 lanes only, so
LANES 8, WMAX 32, SWIN 32 and OPEN 16 is the largest tested size below
full size.

Run the layouts and print the table as follows:

.. code-block:: sh

   make pnr-units UNITS="mrm_derot mrm_regs" NUM_CORES=2
   make pnr-table UNITS="mrm_derot mrm_regs"

Each unit gets its own work folder under ``build/pnr/<unit>``, with the
flow log in ``flow.log`` and the flow's reports and logs beneath it.
``scripts/pnr_table.py`` fails on any report or section it cannot read,
and lists a unit whose run has not finished with the stage it reached and
the peak memory of its steps. ``make pnr`` runs the same flow on a whole
top (``DESIGN``, ``DESIGN_LIST``), with ``PNR_PARAMS`` for reduced sizes.

Hierarchical layout
~~~~~~~~~~~~~~~~~~~

The correlator and the first-path unit are too large to lay out flat in the
memory of one machine, so they are laid out with the flow's ``BLOCKS``
mechanism. Each block is a submodule that is laid out alone, routed and
reduced to an abstract (a LEF view and a timing model per corner). The
unit is then synthesized with these submodules as black boxes and laid out
with the blocks placed as macros. Run it as follows:

.. code-block:: sh

   make pnr-hier UNIT=mrm_corr PNR_PARAMS="LANES 8 WMAX 32 SWIN 32 OPEN 16" \
     NUM_CORES=2 PNR_BLOCK_JOBS=2

The unit's configuration is ``syn/pnr/hier/<unit>/config.mk``, which names
the blocks in ``BLOCKS``, and each block has its own
``syn/pnr/hier/<unit>/<block>/config.mk``. The settings that they share are
in ``syn/pnr/hier/unit.mk`` and ``syn/pnr/hier/block.mk``, and both start
from ``syn/pnr/config.mk``, so the corners, macros, utilization and hold
margin are those of the unit layouts. Every block and the unit share one
work folder, ``build/pnr-hier/<unit>``, in which the flow finds a block's
results under ``<unit>_<block>``. The table and the time and peak memory of
every step are printed at the end, and ``make pnr-hier`` fails unless every
block and the unit pass the same rules as a unit layout.

.. list-table:: Variables of ``make pnr-hier``
   :header-rows: 1

   * - Variable
     - Meaning
   * - ``UNIT``
     - Unit with a folder in ``syn/pnr/hier``
   * - ``PNR_PARAMS``
     - The unit's parameter overrides as ``NAME value``, full size when empty
   * - ``PNR_BLOCK_JOBS``
     - Blocks laid out at once, each on ``NUM_CORES / PNR_BLOCK_JOBS`` cores
   * - ``PNR_BLOCKS``
     - Blocks to lay out alone, without the unit
   * - ``PNR_UNIT_ONLY``
     - ``1`` lays out only the unit, on the abstracts that the blocks have
   * - ``PNR_HIER_DIR``
     - Folder of the work folders, ``build/pnr-hier`` by default

Synthesis of the unit replaces each block by its timing model, matched by
module name, so the parameters that the unit passes to a block are not
seen. Each block's ``config.mk`` therefore derives the block's parameters
from the unit's own, in the same way as the RTL does. If you change how
the RTL parameterizes a block, change its ``config.mk`` to match.

The unit is not read from the RTL. slang gives a black-box instance every
parameter of its module, localparams included, and Yosys rejects them
because the timing model has none. ``make pnr-hier`` therefore runs
``syn/pnr/hier/unit_glue.py`` first, which elaborates the unit with its
blocks as black boxes and writes the unit's own logic to
``build/pnr-hier/<unit>/glue/<unit>.v``, with the unit's parameters applied
and no parameters on the block instances. The unit's synthesis reads that
file (``syn/pnr/hier/unit.mk``). The script stops the run if a block
instance's parameters differ from those of its block's ``config.mk``. It also
maps the bitwise multiplexers and demultiplexers of the unit's own logic
to gates, because Yosys can write them only as instances of its internal
cells, which the flow's slang reader rejects. ``mrm_mf_tables`` has such
cells, and the first run of the ``mrm_mf`` unit stopped on them.

The flow writes one timing model per corner (``<block>_WC.lib`` and
``<block>_BC.lib``), and the unit reads each at its own corner. Synthesis
and the steps that read one library set read ``<block>_typ.lib``, which
``make pnr-hier`` copies from the slow model. A block brings its power grid
out on M5 (the platform's ``BLOCK_grid_strategy.tcl``), and the unit's grid
(``BLOCKS_grid_strategy.tcl``) lands its M6 straps on it. A block is
routed on M2 to M5 only, because its abstract obstructs every layer that
it uses, and a block with wires on M6 or M7 stops the unit's grid with
PDN-0006. The unit's core margin is 2 um, to hold that grid's M5 and M6
ring.

Over a block only M6 and M7 are free, and that is where most of the
unit's wires run, between block pins and from block pins to the unit's
ports. The unit is therefore placed at 20% utilization with a 10 um halo
around each block, global routing derates M6 and M7 by 5% instead of the
platform's 25% (``syn/pnr/hier/unit_fastroute.tcl``), and global routing
may end with overflow (``-allow_congestion``). The unit is then judged by
the DRC count of detailed routing, as every other layout is.

A block's ports are timed by ``syn/pnr/hier/block.sdc``. Its ports are
referenced to the clock arrival at the block's first flop by name, as in
the unit SDC. Like a unit, a block keeps half of the cycle and 60 ps for
the logic outside it on every input and output, with minimum delays of -20
ps. The unit itself is timed by the unit SDC, with the blocks' models in
place of their logic. The blocks in the tables below were laid out on the
earlier SDCs, which gave a unit 40% of the cycle and a block half of it
(the feed-through ports 45% and 42%), minimum delays of 5% on inputs and 2%
on outputs, and no margin for the skew between trees.

A path from a block input to a block output with no flop between would get
no time at all from these budgets, so such ports have budgets of their own,
set from the flops of the unit that drive and take them.

.. list-table:: Feed-through ports in ``syn/pnr/hier/block.sdc``
   :header-rows: 1

   * - Block
     - Port
     - Maximum delay outside, before the 60 ps margin
     - Reason
   * - ``mrm_corr_issue``
     - ``run`` (input)
     - 10%
     - Driven straight from the unit's ``run_q`` flop
   * - ``mrm_corr_issue``
     - ``ev_ready`` (output)
     - 55%
     - Leaves the unit as ``sch_c_ready``, which the unit SDC gives 50%
   * - ``mrm_mf_lane``
     - ``shift`` (input)
     - 52%
     - Not a feed-through, but driven straight from the unit's ``seq_desc``
       port, which the unit SDC gives 50%

Block split
^^^^^^^^^^^

The blocks were chosen from a full-size synthesis of each unit with its
hierarchy kept (the flow's ``synth`` step with ``SYNTH_HIERARCHICAL=1`` and
``SYNTH_MINIMUM_KEEP_SIZE=0``, RTL of commit 3cec069). A block should hold
at most about 50,000 cells, so that it routes in the memory of one machine.

.. list-table:: Blocks of ``mrm_corr`` at full size (324,715 cells, 152 macros)
   :header-rows: 1

   * - Submodule
     - Instances
     - Cells each
     - Macros each
     - Contents
   * - ``mrm_corr_issue``
     - 1
     - 68,911
     - 0
     - Task issue logic
   * - ``mrm_corr_lanes``
     - 1
     - 147,864
     - 152
     - Lane adders, sum selects and forward register (89,680) and the
       eight CIR banks
   * - ``mrm_corr_window``
     - 1
     - 107,868
     - 0
     - 128-lane rotator and read stages (67,548) and 128 window banks of
       315 cells
   * - ``mrm_corr_bank``
     - 8, inside ``mrm_corr_lanes``
     - 7,273
     - 19
     - One CIR bank of 16 lanes, its RAM wrapper and write stage

The correlator's blocks are ``mrm_corr_lanes``, ``mrm_corr_window`` and
``mrm_corr_issue``, and its own top keeps 72 cells. At the reduced size of
the ``corr_sweep`` test each block is small, and the lanes block is exactly
one CIR bank with its eight lanes. At full size none of the three meets the
50,000-cell limit. The repeated slice of one bank with its 16 lanes would
hold about 18,500 cells (7,273 for the bank and an eighth of the lanes'
89,680), but the RTL keeps the lane adders in ``mrm_corr_lanes`` outside
``mrm_corr_bank``, so the slice is not a module. The window's rotator and
the issue logic are single modules of 67,548 and 68,911 cells. A full-size
hierarchical layout of the correlator therefore needs the lanes moved into
a per-bank module and the rotator and issue logic split in the RTL. This
has not been done. ``mrm_corr_bank`` has a block configuration of its own
and runs alone (``PNR_BLOCKS=mrm_corr_bank``).

.. list-table:: Blocks of ``mrm_fp`` at full size (109,726 cells, 8 macros)
   :header-rows: 1

   * - Block
     - Cells
     - Contents
   * - ``mrm_fp_edge``
     - 34,374
     - Leading-edge detector with its two searches (9,302 and 9,258)
   * - ``mrm_fp_reader``
     - 30,515
     - CIR row reader
   * - ``mrm_fp_fit``
     - 14,324
     - Template fit with its divider (1,123)
   * - ``mrm_fp_energy``
     - 13,806
     - Energy lanes
   * - ``mrm_fp_peak``
     - 6,731
     - Peak search
   * - ``mrm_fp_floor``
     - 4,091
     - Noise floor

Every block of the first-path unit is below the limit. Its top keeps
5,885 cells with the template table and the energy RAM and their 8 macros.
The first-path configuration has not been run at any size. Note that the
unit's grid script connects macros on M5 and M6 only, while the RAM macros
have their power pins on M4, so a unit top that holds RAM macros of its
own may need a grid script of its own. The same holds inside a block that
holds RAM macros, such as ``mrm_corr_bank``. Neither was checked.

.. list-table:: Blocks of ``mrm_mf`` (full size, no parameters)
   :header-rows: 1

   * - Block
     - Instances
     - Cells each after synthesis
     - Contents
   * - ``mrm_mf_lane``
     - 4 (``lane_i0``, ``lane_q0``, ``lane_i1``, ``lane_q1``)
     - 13,119
     - Table lookups of the ten bit planes, their adder tree, rounding,
       shift and clamp

The matched filter's top keeps the tap tables with their shadow copies,
the sample window and the valid, start and index delay line. Every lane
reads the same active table words (``table_words``, 320 bits), so that
bus runs from the top to all four blocks.

Runs
^^^^

The correlator is laid out at the size of its ``corr_sweep`` test (LANES 8,
WMAX 32, SWIN 32 and OPEN 16) on two cores of a machine shared with other
layouts and simulations. The first round ran every block and stopped in the
unit's synthesis:

.. code-block:: sh

   make pnr-hier UNIT=mrm_corr PNR_PARAMS="LANES 8 WMAX 32 SWIN 32 OPEN 16" \
     NUM_CORES=2 PNR_BLOCK_JOBS=2

.. list-table:: Hierarchical layout of ``mrm_corr`` at LANES 8, blocks routed up to M7
   :header-rows: 1

   * - Design
     - RTL
     - Cells
     - Area (um2), utilization
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - DRC errors
     - Wall time, peak memory
   * - ``mrm_corr_window``
     - 3cec069
     - 6,713
     - 995, 36.9%
     - +358.1, +88.9
     - +683.4, +45.2
     - 0
     - 66 min on 1 core, 2.6 GB
   * - ``mrm_corr_lanes``
     - 3cec069
     - 17,056
     - 2,281, 37.4%
     - +296.1, +86.3
     - +675.8, +50.9
     - 0
     - 96 min on 1 core, 5.6 GB
   * - ``mrm_corr_issue``, feed-through budgets
     - a57615b
     - 9,958
     - 1,224, 36.5%
     - +177.8, +97.7
     - +624.6, +43.4
     - 0
     - 22 min on 2 cores, 3.5 GB

The window and lanes rows are those of the first round, on a machine with
a load of 20 to 40. Without its feed-through budgets, ``mrm_corr_issue``
failed setup by 70.6 ps at WC and 33.3 ps at BC in that round, on the path
from ``run`` to ``ev_ready``. Its row above is a second run with the
budgets, made with the flow steps of ``make pnr-hier`` started by hand and
read with ``scripts/pnr_table.py --hier mrm_corr --blocks-only
mrm_corr_issue``.

The unit was then run on these abstracts:

.. code-block:: sh

   make pnr-hier UNIT=mrm_corr PNR_PARAMS="LANES 8 WMAX 32 SWIN 32 OPEN 16" \
     NUM_CORES=2 PNR_UNIT_ONLY=1

Its netlist from ``unit_glue.py`` passed synthesis (67 cells besides the
three blocks), and the floorplan placed the three macros in a die of
196.4 um by 196.4 um. The grid step then stopped twice. The ring did not
fit in the default 1 um core margin (PDN-0351), which the 2 um margin
fixed. Next, the unit's M6 straps could not reach the M5 grid of
``u_issue`` (PDN-0006), because the abstract of a block routed up to M7
obstructs M6 and M7 over the whole block. The other two abstracts
obstruct M6 as well. The unit therefore stopped before placement, and no
timing of the unit has been reported.

Every block must be routed again on M2 to M5 (``MAX_ROUTING_LAYER`` in
``syn/pnr/hier/block.mk``) before the unit can run past its grid.
The window and the issue block were run again on that rule, each on one
core and both at once, with ``PNR_BLOCKS`` set to ``mrm_corr_window`` and
to ``mrm_corr_issue``:

.. code-block:: sh

   make pnr-hier UNIT=mrm_corr PNR_PARAMS="LANES 8 WMAX 32 SWIN 32 OPEN 16" \
     NUM_CORES=1 PNR_BLOCKS=mrm_corr_window

.. list-table:: Blocks of ``mrm_corr`` at LANES 8, routed up to M5
   :header-rows: 1

   * - Design
     - RTL
     - Cells
     - Area (um2), utilization
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - DRC errors
     - Wall time, peak memory
   * - ``mrm_corr_window``
     - 7e71463
     - 6,709
     - 996, 36.9%
     - +412.1, +89.4
     - +729.3, +43.3
     - 0
     - 22 min on 1 core, 2.6 GB
   * - ``mrm_corr_issue``
     - a57615b
     - 9,956
     - 1,222, 36.5%
     - +184.7, +97.8
     - +629.3, +43.4
     - 0
     - 33 min on 1 core, 3.2 GB
   * - ``mrm_corr_lanes``
     - a8da2bf
     - 17,062
     - 2,281, 37.4%
     - +288.8, +83.5
     - +672.5, +50.9
     - 0
     - 37 min on 4 cores, 7.6 GB

The abstracts of all three obstruct M1 to M5 only. The lanes block was
run last, alone on 4 cores (``PNR_BLOCKS=mrm_corr_lanes NUM_CORES=4``),
with the abstracts of the other two copied from their runs above. Its
detailed routing took 27.5 of its 37 minutes and 7.6 GB.
The first round's window and lanes were synthesized from commit 3cec069.
Their RTL has changed since then only in the RAM wrappers, and a Yosys
equivalence check (``equiv_make`` and ``equiv_induct`` with ``SYNTHESIS``
defined) of each block at these parameters passed between that commit and
a57615b. The first round's wall times are the sums of the flow's step logs,
and the later ones are those of ``time`` on the whole command.

The CIR bank alone at full size (``make pnr-hier UNIT=mrm_corr
PNR_BLOCKS=mrm_corr_bank``, 7,269 cells and 19 fakeregfile 32 x 46 after
synthesis) stopped in clock tree synthesis. Hold repair found 834
endpoints below the 40 ps margin, nearly all of them data inputs of the
macros, whose library asks 50 ps of hold. The worst was 30.9 ps below the
margin, so every hold check was met without it. The resizer inserted
2,172 hold buffers and then stopped at its limit on added buffers
(RSZ-0060), as in the earlier ``mrm_regs`` run. Floorplan to clock tree
synthesis took 8 min and 0.5 GB.

The unit was then run on the three M5 abstracts, on 4 cores:

.. code-block:: sh

   make pnr-hier UNIT=mrm_corr PNR_PARAMS="LANES 8 WMAX 32 SWIN 32 OPEN 16" \
     NUM_CORES=4 PNR_UNIT_ONLY=1

Its power grid now passed. At 35% utilization with a 2 um halo the die was
196 um wide, clock tree synthesis met setup and added 12 hold buffers, and
global routing stopped with an overflow of 3,228 (GRT-0116), 2,099 of it
on M6. Nearly all of the overflowing cells lay over ``mrm_corr_lanes``,
whose 1,114 pins sit on all four edges, where only M6 runs horizontally
and M7 vertically. A second run at 20% utilization with a 10 um halo (die
of 258 um) still had overflow after 17 of the 30 rip-up iterations and was
stopped to save time. The platform's ``fastroute.tcl`` sets the routing
layer derating at floorplan, so ``ROUTING_LAYER_ADJUSTMENT`` has no effect
on ASAP7, and the unit now sources ``syn/pnr/hier/unit_fastroute.tcl``
instead. A third run, and a restart of its global routing from clock tree
synthesis, were stopped because they still had the platform's derating.

The fourth run has the settings of ``syn/pnr/hier/unit.mk`` as committed.
Clock tree synthesis added 2 hold buffers, and global routing ended with
no overflow after 10 rip-up iterations. Timing repair after global routing
added 230 buffers for slew and found no setup or hold violation. On the
estimated parasitics of that step, at WC only, the worst setup slack was
+248.8 ps (from the port ``mf_idx[4]`` into ``u_window``) and the worst
hold slack +49.4 ps (``task_row_s3`` to ``task_row_s4``). Detailed routing
reached 10% of its first pass with no violation after 7 minutes and was
then stopped at 11.8 GB resident, the limit that this machine allows a
layout run beside the other work. The router's own last figure was
6.6 GB, and ``make pnr-table`` reports 6.4 GB from the step logs. The
unit is therefore not routed, and no slack at BC or after extraction has
been reported. The die is 258 um wide and nearly all of it is block area.
The unit's own logic is 67 cells after synthesis and 8,472 after global
routing, most of them tap cells of the large die. A smaller die would need
the blocks' pins to face the unit's logic, so that the wires need not
cross the blocks, which means running the blocks again with pin
constraints. This has not been tried.

``mrm_mf`` is laid out with its four lanes as one block design at full
size:

.. code-block:: sh

   make pnr-hier UNIT=mrm_mf NUM_CORES=4

.. list-table:: Hierarchical layout of ``mrm_mf``
   :header-rows: 1

   * - Design
     - RTL
     - Cells
     - Area (um2), utilization
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - DRC errors
     - Wall time, peak memory
   * - ``mrm_mf_lane``
     - 47f4566
     - 13,590
     - 1,700, 35.8%
     - +293.0, +86.0
     - +675.3, +42.9
     - 0
     - 30 min on 4 cores, 5.1 GB
   * - ``mrm_mf`` with the four lanes as macros
     - 47f4566
     - 6,151 after synthesis, 19,825 after global routing
     - Die of 325 um, 20%
     - +300.2, +40.6 estimated after global routing
     - Not reported
     - Not routed
     - Stopped in detailed routing, see below

The lane's worst setup path runs from its ``window`` input through the
table select to a ``lookup_s1`` flop, and its worst hold path is between
two of its own adder stages. Its abstract is 71 um square with 512 pins on
M4 and M5.

The unit's first run stopped in synthesis, because its netlist held Yosys
bitwise multiplexer cells (see ``unit_glue.py`` above). The second run
placed the four lanes and passed its power grid. Clock tree synthesis met
setup and added 615 hold buffers for 400 endpoints (the worst between
the tap tables' shadow and active words). Global routing ended with no
overflow after 5 rip-up iterations and added 16 more hold buffers. On the
estimated parasitics of that step, at WC only, the worst setup slack was
+300.2 ps, from the port ``seq_desc[16]`` (the shift field) into
``lane_q1``, and the worst hold slack +40.6 ps, from the window register
``late_i[1]`` into ``lane_i1``. Detailed routing had started when the run
was stopped for lack of time, at 10% of its first pass with no violation
and 8.9 GB resident, and still growing. Most of the 19,825 cells after
global routing are tap cells of the 325 um die, which the 20% utilization
of ``syn/pnr/hier/unit.mk`` makes large. The matched filter has no RAM
macro of its own, so the unit's grid script is enough for it.
