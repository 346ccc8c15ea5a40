# Marmande-UWB

Marmande-UWB is a secure-ranging co-processor for UWB receivers. It
correlates an AES-keyed scrambled timestamp sequence (STS) of up to 16,384
pulses over up to 1,024 lags at two samples per 499.2 MHz clock, finds the
first path to 1/64 sample, checks per-pulse energy consistency at that path
to reject distance-reduction attacks, and writes one record per job to
memory.

```
 ADC ──> ingress ──> derot ──> mf ──┬──> corr ──rows──> fp ───┐ first path
                                    └──> delay ──> chk <───────┘
 key store ──> stsgen ──> sched ──> event buffer ──> corr, chk
 AXI4-Lite <──> regs <──> seq (queue, record) ──> dma ──> AXI4 write master
```

The block is written in Verilog-2005. The specification of everything you
see at the ports and registers is [doc/interface.rst](doc/interface.rst),
the units and their interfaces are in
[doc/architecture.rst](doc/architecture.rst), the verification plan is in
[doc/verification.rst](doc/verification.rst) and the design review is in
[doc/design_review.rst](doc/design_review.rst). Software sees the block
through [sw/mrm_regs.h](sw/mrm_regs.h).

## Features

Everything below is built and runs in the top-level tests of the inline
build unless the known-issues list says otherwise.

- Inline build `mrm_inline`: parallel ADC port with two complex 8-bit
  samples per cycle, 32-bit AXI4-Lite register slave, 64-bit AXI4 write
  master, level interrupt.
- Sample path: per-frame DC removal and saturation count, 48-bit sample
  timestamp, edge-detected frame start with an earliest-binding time, sliced
  32-bit NCO and table rotator, 16-tap matched filter in RAM-based
  distributed arithmetic with shadow tables and generations.
- Keystream: eight write-only key slots, 129-bit high-water range check,
  iterative AES-128 in counter mode, zeroization of one or all slots.
- Scheduler: pulse spacing of 4, 8 or 16 chips, one to four segments of 64
  to 4,096 pulses with gaps, timing drift up to the 40 ppm limit with slips,
  residual-mean timestamp correction, 256-event buffer with two readers.
- Correlator: 128 sign-add lanes over 128 CIR banks, row tasks that start as
  samples arrive, 26-bit complex sums, windows of 256 to 1,024 lags.
- First path: noise floor, threshold with an absolute minimum, peak,
  search-back, template fit in distributed arithmetic to 1/64 sample.
- Checker: 64 candidate lags placed by register or by segment 1, coherence,
  block phase agreement, block energy dispersion, early-lag energy and
  over-energy count against per-job thresholds.
- Job queue of four descriptors, one record per job in order, abort, CIR
  snapshot and metrics block with trailers, record ring with write index.

The verify build (`mrm_verify`) is specified in doc/interface.rst but not
built.

## Running the checks

You need Verilator 5, Yosys with `read_slang`, slang, SymbiYosys and eqy,
Python 3 with NumPy and `cryptography`, and for layout
OpenROAD-flow-scripts in `$FLOW_HOME`. The model needs no SciPy, so it is
not installed. The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs lint, elaboration and every test of `dv/tests.txt`, and ends with a
line `N passed, M failed`. Other targets are `make formal`, `make coverage`,
`make mutants`, `make synth` and `make pnr`.

| Path | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, `inline.f` for the inline build |
| `rtl/include/mrm_defs.vh` | Shared widths, fields, codes and register offsets |
| `dv/model/` | Bit-exact Python reference model, channel and attack generator |
| `dv/tb/` | Top-level testbench of the inline build |
| `dv/units/` | Unit testbenches |
| `dv/checkers/` | Bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | Mutant table |
| `syn/` | Synthesis and layout configuration |
| `sw/` | Register header |

## Measured results

Each figure names the command that measured it. The requirement's targets
are given beside them.

| Measure | Result | Target | Measured by |
|---|---|---|---|
| Checks in CI (lint, elab, 63 tests, mutants) | 66 passed, 0 failed, 1 known issue (`model_rates`) | all pass | `make ci` (`.ci/run`) |
| Bit-exact frames against the model | 40 of 40 random frames, every record, snapshot and metrics word | 40 frames | test `top_random40` |
| Verdict latency, W = 1,024, snapshot on, AXI backpressure | 1,053 cycles from the last pulse | at most 2,048 | test `top_snap_w1024_bp` |
| Fixed-point timestamp within 1/64 sample of the floating-point model | 397 of 400 frames (99.25%), -10 to +5 dB per-pulse SNR | 99% | test `model_ts_accuracy` |
| False alarms, legitimate multipath frames, -15 to +5 dB | 3 of 2,000 (0.15%) | at most 1% | test `model_rates` |
| Detection, Cicada frames that moved the first path about 1 m | 43 of 43 (out of 2,000 attacked frames) | at least 99% | test `model_rates` |
| Detection, early-detect/late-commit frames that moved the first path about 1 m | 20 of 21 (95.2%, out of 2,000 attacked frames) | at least 99% | test `model_rates` |
| Formal proofs | 6 of 6 pass (depths in the table below) | all pass | `make formal` |
| Mutants (deliberate one-line faults, applied to copies) | 30 rows: 23 killed, 6 proved equivalent with eqy, 1 waived | every mutant killed or proved equivalent, at most two waived | `make mutants` |
| Correlator task choice and lanes, LANES = 16, WMAX = 128, placed and repaired, slow corner | worst slack +113 ps, 0 violating endpoints | 2.003 ns clock | `syn/corr/place.sh` |
| Full-size synthesis, run on the RTL before the last correlator change | 958,498 cells, 144,000 um2; worst setup slack before placement -29.2 ns, on the unbuffered reset net | 2.003 ns at the slow corner | `make synth` |

