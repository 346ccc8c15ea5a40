# Marmande-UWB

Marmande-UWB is a secure-ranging co-processor for UWB receivers. It
correlates an AES-keyed scrambled timestamp sequence (STS) of up to 16,384
pulses over up to 1,024 lags at two samples per 499.2 MHz clock, finds the
first path to 1/64 sample, checks per-pulse energy consistency at that path
to reject distance-reduction attacks, and writes one record per job to
memory. It comes as two builds from the same unit RTL: the inline build
with an ADC port, and the verify build, which takes time-tagged samples
over AXI4-Stream with the host modem's first-path candidate.

```
 inline:  ADC ──> ingress ──> derot ──> mf ──┬──> corr ──rows──> fp ───┐ first path
                                             └──> delay ──> chk <───────┘
 verify:  AXIS ──> ingress (stream) ──> derot ──> mf ──> chk <── PLACE_LAG
 both:    key store ──> stsgen ──> sched ──> event buffer ──> corr, chk
          AXI4-Lite <──> regs <──> seq (queue, record) ──> dma ──> AXI4 write master
```

The block is written in Verilog-2005. The specification of everything you
see at the ports and registers is [doc/interface.rst](doc/interface.rst),
the units and their interfaces are in
[doc/architecture.rst](doc/architecture.rst), the verification plan is in
[doc/verification.rst](doc/verification.rst), the design review is in
[doc/design_review.rst](doc/design_review.rst) and the host's threshold
policy is in [doc/user_guide.rst](doc/user_guide.rst). Software sees the
block through [sw/mrm_regs.h](sw/mrm_regs.h).

## Features

Everything below is built and runs in the top-level tests unless the
known-issues list says otherwise.

- Inline build `mrm_inline`: parallel ADC port with two complex 8-bit
  samples per cycle, 32-bit AXI4-Lite register slave, 64-bit AXI4 write
  master, level interrupt.
- Verify build `mrm_verify`: 64-bit AXI4-Stream sample port with time-tag
  beats, four samples a beat through an elastic buffer at the full
  998.4 MS/s, binding at EARLIEST, SAMPLE_GAP on tag jumps, early TLAST and
  late captures, the checker at the host's candidate lag, the same register
  map, queue, keystream and DMA. No correlator and no first-path search.
- Sample path: per-frame DC removal and saturation count, 48-bit sample
  timestamp, edge-detected frame start with an earliest-binding time, sliced
  32-bit NCO and table rotator, 16-tap matched filter in RAM-based
  distributed arithmetic with shadow tables and generations.
- Keystream: eight write-only key slots, 129-bit high-water range check,
  iterative AES-128 in counter mode, zeroization of one or all slots.
- Scheduler: pulse spacing of 4, 8 or 16 chips, one to four segments of 64
  to 4,096 pulses with gaps, timing drift up to the 40 ppm limit with slips,
  residual-mean timestamp correction, 256-event buffer with two readers.
- Correlator (inline): 128 sign-add lanes over 128 CIR banks, row tasks
  that start as samples arrive, 26-bit complex sums, windows of 256 to
  1,024 lags.
- First path (inline): noise floor, threshold with an absolute minimum,
  peak, search-back, template fit in distributed arithmetic to 1/64 sample.
- Checker: 64 candidate lags placed by register or by segment 1, rounded
  pulse energy, coherence and early-lag energy with an optional host noise
  correction (E_NOISE), block phase agreement, block energy dispersion and
  over-energy count against per-job thresholds.
- Job queue of four descriptors, one record per job in order, abort, CIR
  snapshot (inline) and metrics block with trailers, record ring with
  write index.

## Running the checks

You need Verilator 5, Yosys with `read_slang`, slang, SymbiYosys and eqy,
Python 3 with NumPy and `cryptography`, and for synthesis and layout
OpenROAD-flow-scripts in `$FLOW_HOME`. The requirement names SciPy for the
model, but the model needs none of it, so it is not installed. The test
command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs lint and elaboration of both builds, every test of
`dv/tests.txt` (unit tests, top-level tests of both builds, the mutants,
the proofs and the model's rate and timestamp measurements) and ends with
a line `N passed, M failed`. Tests listed in `dv/known_issues.txt` run and
are reported but do not fail the run. Other targets are `make formal`,
`make coverage`, `make mutants`, `make synth`, `make pnr`, and the long
measurements `make rates`, `make rates-full` and `make ts-full`.

| Path | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, `inline.f` and `verify.f` for the builds |
| `rtl/include/mrm_defs.vh` | Shared widths, fields, codes and register offsets |
| `dv/model/` | Bit-exact Python reference model with its verify mode, channel and attack generator, rate and timestamp measurements |
| `dv/tb/`, `dv/tb_verify/` | Top-level testbenches of the inline and verify builds |
| `dv/units/` | Unit testbenches |
| `dv/checkers/` | Bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | Mutant table (deliberate test bugs, applied to copies) |
| `syn/` | Synthesis, timing and layout configuration |
| `sw/` | Register header |

## Measured results

Each figure names the test or make target that measured it. The
requirement's targets are given beside them.

| Measure | Result | Target | Measured by |
|---|---|---|---|
| Checks in CI (lint and elab of both builds, the unit and top-level tests, the mutants and the proofs) | 106 passed, 0 failed, 2 known issues (`model_rates`, `model_ts_accuracy`), 20 min 27 s on 8 cores | all pass | `make ci` (`.ci/run` on a clean clone) |
| Bit-exact frames against the model, inline | 40 of 40 random frames, 8,919 words | 40 frames | test `top_random40` |
| Bit-exact frames against the model, verify | 40 of 40 random frames, 2,384 words | 40 frames | test `top_verify_random40` |
| Verdict latency, inline, worst of a sweep over spacing, segments, W, placement, checker base, snapshot and metrics with AXI backpressure | 1,356 cycles at spacing 16, W = 1,024, four segments, PLACE = 1, checker base 960 | at most 2,048 | test `top_latency_sweep` |
| Verdict latency, verify, worst of a sweep | 204 cycles at spacing 4, W = 512, checker base 448, 16,384 pulses | at most 2,048 | test `top_verify_latency_sweep` |
| Longest STS, 16,384 pulses at +40 and -40 ppm, slip at a gap | 6 of 6 configurations bit-exact (spacing 4 at W = 512, 8 and 16 at W = 1,024) | all | tests `top_long_*` |
| Heaviest legal load, one correlator task per cycle | no OVERRUN, correlator backlog 13 and 26 samples against bounds of 29 and 42 | no overrun | tests `top_heavy_s4_w512`, `top_heavy_s8_w1024` |
| Verify stream at full rate, 16,384 pulses | 33,027 span beats at one beat every two cycles, none stalled | no dropped sample | test `top_verify_full_rate` |
| False alarms, legitimate multipath frames, -15 to +5 dB, across configurations | 17 of 1,902 frames with a path (0.89%), 98 with no path counted apart | at most 1% | `make rates` (2,000 frames, seed set 12; CI runs 500) |
| Detection, Cicada frames that moved the first path 1 m or more | 1,680 of 2,000 (84.0%), 47,198 drawn | at least 99% | `make rates` |
| Detection, early-detect/late-commit frames that moved the first path 1 m or more | 479 of 2,000 (24.0%), 2,905 drawn | at least 99% | `make rates` |
| Same rates at up to 16,384 pulses, 200 frames of each kind | 1 false alarm in 197, Cicada 89.0%, early-detect/late-commit 18.5% | as above | `make rates-full FULL_FRAMES=200` |
| Fixed-point timestamp within 1/64 sample of the floating-point model, -10 to +5 dB, across configurations | 1,967 of 2,000 (98.35%), 98.94% over the frames with a path | 99% | test `model_ts_accuracy` |
| Same at up to 16,384 pulses | 1,973 of 2,000 (98.65%), 99.05% over the frames with a path | 99% | `make ts-full` |
| Formal proofs | 9 proofs in 16 tasks, all pass (depths below) | all pass | `make formal` |
| Mutants (deliberate one-line faults, applied to copies) | 38 rows, 8 of them added over the verify-only stream front end: 30 killed, 6 proved equivalent with eqy (5 proofs re-run on the current RTL; the re-run for m022 did not finish in 50 minutes, so its proof is from the RTL before the clean-up), 2 waived | every mutant killed or proved equivalent, at most two waived | `make mutants` |
| Line and branch coverage | partial run only: 94.9% of lines and 98.8% of branches over the 47 of 103 tests that finished, with no data for the two top files | 90% at sign-off | `make coverage` (stopped) |
| Full-size synthesis, inline | 995,779 cells, 148,000 um2, worst setup slack +516.3 ps before placement (data pins only) | 2.003 ns at the slow corner | `make synth` |
| Full-size synthesis, verify | 363,283 cells, 56,800 um2, worst setup slack +555.4 ps before placement | 2.003 ns at the slow corner | `make synth DESIGN=mrm_verify DESIGN_LIST=rtl/verify.f` |
| Correlator at LANES = 16, WMAX = 128, placed and repaired, slow corner | worst slack +604.6 ps, 0 violating endpoints, 74,240 cells | 2.003 ns | `syn/corr/place.sh` |

The rate and timestamp figures, the host policy that produced them, what
each check adds and where the targets are met are in the user guide. The
thresholds were chosen on seed set 11 and measured on seed set 12.

The worst setup slack of each unit from the same `make synth` run of the
inline build, in ps: corr +516.3, chk +555.4, fp +590.3, top +814.8, dma
+863.2, derot +947.4, sched +992.0, regs +996.7, stsgen +1,051.8, ingress
+1,147.2, mf +1,193.7, seq +1,289.0 and reset synchronizer +1,864.3. The
run was made on the RTL as it stands. The first run of the session, on the
RTL before the timing fixes, gave -29,787.5 ps (a DMA ready gated with the
synchronized reset, now a ready flop of its own) and -1,801.2 ps in the
correlator (bank controls fanning out to all 128 banks, now registered per
lane group).

The proofs run at reduced size. Each proved property is also a concurrent
assertion in a bound `mrm_` checker that runs in every simulation.

| Proof | Property | Size and depth |
|---|---|---|
| `mrm_corr_accum` | Every sample updates exactly the right CIR accumulator once | LANES = 2, WMAX = 8, BMC depth 20, six cycles past a whole frame |
| `mrm_stsgen_keystream` (range) | A reserved counter range starts at or above the slot's mark and never wraps | 2 key slots, 2 AES rounds, BMC depth 21 |
| `mrm_stsgen_keystream` (counter) | Block i encrypts SEED + i with i below the block count, in order, so no keystream block is used twice | 2 key slots, 2 AES rounds, BMC depth 28 |
| `mrm_stsgen_keystream` (isolation) | Two copies with different keys show identical non-keystream outputs, so no key or keystream bit reaches the bus | k-induction depth 4, unbounded |
| `mrm_stsgen_zeroize` | Every covered slot, the staging words and the job state are zero from the cycle after the command | 8 slots, BMC depth 24 |
| `mrm_mf_swap` | The MF tables swap only at the binding of a job that needs the new generation, taps hold while a set waits, a build ends within 16 cycles | k-induction depth 4, unbounded |
| `mrm_fp_swap` | The fp templates change only at a swap at a binding, the shadow templates hold while a set waits, a build ends within 130 cycles | k-induction depth 4, unbounded |
| `mrm_seq_desc` | The job descriptor and table generations that every unit reads hold from the key request until the job's record is taken | PDR, unbounded |
| `mrm_sched_evbuf` | The event buffer gives every event exactly once and in order to each of its two readers and never overwrites one a reader still needs | DEPTH = 8, k-induction depth 4, unbounded |
| `mrm_seq_order` | Every job yields one record, in push order, within a bound | BMC depth 40 |
| `mrm_fifo` | Shared FIFO handshakes | BMC depth 24 |

The sizes of the units, in lines of RTL without blank and comment lines,
are: ingress 1,297 (both front ends), derot 515, mf 541, stsgen 1,076,
sched 804, corr 863, fp 1,677, chk 2,061, seq 921, regs 684, dma 851, the
two tops 1,406 and shared wrappers 560.

## Known issues

- Detection misses the 99% target for both attacks: Cicada 84.0% and
  early-detect/late-commit 24.0% (`make rates`, test `model_rates`, listed
  in `dv/known_issues.txt`). False alarms (0.89%) meet the target overall
  but not for frames of fewer than 256 checked pulses (1.55%). Two attempts
  were made, a threshold search over every test with the noise correction
  on and off and a per-group policy, and neither comes near 99%, because
  the guessed head of a weak attack leaves less energy than the noise of
  the sums. The measured policy therefore leaves the noise correction off.
  The user guide gives the figures by attacker power, SNR and N.
- The fixed-point timestamp lands within 1/64 sample of the floating-point
  model in 98.35% of frames against 99% (test `model_ts_accuracy`, listed),
  and in 98.94% of the frames in which a model finds a path. A second
  attempt with host settings did not reach 99%.
- OVERRUN is not reached at the top level. No descriptor that passes
  validation can cause it, which the bound assertion `a_no_overrun` checks
  in every run, and the top-level tests do not force internal signals. The
  correlator's unit tests force it (`corr_sweep`, `corr_full`), the
  checker's unit test raises it (`chk_overrun`) and the sequencer's unit
  tests form its record.
- The scheduler's position property (positions follow the specification's
  accumulator, with a slip of at most one sample per pulse against the
  drifted step) is checked only by simulation assertions
  (`mrm_sched_pos_checker`, in `sched_unit` and the top-level tests). Its
  proof did not finish in the time given, bounded or inductive.
- Line and branch coverage was measured on part of the test list only:
  four inline top-level tests hit the per-test time limit under coverage
  on a loaded machine, so the run was stopped. A full run needs a longer
  `TEST_TIMEOUT`.
- Full-size timing is met only before placement. The full-size
  correlator (518,084 cells) went through global placement at a 3.1 GB
  peak, but its repair step did not finish, so it has no placed figure,
  and `make pnr` has not been run.
- The checker's unit tests compare against a Python reference kept beside
  its testbench and written with the RTL, so they are not independent. The
  top-level tests compare the checker with the independent model.
- Two mutants are waived, which is the limit: m015 and m036 each hang the
  simulation inside one time step, where no cycle watchdog can act.