The proofs run at reduced size and are bounded unless the table says
otherwise.

| Proof | Property | Size and depth |
|---|---|---|
| `mrm_corr_accum` | Every sample updates exactly the right CIR accumulator once | LANES = 2, WMAX = 8, BMC depth 24 |
| `mrm_stsgen_keystream` (range) | A reserved counter range starts at or above the slot's mark and never wraps | 2 key slots, 2 AES rounds, BMC depth 21 |
| `mrm_stsgen_keystream` (counter) | Block i encrypts SEED + i with i below the block count, in order, so no keystream block is used twice | 2 key slots, 2 AES rounds, BMC depth 28 |
| `mrm_stsgen_keystream` (isolation) | Two copies with different keys show identical non-keystream outputs, so no key or keystream bit reaches the bus | 2 key slots, k-induction depth 4, unbounded |
| `mrm_stsgen_zeroize` | Every covered slot, the staging words and the job state are zero from the cycle after the command | 8 slots, BMC depth 24 |
| `mrm_mf_swap` | The MF tables swap only at the binding of a job that needs the new generation | BMC depth 30 |
| `mrm_seq_order` | Every job yields one record, in push order, within a bound | BMC depth 40 |
| `mrm_fifo` | Shared FIFO handshakes | BMC depth 24 |

Each proved property is also a concurrent assertion in a bound `mrm_`
checker that runs in every simulation.

The same `make synth` run gives the area of each unit in um2, macros
included: corr 74,400, chk 34,000, fp 13,300, mf 6,740, stsgen 3,850, seq
3,610, dma 2,910, sched 2,100, regs 1,250, derot 1,000 and ingress 540.

The sizes of the units, in lines of RTL without blank and comment lines,
are: ingress 637, derot 490, mf 484, stsgen 1,010, sched 801, corr 793,
fp 1,672, chk 1,926, seq 785, regs 565, dma 707, top 669 and shared
wrappers 560.

## Known issues

- Detection of early-detect/late-commit frames is 95.2% against the 99%
  target (test `model_rates`, listed in `dv/known_issues.txt`). Threshold
  settings alone cannot tell a weak legitimate first path from an attack.
  A noise-corrected coherence test (a descriptor field E_NOISE subtracted
  from E before the compare) reached 135 of 137 on 10,000 frames in a
  prototype in `dv/model/rates.py`; it is not in the specification or the
  RTL. The rates were measured on one configuration only (spacing 8, 1,024
  pulses, W = 512).
- The correlator meets 2.003 ns only at a reduced size (LANES = 16,
  WMAX = 128, placed and repaired, worst slack +113 ps, `syn/corr/place.sh`).
  Its next worst path is the forwarding compare in the lane array, whose
  fanout is eight times larger at full size, so the margin may not hold
  there.
- Full-size timing is not met or not yet measured in a meaningful way.
  `make synth` times the netlist before placement, where the reset and
  other high-fanout nets have no buffers, so its slack is dominated by
  them: its worst path runs from the reset synchronizer through the DMA's
  ready gate into the sequencer. `make synth` was last run before the
  correlator's task choice was rebuilt, and `make pnr` has not been run.
- The verify build (`mrm_verify`, AXI4-Stream ingress with time tags) is
  specified but not built. Design-review rows R6, R12 and R14 and case S3
  are covered for the inline build only.
- CI runs `lint`, `elab`, `test` and the mutants. Every unit now runs at
  the top level, but `coverage` and `formal` are not yet in CI: the proofs
  take about 40 minutes, and line and branch coverage has not been
  measured.
- The checker's unit tests compare against a Python reference kept beside
  its testbench and written with the RTL, so they are not independent. The
  top-level tests compare the checker with the independent model.
- The attack case in which the attacker is active in segment 1 only, with
  previous-segment placement (S1 in doc/design_review.rst), is fixed in the
  specification and the RTL but not run as a scenario.
- At spacing 4, W = 512 and a checker base of 448, the checker reads pulse
  events about 224 pulses behind the correlator, which leaves 32 events of
  lead in the 256-event buffer.
- The DMA takes a record in the first cycle after reset by gating its ready
  with the synchronized reset, so that reset net also reaches one data
  path.
