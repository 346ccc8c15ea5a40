# Marmande-UWB

Marmande-UWB is a secure-ranging co-processor for UWB receivers. It
correlates an AES-keyed scrambled timestamp sequence (STS) of up to 16,384
pulses over up to 1,024 lags at two samples per 499.2 MHz clock, finds the
first path to 1/64 sample, checks per-pulse energy consistency at that path
to reject distance-reduction attacks, and writes one record per job to
memory. It comes as two builds from the same unit RTL: the inline build
with an ADC port, and the verify build, which takes time-tagged samples
over AXI4-Stream with the host modem's first-path candidate.

This is version 1.0. The changes it brings are listed under
[Changes in 1.0](#changes-in-10). The layout that a release also needs is
not complete on the present SDC, as the known issues say.

```
 inline:  ADC ──> ingress ──┐                    ┌──> corr ──rows──> fp ──┐ first path
 verify:  AXIS ──> ingress ─┤                    │                         │
                            │  mrm_core: derot ──> mf ──┬──────────────────┘
                            │            key store ──> stsgen ──> sched ──> event buffer ──> corr, chk
                            │            mf ──> delay (inline) ──> chk <── first path or PLACE_LAG
                            └──────────> regs <──> seq (queue, record) ──> dma ──> AXI4 write master
```

The block is written in Verilog-2005. The specification of everything you
see at the ports and registers is [doc/interface.rst](doc/interface.rst),
the units and their interfaces are in
[doc/architecture.rst](doc/architecture.rst), the verification plan is in
[doc/verification.rst](doc/verification.rst), the design review is in
[doc/design_review.rst](doc/design_review.rst) and the host's settings for
the first path and the checks are in [doc/user_guide.rst](doc/user_guide.rst).
Software sees the block through [sw/mrm_regs.h](sw/mrm_regs.h).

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
- One shared core (`mrm_core`, `mrm_core_frame`) holds every unit that both
  builds use. The tops keep only their sample port and, in the inline
  build, the correlator and first path.
- Sample path: per-frame DC removal and saturation count, 48-bit sample
  timestamp, edge-detected frame start with an earliest-binding time, sliced
  32-bit NCO and table rotator, 16-tap matched filter in RAM-based
  distributed arithmetic with shadow tables and generations.
- Keystream: eight write-only key slots, 129-bit high-water range check,
  iterative AES-128 in counter mode, zeroization of one or all slots.
- Scheduler: pulse spacing of 4, 8 or 16 chips, one to four segments of 64
  to 4,096 pulses with gaps, timing drift up to the 40 ppm limit with slips,
  residual mean to 1/1024 sample for the timestamp, 256-event buffer with
  two readers.
- Correlator (inline): 128 sign-add lanes over eight CIR banks of 16
  lanes, each a two-port RAM of 152 register-file macros in all, row tasks
  that start as samples arrive, 26-bit complex sums, windows of 256 to
  1,024 lags. The first-path unit reads whole rows. A DMA read enables
  only the bank that holds its lane, and the correlator selects the lane
  and registers it.
- First path (inline): rounded 18-bit lag amplitudes and 36-bit energies,
  noise floor, threshold with an absolute minimum and a peak-relative term
  (PK_LOG2), peak, search-back, and a fit anchored on the first local
  maximum after the leading edge, in distributed arithmetic over signed
  inputs, to 1/1024 lag. The timestamp is rounded to 1/64 sample once.
- Checker: 64 candidate lags placed by register or by segment 1, rounded
  pulse energy, coherence and early-lag energy with an optional host noise
  correction (E_NOISE), block phase agreement, block energy dispersion and
  over-energy count against per-job thresholds. Its 16 sample-window banks
  sit in register-file macros.
- Span check (SPAN_EN): the energy that no legitimate cause explains at
  every lag from F - PRE_SPAN to F + CHK_SPAN, with an alias predictor
  (inline) built from the CIR's class amplitudes, the polarity pair and
  correlation sums of the checked pulses, the class tail past the alias
  depth and the pulses' timing spread, a sidelobe-free first-path test, a
  width test and a coherent-energy floor. It adds reason bits SPAN, PRE
  and WEAK and up to 16 metrics beats. In the verify build the host gives
  the alias, tail and timing terms through EXPL_k.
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

It runs every test of `dv/tests.txt` and ends with a line
`N passed, M failed`. Tests listed in `dv/known_issues.txt` run and are
reported but do not fail the run. The runner takes half of the cores that
`nproc` gives, and at least two, because the mutant run and the proofs
start their own workers beside it.

`make ci` deletes the Verilator build of a test once the test, every test
that shares its build folder and every test that waits for it (`after=`)
have ended, so the builds do not pile up on a small disk. A plain
`make test` keeps every build for debugging, and `make test REMOVE_BUILDS=1`
deletes them as CI does. A test names the build it leaves with a `build=`
word in `dv/tests.txt`, and the runner finds the object folder of a
`scripts/vsim.mk` build by itself. Unit tests (`QUICK=1`) compile their
model as one file without precompiled headers, so each of their builds
takes 5 to 30 MB instead of 150 to 185 MB. After a CI run, `build/` holds
these files:

| Path | Contents |
|---|---|
| `build/ci.log` | The output of `make ci` under `.ci/run` |
| `build/test/` | The log of every test |
| `build/mutants/` | The log of every mutant row and of each baseline test, and a `<id>.diff` of every row that was not killed |
| `build/model/vectors/`, `build/verify/vectors/`, `build/chk/`, `build/stsgen/` | Test vectors of the model and of the unit tests |
| `build/formal/`, `build/elab/` | Proof and elaboration folders |
| `build/ccache/` | The object cache of the tests, at most 256 MB (`CCACHE_MAXSIZE`) |

The mutant run applies each row to a fresh copy of the tree and deletes
the copy once its verdict is known. Its baseline copy builds each named
test once, and those objects fill the mutant run's own cache
(`build/mutants/ccache`, at most `MUTANT_CACHE_SIZE`, 1 GB by default),
from which every row copy reads the files that its fault leaves unchanged.
Under CI the mutant run deletes that cache when it ends. The runner prints
the free space of the build disk at the start and at the end, and
`.ci/run` prints `df -h` of it. A test that fails while the disk is full,
or cannot start for lack of space, fails with `THE DISK IS FULL` in its
reason, and the run ends with a list of such tests.

### What CI runs

CI must finish within an hour on a machine with two cores. The table
gives what `make ci` runs, what runs only through its own make target, and
the last figure of each. CPU times are user and system time as the test
runner counts them. The two-core CI run is the one in the first row of the
results table. The figures of the other rows were not measured again for
this table, and the results table gives each with the target and commit
that measured it.

| Check | In CI (`make ci`) | Only outside CI | Last figure |
|---|---|---|---|
| Lint and elaboration of both builds | tests `lint` and `elab` | `make lint` and `make elab` alone | pass, two-core CI run at f3d3e65 |
| Unit and top-level tests of both builds, directed and random, with the latency, bit-exact, long-STS, heavy-load and full-rate measurements | every test of `dv/tests.txt` | `make test` alone | 215 passed, 0 failed, 1 known issue (`model_span_cases`), the whole run 36.4 min and 72.5 CPU-minutes, two-core CI run at f3d3e65 |
| Proofs | test `formal`, every task at its stated depth | `make formal` alone | 29 tasks of 14 proofs pass, 18.4 CPU-minutes, two-core CI run at f3d3e65 |
| Mutants | test `mutants` (`make mutants MUTANT_CI=1`): the 30 sign-off rows m001 to m032, and every row of a unit whose RTL differs from the record `dv/mutants/last_run.tsv` | `make mutants`: the whole table, which writes that record | CI: the 30 sign-off rows of 545, no unit differing from the record, 23 killed, 6 equivalent, 1 waived, 12.9 CPU-minutes, two-core CI run at f3d3e65. Whole table: the results table below |
| Check rates | tests `model_rates` (the span check) and `model_rates_no_span` (the checks at F alone), regression checks of 500 legitimate frames and 500 frames of each target attack against the misses and false alarms of the committed model | `make rates` (2,000 frames, decides the targets), `make rates-full` (up to 16,384 pulses, not run on the span check) | results table below |
| Timestamp accuracy | tests `model_ts_accuracy`, `model_ts_accuracy_seed8` and `model_ts_accuracy_seed9`, 2,000 frames each of up to 1,024 pulses | `make ts-full` (up to 16,384 pulses) | results table below |
| First path against the true delay | | `make fp-error` | results table below |
| Line, branch and functional coverage | | `make coverage` | results table below, at commit 350082a |
| Synthesis, layout and gate-level simulation | | `make synth`, `make pnr`, `make pnr-units`, `make pnr-table`, `make pnr-hier`, `make gls` | results table below |

The whole mutant table took 155.8 CPU-minutes in the run that the record
holds, on a machine loaded with layouts and other tests, which two cores cannot
give within the hour beside the other tests, so CI runs only part of it.
`make mutants` decides every row and writes the record, which holds the commit it ran on, a
fingerprint of each unit's RTL and the outcome of every row. The CI run
takes the first 30 rows of the table, which are the first draw across the
units, and adds every row of each unit whose fingerprint differs from the
record, every row that the record lacks and every row that it gives as
failing. A missing record, a survivor, a build error or a time-out fails
the test. Once the RTL has changed, run `make mutants` on the committed
tree and commit the record it writes, so that CI goes back to the sign-off
rows. The run refuses to write a record from a tree with uncommitted
changes (`MUTANT_RECORD=force` writes one anyway and marks it, and
`MUTANT_RECORD=0` writes none). The verification plan (section "Mutants")
describes the fingerprints and the selection.

| Path | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, `inline.f` and `verify.f` for the builds |
| `rtl/top/` | The two tops and the shared core |
| `rtl/include/mrm_defs.vh` | Shared widths, fields, codes and register offsets |
| `dv/model/` | Bit-exact Python reference model with its verify mode, floating-point twin, channel and attack generator, rate, timestamp and first-path error measurements |
| `dv/tb/`, `dv/tb_verify/` | Top-level testbenches of the inline and verify builds, with their shared set-up |
| `dv/units/` | Unit testbenches |
| `dv/checkers/` | Bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | Mutant table (deliberate test bugs, applied to copies) and the generated record of the last whole-table run |
| `syn/` | Synthesis, timing and layout configuration |
| `sw/` | Register header |

## Measured results

Each figure names the test or make target that measured it. The
requirement's targets are given beside them.

| Measure | Result | Target | Measured by |
|---|---|---|---|
| Checks in CI (lint and elab of both builds, the unit and top-level tests, the sign-off mutants, the proofs and the model's measurements in their CI form) | 215 passed, 0 failed, 1 known issue (`model_span_cases`), 36.4 min and 72.5 CPU-minutes on two cores (the mutants 12.9, the proofs 18.4), 436 MB in `build/` at the end, at commit f3d3e65; on eight cores at the same commit 10.6 min and 66.4 CPU-minutes | all pass within 60 minutes on two cores | `.ci/run` on a clean clone with an empty HOME under `taskset -c 0,1`, and without it on eight cores |
| Bit-exact frames against the model, inline | 40 of 40 random frames, 8,919 words | 40 frames | test `top_random40` |
| Bit-exact frames against the model, verify | 40 of 40 random frames, 2,384 words | 40 frames | test `top_verify_random40` |
| Bit-exact attacked frames, Cicada and the three early-detect/late-commit variants at spacings 4, 8 and 16, -10 to +20 dB, 64 to 4,096 pulses | 12 of 12 frames in each build (9,720 words inline, 1,644 verify), and 3 of 3 aliased spacing-4 multipath frames (1,438 words) | every kind and variant | tests `top_attack_variants`, `top_verify_attack_variants`, `top_alias_s4` |
| Bit-exact span check frames against the model in both builds: every attack kind and variant, the late twin moved back (Q1), delayed copies (Q3), a host candidate on noise (Q4), heavy aliasing at spacing 4, a far path (S1), a 60 ppb carrier residual at spacings 4 and 8 (S2), a zero floor (S3), N = 64 with a strong ghost (S4), both ends of the tested lags, a narrow first path, zeroize and reset of each domain in mid-frame, and every validation rule | 12 of 12 tests pass | every case | tests `top_span_*`, `top_verify_span_*` |
| Verdict latency, inline, worst of a sweep over spacing, segments, W, placement, checker base, snapshot and metrics with AXI backpressure, every job with the span check at its largest settings (D = 8, PRE_SPAN 10, CHK_SPAN 4) | 1,904 cycles at spacing 8, W = 1,024, 16,384 pulses, checker base 960 (1,356 before the span check) | at most 2,048 | tests `top_latency_sweep`, `top_latency_sweep_fp` (1,903 cycles, the same sweep with PK_LOG2 = 1 and SB_SPAN = 1,023, plus placements at both ends of the window) |
| Verdict latency, verify, worst of a sweep with the span check on | 270 cycles (204 before the span check) | at most 2,048 | test `top_verify_latency_sweep` |
| Longest STS, 16,384 pulses at +40 and -40 ppm, slip at a gap | 6 of 6 configurations bit-exact (spacing 4 at W = 512, 8 and 16 at W = 1,024) | all | tests `top_long_*` |
| Heaviest legal load, one correlator task per cycle | no OVERRUN, correlator backlog 13 and 26 samples against bounds of 29 and 42 | no overrun | tests `top_heavy_s4_w512`, `top_heavy_s8_w1024` |
| Verify stream at full rate, 16,384 pulses | 33,027 span beats at one beat every two cycles, none stalled | no dropped sample | test `top_verify_full_rate` |
| Fixed-point timestamp within 1/64 sample of the floating-point model, -10 to +5 dB, across configurations, up to 1,024 pulses | 1,982 of the 1,988 frames where either model finds a path (99.70%), 12 with no path in either counted apart, misses 4 at N of 64 to 255 and 2 at 256 to 1,023 | 99% | test `model_ts_accuracy` (2,000 frames, seed 7) |
| Same on seed set 8 | 1,980 of 1,986 (99.70%), 14 with no path in either counted apart, misses 5 at N of 64 to 255 and 1 at 256 to 1,023 | 99% | test `model_ts_accuracy_seed8` |
| Same on seed set 9 | 1,983 of 1,990 (99.65%), 10 with no path in either counted apart, misses 4 at N of 64 to 255 and 3 at 256 to 1,023 | 99% | test `model_ts_accuracy_seed9` |
| Same as seed 7 at up to 16,384 pulses | 1,991 of 1,992 (99.95%), 8 with no path in either counted apart, the one miss at N of 64 to 255 | 99% | `make ts-full FULL_JOBS=3` |
| First path against the true path delay, legitimate multipath frames, -10 to +5 dB, up to 16,384 pulses | bias +0.05 sample, spread 0.82 sample, 2.9% of frames beyond 1/2 sample and 2.3% beyond 1 sample (0.3% early, 2.0% late) | none stated | `make fp-error FULL_JOBS=3` (2,000 frames, seed 21) |
| False alarms with the span check, legitimate multipath frames, -15 to +5 dB, across configurations, one frame in five with a path 65 to 100 samples late and a residual carrier error within 60 ppb, 95% Clopper-Pearson intervals | inline 7 of 1,895 frames with a path (0.37%, 0.15% to 0.76%), 105 with no path counted apart; verify 3 of 1,209 (0.25%) | at most 1% | `make rates FULL_JOBS=4 EXTRA_FRAMES=500` (2,000 frames, seed set 12, up to 1,024 pulses) |
| Detection with the span check, Cicada frames that moved the first path 1 m or more ahead of the twin or of the true first path | inline 1,986 of 2,000 (99.30%, 98.83% to 99.62%), 36,532 drawn; verify 1,320 of 1,325 (99.62%) | at least 99% | `make rates FULL_JOBS=4 EXTRA_FRAMES=500` |
| Detection with the span check, causal early-detect/late-commit frames counted the same way | inline 1,741 of 2,000 (87.05%, 85.50% to 88.49%), 45,685 drawn; verify 1,158 of 1,323 (87.53%); delayed copies (no target) 64 of 500 (12.80%) | at least 99% | `make rates FULL_JOBS=4 EXTRA_FRAMES=500` |
| The same with SPAN_EN clear, the checks at F alone with all 16 MF taps | false alarms 2 of 477 (0.42%), Cicada 422 of 500 (84.40%), early-detect/late-commit 353 of 500 (70.60%), delayed copies 64 of 500 (12.80%); at 2,000 frames before the far paths, the carrier error and the union counting 0.68%, 86.65% and 72.75% | as above | `python3 -m dv.model.rates --frames 500 --seed 12 --jobs 3 --no-span`, `make rates` at f6b715f |
| Formal proofs | 14 proofs in 29 tasks, all pass (depths below), 18.4 CPU-minutes with two tasks at a time in the two-core CI run at f3d3e65 | all pass | `make formal` |
| Mutants (deliberate one-line faults, applied to copies) | the whole table of 545 rows at commit adf9215, as `dv/mutants/last_run.tsv` records it: 500 killed, 36 proved equivalent, 7 open (m304, m307, m860 to m863 and m867, known issues below), 2 waived, none survived, failed to build, timed out or not run, 155.8 CPU-minutes on a machine loaded with layouts and other tests | every mutant killed or proved equivalent, at most two waived | `make mutants MUTANT_JOBS=6 TEST_TIMEOUT=1800` (the whole table, outside CI, in a separate work tree on a machine shared with other jobs) |
| Line and branch coverage, every test of `dv/tests.txt` that simulates RTL (116 tests), at commit 350082a | 99.4% of lines (1,384 of 1,392) and 99.8% of branches (1,032 of 1,034), every unit at 98% or more, 9 points excluded with reasons, 1 line point uncovered (unreachable after reset, listed in the known issues), 10 of 10 checker cover properties hit | 90% per unit | `make coverage COVERAGE_JOBS=3 COVERAGE_TIMEOUT=12000` |
| Functional coverage of the top-level testbenches (72 tests), at commit 350082a | inline 77 bins hit, verify 65 bins hit, none missed, 6 excluded in each with reasons | every reachable bin | `make coverage COVERAGE_MODE=functional` |
| Full-size synthesis, inline, at commit 350082a | 750,102 cells, 126,621 um2 with 186 RAM macros, worst setup slack +360.1 ps before placement (data pins only), 2 h 21 min and 3.5 GB peak on a shared machine | 2.003 ns at the slow corner | `make synth DESIGN=mrm_inline DESIGN_LIST=rtl/inline.f NUM_CORES=2` |
| First-path unit with its span pass, synthesized alone | about 124,000 cells as the sum of its unit rows (156,809 printed, which counts nested modules twice), 23,900 um2, worst setup slack +278.0 ps before placement; the span pass alone 33,703 cells and +437.9 ps | 2.003 ns at the slow corner | `make synth DESIGN=mrm_fp` with a file list of the unit |
| Correlator alone at full size, CIR sums in eight RAM banks, the DMA's lane selected and registered inside | 325,702 cells (310,316 before the lane select, 547,020 with flop banks), 55,341 um2 with 152 register-file macros, worst setup slack +450.9 ps before placement | 2.003 ns at the slow corner | `make synth DESIGN=mrm_corr` |
| DMA alone, one 52-bit CIR lane at its port | 11,779 cells, 1,690 um2 and 1,105 port bits (25,948 cells and 7,703 port bits with the whole row), worst setup slack +152.7 ps before placement | 2.003 ns at the slow corner | `make synth DESIGN=mrm_dma` |
| Checker alone at full size with the span check, sample window in 16 macros, descriptor registered at the input | 453,604 cells, 76,200 um2, worst setup slack +540.3 ps before placement; of these the alias engine 150,318 cells (21,703 um2, +744.1 ps alone), the span unit 85,233 and the polarity sums 25,644 (159,488 cells and 31,476 um2 before the span check) | 2.003 ns at the slow corner | `make synth DESIGN=mrm_chk`, `make synth DESIGN=mrm_chk_alias` |
| Full-size synthesis, verify, at commit 350082a | 318,928 cells, 52,669 um2 with 23 RAM macros, worst setup slack +315.8 ps before placement (data pins only), 1 h 39 min and 1.3 GB peak on a shared machine | 2.003 ns at the slow corner | `make synth DESIGN=mrm_verify DESIGN_LIST=rtl/verify.f NUM_CORES=2` |
| Layouts in the stock flow, WC and BC corners, each unit alone or with hard blocks | On the present SDC: `mrm_ingress`, `mrm_derot`, `mrm_regs`, `mrm_dma`, `mrm_seq` and `mrm_stsgen` routed clean, `mrm_sched` routed with no DRC error but fails setup at WC by 1.8 ps. On the earlier SDC: every block routed clean (`mrm_mf_lane`, and `mrm_corr_lanes`, `mrm_corr_window` and `mrm_corr_issue` at the `corr_sweep` size), `mrm_corr` at that size with the three blocks as macros stopped for memory at 11.8 GB in detailed routing, and `mrm_mf` with its four lane blocks as macros stopped in detailed routing for lack of time. `mrm_fp`, `mrm_chk` and the full-size correlator not run (layout table below) | every unit routed, no DRC error, no negative slack | `make pnr-units`, `make pnr-hier`, `make pnr-table` |
| Routed netlist against its unit testbench, from random initial state in Verilator, and reset from X in Icarus | `mrm_derot` (present SDC): 27 frames, 1,472,280 samples, 0 errors, every output known after reset; `mrm_regs` (present SDC): 4,744 checks, 0 errors, every output known after reset; `mrm_ingress` (present SDC): 82 jobs, 145,504 samples compared, 316 checks, 0 errors, every control output known after reset | pass | `make gls UNIT=mrm_derot`, `make gls UNIT=mrm_ingress`, `make gls UNIT=mrm_regs` |

The rate, timestamp and first-path figures, the host policy that produced
them, what each check adds and where the targets are missed are in the
user guide. The check thresholds were chosen on seed set 11 and measured
on seed set 12. Per-unit coverage and the excluded points are in the
verification plan.

Cells, area and worst setup slack of each unit from the two full-size
`make synth` runs above (slack in ps at the slow corner, before placement).
These runs predate the span check, which adds to chk, fp, sched and seq
(the unit rows above give chk and fp alone with it):

| Unit | Inline cells | Inline area (um2) | Inline slack | Verify cells | Verify area (um2) | Verify slack |
|---|---|---|---|---|---|---|
| ingress | 3,286 | 522 | +1,146.6 | 5,727 | 802 | +1,017.4 |
| derot | 7,424 | 1,002 | +947.4 | 7,437 | 1,007 | +947.4 |
| regs | 9,383 | 1,245 | +1,026.9 | 9,383 | 1,246 | +1,027.0 |
| sched | 11,445 | 2,107 | +971.1 | 11,387 | 2,098 | +958.8 |
| dma | 11,614 | 1,665 | +863.2 | 12,058 | 1,712 | +863.2 |
| seq | 29,911 | 4,271 | +1,256.9 | 28,755 | 4,063 | +1,249.6 |
| stsgen | 32,073 | 4,025 | +1,014.4 | 31,648 | 4,003 | +1,057.8 |
| mf | 51,928 | 6,964 | +1,181.6 | 52,145 | 6,989 | +1,184.8 |
| fp (template table alone in verify) | 109,506 | 18,270 | +861.6 | 2,610 | 922 | +1,309.6 |
| chk | 159,466 | 31,427 | +360.1 | 157,765 | 29,827 | +315.8 |
| corr | 324,060 | 55,123 | +901.7 | not built | | |
| top and reset synchronizer | 1 and 5 | 1 | +795.6 and +1,864.3 | 8 and 5 | 2 | +809.6 and +1,864.3 |

Where the cells of the largest units go, and which of their storage could
move to the platform's RAM macros, is in the architecture (section
"Physical design"). The area includes the macros. The inline build holds 3
fakeram7 256 x 256, 15 fakeregfile 128 x 64 and 168 fakeregfile 32 x 46,
and the verify build 3 fakeram7 256 x 256, 4 fakeregfile 128 x 64 and 16
fakeregfile 32 x 46. No endpoint of either build has negative slack. The
worst path of each build is in the checker, and about 990 ps of it is one
INVx1 that drives about 145 loads, because synthesis leaves high-fanout
nets for the buffering in placement. In the inline build it runs from
`running_q` to a read-forward register of sample window bank 0 through 7
gates, and in the verify build from `task_valid_q` to `task_need_q`
through 9 gates.

The layouts run the stock flow, each unit alone from one configuration and
SDC, or with its repeated or largest parts as hard blocks (architecture
sections "Layout" and "Hierarchical layout"). The SDC gives every port half
of the cycle outside the unit for setup and holds every output until the
clock edge, each with a margin for the skew between two units' trees.
`make pnr-table` prints this table from the work folders. Slacks are in ps,
from the routed database with extracted parasitics. The rows marked as on
the earlier SDC were laid out with 40% of the cycle outside a unit (half
for a block), minimum port delays of 5% and 2% and no margin between
trees, and do not show that the design meets the present SDC.

| Design | RTL | Cells | WC setup, hold | BC setup, hold | DRC errors | Peak memory | Result |
|---|---|---|---|---|---|---|---|
| `mrm_ingress` | 79396f8 | 4,616 | +173.5, +76.5 | +596.3, +35.5 | 0 | 2.0 GB | Pass |
| `mrm_derot` | 94bc699 | 8,550 | +19.8, +87.2 | +510.8, +36.4 | 0 | 3.4 GB | Pass |
| `mrm_regs` | 94bc699 | 13,216 | +157.9, +83.5 | +561.1, +37.9 | 0 | 4.8 GB | Pass |
| `mrm_sched` | 3bde3c5 | 16,440 | -1.8, +83.6 | +502.1, +35.5 | 0 | 5.0 GB | Fails setup at WC by 1.8 ps on `seq_desc[2]` into `acc_low_q[24]`, with a setup repair margin of 20 ps |
| `mrm_dma` | cbd3ddb | 15,973 | +236.3, +34.4 | +612.9, +7.9 | 0 | 4.5 GB | Pass, with a hold repair margin of 10 ps |
| `mrm_seq` | 30307dd | 43,406 | +173.0, +43.0 | +544.4, +5.6 | 0 | 11.4 GB | Pass, with a hold repair margin of 10 ps |
| `mrm_stsgen` | 9e88417 | 32,031 | +33.2, +85.2 | +475.5, +32.0 | 0 | 10.1 GB | Pass |
| `mrm_mf_lane`, block of `mrm_mf` (4 instances) | 47f4566 | 13,590 | +293.0, +86.0 | +675.3, +42.9 | 0 | 5.1 GB | Pass on the earlier SDC |
| `mrm_mf`, the four lane blocks as macros | 47f4566 | 6,151 after synthesis, 19,825 after global routing | +300.2, +40.6 estimated after global routing | | not routed | 8.9 GB when stopped | Stopped in detailed routing for lack of time, at 10% of the first pass with no violation, on the earlier SDC |
| `mrm_corr_lanes` at LANES 8, block up to M5 | a8da2bf | 17,062 | +288.8, +83.5 | +672.5, +50.9 | 0 | 7.6 GB | Pass on the earlier SDC |
| `mrm_corr_window` at LANES 8, block up to M5 | 7e71463 | 6,709 | +412.1, +89.4 | +729.3, +43.3 | 0 | 2.6 GB | Pass on the earlier SDC |
| `mrm_corr_issue` at LANES 8, block up to M5 | a57615b | 9,956 | +184.7, +97.8 | +629.3, +43.4 | 0 | 3.2 GB | Pass on the earlier SDC |
| `mrm_corr` at LANES 8, the three blocks as macros | 47f4566 | 67 after synthesis, 8,472 after global routing | +248.8, +49.4 estimated after global routing | | not routed | 11.8 GB | Stopped for memory in detailed routing, at 10% of the first pass with no violation, on the earlier SDC |
| `mrm_corr_bank` at full size, block alone | d834bc4 | 7,269 after synthesis | | | | 0.5 GB | Stopped in clock tree synthesis at the resizer's buffer limit, on the earlier SDC |
| `mrm_fp`, `mrm_chk`, `mrm_corr` at full size | | 116,287, 160,615 and 325,702 after synthesis | | | | | Not run |

The proofs run at reduced size. Each proved property is also a concurrent
assertion in a bound `mrm_` checker that runs in every simulation, except
the gap multiplier's, which simulation checks through the positions after
every gap.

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
| `mrm_sched_evbuf` | The event buffer gives every event exactly once and in order to each of its two readers and never overwrites one a reader still needs, its RAM scrub never falls behind the job's writes, and a RAM row leaves the read-back only after a read that reaches it | DEPTH = 8 with the RAM in flops, split into two rows of 4 (FLOP_ROWS = 2), k-induction depth 4, unbounded |
| `mrm_sched_pos` | Pulse positions follow the specification's Q.30 accumulator, in pulse order inside the frame, each step the drifted spacing plus gap within one sample | segments of one or two pulses, gaps below 16 chips, drift up to 2^25, event buffer and gap multiplier cut, BMC depth 13 (two whole segments with a slip at the gap) |
| `mrm_sched_gapmul` | The gap step multiplier gives S * R + 2 * GAP * R of its operands whenever it is ready | gaps below 16 chips, k-induction depth 1, unbounded |
| `mrm_seq_order` | Every job yields one record, in push order, within a bound | BMC depth 40 |
| `mrm_fifo` | Shared FIFO handshakes | BMC depth 24 |
| `mrm_fp_rows` | A row never lands on a busy row buffer of the fp reader, the reader requests no row while one of its own is outstanding or in a cycle that takes a row, the reader and the span pass never request in the same cycle, and neither takes an answer to the other's read, with write-back rows assumed at least LANES / MRM_FP_PAR cycles apart and the sequencer's job rules assumed (only a valid WINDOW is armed, the descriptor holds through a job) | LANES = 128, WMAX = 1,024, energy RAM, edge search, fit and templates cut, PDR, unbounded |
| `mrm_corr_answer` | The correlator answers an fp row read only two cycles after fp's request, with the requested row | LANES = 2, WMAX = 8, k-induction depth 5, unbounded |
| `mrm_corr_wb_space` | Two write-back rows of the correlator are never closer than LANES / MRM_FP_PAR cycles, whatever the event stream | LANES = 16 with WMAX = 64 and LANES = 128 with WMAX = 256, sample window and CIR banks cut, PDR, unbounded |

The sizes of the units, in lines of RTL without blank and comment lines,
are: ingress 1,297 (both front ends), derot 515, mf 546, stsgen 1,076,
sched 1,091, corr 1,030, fp 3,251 (and 36 in its include), chk 5,922 (and
99 in the span and multiplier includes), seq 1,091, regs 883, dma 838, the
two tops with the shared core 1,769 and shared wrappers 533 (and 135 in the
RAM sizing include).

## Known issues

- With SPAN_EN clear, the checks at F alone miss the 99% detection target
  for both attacks: Cicada 86.65% and causal early-detect/late-commit
  72.75% (`make rates` at f6b715f). On the present rate channel and
  counting, 500 frames of each kind give 84.40% and 70.60%, and the
  delayed-copy attack (no target) 12.80%. The test `model_rates_no_span`
  checks that these do not get worse. A weak guessed head leaves less
  energy at the leading edge than the noise of the sums, and a commit-only
  attack through the matched filter's far taps leaves no incoherent energy
  at all, which is why the span check confines the taps.
- The span check's early-detect/late-commit detection misses the 99%
  target after two attempts with this design (the width test and six other
  tests were tried, user guide section "Checking the span after the first
  path"). `make rates` (2,000 frames of each kind, seed set 12, up to 1,024
  pulses) gives 87.05% inline (95% interval 85.50% to 88.49%) and 87.53%
  in the verify build, while the false alarms (0.37%) and Cicada detection
  (99.30%) meet their targets. Of the 259 inline misses 245 are frames
  counted ahead of the twin only, and commit-only frames are detected in
  56 of 193. Nearly every miss is a frame whose late twin is moved
  back onto the true path, where the guessed head leaves a few noise
  deviations at most and no test tells it from a weaker legitimate first
  path. `make rates-full` (up to 16,384 pulses) has not been run on the
  span check. On 500 legitimate frames up to 16,384 pulses it gave 4 false
  alarms in 490 (0.82%, 95% interval 0.22% to 2.08%), 3 of them PRE at
  +3.9 to +5.0 dB and N of 1,049 to 5,418 with a cause not yet found.
- Design review row T2 is open: at spacing 4 a dense tail of weak paths 33
  to 199 samples after the first gives SPAN and PRE false alarms at N = 64,
  256 and 1,024, because the class lags past the alias depth that lie below
  THR are left out of TAIL. No host field can cover a tail that the host
  does not know. `model_span_cases` holds the cases and fails (listed in
  `dv/known_issues.txt`). The fix of row T4, a share 2 v of the residual
  spread in UEX_REL, was set from one frame and loosens the limit on long
  jobs with high drift. The review also saw the shipped first-path search
  report F 70 to 130 samples late in 5 frames with such a long tail.
- The span check takes the verdict latency to 1,904 cycles at its largest
  settings (D = 8, PRE_SPAN 10, CHK_SPAN 4, W = 1,024, base 960), 144 cycles
  inside the 2,048-cycle limit, and the sweeps do not cover every
  configuration. It nearly triples the checker (453,604 cells before
  placement, the alias engine 150,318 of them), and the span unit's lag
  datapath takes one item a cycle although results arrive every few
  cycles, so its multipliers could be shared.
- A lag whose ALIAS does not fit its 80 bits fails in the RTL as in the
  model, but the RTL forms that lag's metrics beat from the 80 bits that
  it carries, so the beat differs from the model's. The widths of the
  specification keep ALIAS inside 80 bits, and the span unit tests leave
  such beats out of the comparison.
- The model's job runner (`dv/model/jobs.py`) and the verify model
  validate a descriptor without the committed MF taps, so they never apply
  the rule that SPAN_EN needs taps 0 to 5 and 10 to 15 at 0. The top-level
  generators apply it themselves before they expect a record.
- In the verify build a legitimate multipath frame fails the span check
  unless the host puts its own alias, tail and timing terms into EXPL_k
  (a far path gives SPAN and PRE, a +6 dB path 2 samples later at
  N = 16,384 gives SPAN). The verify rates come from the rate script's own
  host, which adds them.
- PK_LOG2 = 4, the shipped setting that stops matched-filter precursors at
  long N from being reported, hides a first path more than about 12 dB
  below the strongest path (found in 58% of frames at 12 dB and none at
  15 dB, `make fp-error`).
- OVERRUN is not reached at the top level. No descriptor that passes
  validation can cause it, which the bound assertion `a_no_overrun` checks
  in every run, and the top-level tests do not force internal signals. The
  correlator's unit tests force it (`corr_sweep`, `corr_full`,
  `corr_wb_space`), the
  checker's unit test raises it (`chk_overrun`) and the sequencer's unit
  tests form its record.
- The scheduler position proof is bounded at depth 13 at reduced sizes,
  with the event buffer and the gap multiplier cut (the multiplier has its
  own unbounded proof). An inductive proof did not finish.
- Line and branch coverage was measured on the RTL of commit 350082a
  (`make coverage`). One line point is missed and not excluded, the
  default arm of the first-path sequence's state case
  (`rtl/fp/mrm_fp.v:334`), which sends the unused state code back to idle.
  No test can reach it after reset. Verilator's line and branch points
  leave out continuous assignments, and toggle and expression coverage are
  not collected.
- CI runs 30 of the 545 mutant rows while the record matches the RTL. A
  change to a unit adds every row of that unit, and a change to
  `rtl/include/mrm_defs.vh` adds the rows of every unit that includes it,
  which is nearly the whole table (155.8 CPU-minutes in the recorded run,
  on a loaded machine).
  On two cores such a run takes well over an hour, so a landing that
  changes the RTL should also commit a record written by `make mutants`.
  A unit's rows try only that unit's own RTL, so a change to `rtl/common`
  does not run the rows of the units that instantiate the wrappers. With
  the build deletion, `build/` peaked at 1,853 MB in the 8-core release
  run, against 8.3 GB before, when a CI machine with less free disk failed
  with a full disk.
- Two mutants are waived, which is the limit: m015 and m036 each hang the
  simulation inside one time step, where no cycle watchdog can act. m022
  is proved equivalent with Yosys' equivalence passes
  (`mutants_eqy.py --method equiv`), because eqy did not finish on the
  revised `mrm_fp`. m304 and m307 differ
  only before the first job or in `fp_rd_row` while `fp_rd_req` is low,
  and are proved from reset with a SymbiYosys miter
  (`mutants_eqy.py --method miter`) of `mrm_fp` at LANES = 8 with its data
  path cut out. Every mutant run proves the two again. m302 and m404 are
  killed only by bound-checker assertions on internal rules (a block
  maximum is written only by the last valid word of its block, and the
  correlator's DMA lane register holds between DMA answers), because no
  port result of their tests differs.
- Seven mutant rows are open. m304 and m307 (reset values of the first-path
  unit's row count and next row, overwritten before any use) were proved
  equivalent with a SymbiYosys miter before the span pass entered
  `mrm_fp`, and that miter no longer closes its induction, with the span
  pass whole or cut. Five rows of the alias engine, m860 to m863 and m867,
  change only the width of a constant whose value stays the same (a zero
  reset value or a shifted one that is extended to the same bits), so no
  test can tell them apart, and their equivalence proofs (miter, eqy and
  Yosys' equivalence passes) did not finish within 25 minutes each. Rows
  that no longer build or elaborate were removed rather than counted:
  m851 (a generate loop that never ends), m853 (an index past its array,
  refused by slang) and m968, and m099, m814, m819, m821 and m902 went with
  their lines.
- The top-level attack tests show the detection misses above frame by
  frame. In `top_attack_variants` the checks pass five of twelve attacked
  frames (Cicada at 0 dB, the raised commit at -10 dB and all three
  commit-only frames), and in `top_alias_s4` they reject two legitimate
  spacing-4 frames whose late paths alias onto the checked lags, which
  makes heavy aliasing a false-alarm source.
- `make rates-full` has not been run on the current model (its last run,
  before the first-path revision and the causal attack model, gave 0.51%
  false alarms and 89.0% Cicada detection on 200 frames of each kind).
- On the present SDC `mrm_ingress`, `mrm_derot`, `mrm_regs`, `mrm_dma`,
  `mrm_seq` and `mrm_stsgen` route with no DRC error and no negative slack
  at either corner. `mrm_seq` (about 5,000) and `mrm_dma` (about 650) take
  input bits straight into flops, and with the flow's 40 ps hold repair
  margin their clock tree synthesis stopped at the resizer's buffer limit
  (7,934 and 2,815 hold buffers), so `make pnr-units` lays them out with a
  margin of 10 ps (`PNR_HOLD_MARGIN_<unit>` in the Makefile). Their BC hold
  slack after routing is +5.6 and +7.9 ps. `mrm_sched` misses. Its first
  run failed setup by 261.6 ps on `seq_end` to `sts_blk_ready`, a path
  from an input to an output through logic alone, which the half-cycle
  budgets leave no time for, and the ready no longer depends on `seq_end`.
  The second run fails setup at WC by 7.0 ps on a path from the descriptor
  input `seq_desc[2]` through about 900 ps of the pulse position logic
  into `acc_low_q[24]` (BC +494.9 ps, hold clean at both corners, no DRC
  error), and a third with a setup repair margin of 20 ps
  (`make pnr-units UNITS=mrm_sched SETUP_SLACK_MARGIN=20`) by 1.8 ps on
  the same path (BC +502.1 ps). A register on the descriptor fields that the position logic
  reads would take that logic out of the input's half cycle. It has not
  been made.
- The job-end sweeps end a job up to the cycle before its VERDICT
  interrupt (`top_abort_chk_done`, `top_zeroize_chk_done` and their verify
  twins) and none ends it in or after that cycle, where the full result
  must stand, and no test checks that the outcome changes only once, from
  the cut record to the full one, as the end moves later. The alias sweeps
  (`top_span_abort_alias`, `top_span_zeroize_alias`) place their ends 1,670
  to 1,700 cycles after the push and do not check that each end lands
  while the alias engine gives results. The specification gives no time
  bound for CTRL.ABORT, and the tests hold an abort to the 16 cycles of a
  zeroize.
- `mrm_chk` gates `chk_done` and `chk_overrun` with the `seq_end` input,
  so that nothing of an ended job leaves the checker in the end cycle.
  Both are paths from an input to an output through logic alone, which a
  unit layout of `mrm_chk` on the present SDC would fail unless they are
  budgeted as feed-throughs. `mrm_chk` has not been laid out.
- `mrm_mf` does not fit flat in this machine's memory and is laid out
  with its four lanes as hard blocks. The lane block routes clean, and
  the unit passed global routing and was stopped in detailed routing for
  lack of time. `mrm_fp`, `mrm_chk` and the full-size correlator (325,702
  cells) need more than the 24 GB of one machine flat. At the
  `corr_sweep` size every correlator block routes clean on M2 to M5, and
  the unit with the blocks as macros now passes its power grid and global
  routing, but its detailed routing went past the 11 GB that a layout run
  may take here and was stopped. Its wires cross the blocks on M6 and M7,
  because each block's pins are placed on all four edges without regard
  to the unit (architecture section "Hierarchical layout"). The blocks and
  the hierarchical units were laid out on the earlier SDC only. `make pnr` on
  a whole build has never run. The gate-level runs cover `mrm_ingress`,
  `mrm_regs` and `mrm_derot` only, because the other unit testbenches
  read internal signals, and they are not in CI, which has no routed
  netlist. The layout that a release needs is therefore not met.
- The correlator's CIR banks at the sizes of its unit tests (4 and 8
  lanes) and of its proof (2 lanes) stay in flops, because each bank is
  below the RAM wrapper's limit there. Only `corr_full` and the top-level
  tests run the macro form, and no proof covers it.
- The event buffer's macro rows are clean from the fourth cycle after a
  job end because the scheduler writes the next job's first event no
  earlier than the third cycle, which the bound assertion
  `a_first_write_late` checks in simulation only. With more than two rows
  only the last row would get the job-end write, so a middle row would
  have no stated bound.
- The read data poison cannot act on an array that is read in every
  cycle (the FIFO's RAM form, the checker's delay line and the
  correlator's window banks), and it cannot flag a late sample that lands
  in the valid cycle of a later read. Its valid flag and mask counter are
  not reset, so a four-state simulation of the RTL shows unknown data
  outside the valid cycle instead of the pattern.
- The fp row proof (`mrm_fp_rows`) does not show that the span pass
  requests no row while a read of the reader is outstanding. That rule did
  not finish in 15 minutes of PDR, and the proof's cover task does not
  reach a span read, which needs about 100 steps. The two rules that no
  answer reaches the wrong requester are proved.
- The write-back spacing proof (`mrm_corr_wb_space`) covers at most two
  rows at LANES = 128 and four rows at LANES = 16. With eight rows at
  LANES = 128 it had not finished after 15 minutes, and the full size runs
  the hold in simulation only (`corr_wb_space` and the top-level tests).

## Changes in 1.0

- First path: rounded 18-bit amplitudes and 36-bit energies, the
  peak-relative threshold PK_LOG2, a fit anchored on the first local
  maximum after the leading edge with signed distributed-arithmetic inputs,
  a fraction of -64 to 64, and FLOOR and THR saturating in the record. The
  timestamp now lands within 1/64 sample of the floating-point model in
  99.14% of frames, and `make fp-error` measures the first path against
  the true path.
- A causal early-detect/late-commit attack model with three variants and
  a unit test of its causality (`model_attack_causal`).
- One shared core for both builds, and one shared set-up for both
  top-level testbenches and for both sequencer proof harnesses.
- Proofs of the scheduler positions and the gap multiplier, and a checker
  of the peak finder's running maxima.
- New top-level scenarios for the first path (worst placement, widest
  search-back, saturated fields, lag 0, unbalanced templates, zero
  threshold) and for coverage (phase and dispersion rejects, SAT_CNT at its
  limit, aborts across a full-rate capture), and covergroups over the job
  configuration, status and reasons.
- Coverage over the whole test list with per-unit figures, per-unit
  layouts from one configuration with a table of their reports, and a
  gate-level run of a routed unit.
- The correlator's CIR sums moved from 128 flop banks to eight two-port
  RAMs of 152 register-file macros, and the checker's sample window to 16
  macros through a new wrapper parameter, with every unit output unchanged
  cycle for cycle.
- Mutant rows over every line changed since the earlier draws, with new
  test cases where a row survived, and mutant builds that compile without
  optimization through a shared object cache.
- A top-level test stops at once when a measured verdict is overdue.
- The span check in the interface specification and the RTL of both
  builds: the polarity sums, the first-path unit's second pass over the
  CIR for the class amplitudes and tails, a pipelined alias engine and
  span unit on a shared carry-save multiplier, RECIP and JITTER formed in
  the block, validation of the span fields, REASON bits 7 to 9 and up to
  16 metrics beats, with unit tests against the model, bit-exact
  top-level frames of every review case in both builds and `make rates`
  figures.
- Fixes from a read of every unit before tape-out. The first-path unit
  takes its row count from the lane count, splits each lag-energy square
  over two stages, requests rows from registers alone and clears its fit
  and searches at a job end. The DMA takes one registered 52-bit CIR lane
  from the correlator instead of a 6,656-bit row, and raises REC_WRITTEN
  and BLOCK_DONE in the third cycle after the write response. The FIFO
  takes any depth, the register unit is split into three modules, and the
  specification states the queue count and two more SLVERR cases as the
  RTL has them. New bound checkers cover the RAM wrappers, the CIR read
  exclusion, the fp row reader and the fp job-end clear.
- Top-level tests of every attack kind and variant in both builds and of
  aliased multipath at spacing 4, and unit cases for a zero block sum in
  the checker and for rows at the fp row buffer's full rate.
- The test runner reports the CPU time of every test and of the run, and
  unit tests that run briefly compile without optimization or share one
  build.
- No keyed polarity outlives its job. The scheduler scrubs its event
  buffer RAM after every job end and clears its polarity registers, and the
  correlator's open-pulse table and the checker's event registers drop
  their polarities at every job end, each with a bound assertion.
- The event buffer reads every macro row of its RAM once after a job end,
  so that no row output keeps an event of the ended job, and the two-port
  RAM wrapper leaves the macro unread on a read that it forwards from its
  write stage. The RAM macro models hold their read data through cycles
  without a read, and `sched_unit` shows the row outputs after a scrub
  whose read port the next job's readers hold.
- A DMA lane read enables only the CIR bank that holds the lane, and the
  checker registers the job descriptor at its input.
- The checker's unit tests take their expected values from the reference
  model, and the last four open mutants are decided, two by assertions on
  internal rules and two by a SymbiYosys miter from reset.
- `make ci` deletes each test's build once no test needs it, reports a full
  disk by name, and keeps the mutant run's copies and object cache small.
- The first-path fraction and the residual mean are carried at 1/1024 and
  TS_Q6 is rounded to 1/64 sample once. The record fields keep their
  widths. The fraction divider forms four more quotient bits, which adds
  8 cycles to the final first-path pass (404 cycles at W = 1,024, test
  `fp_unit`). The worst verdict latencies did not move: 1,356 cycles inline
  (`top_latency_sweep`, `top_latency_sweep_fp`) and 204 cycles in the
  verify build (`top_verify_latency_sweep`). The timestamp lands within
  1/64 sample of the floating-point model in 99.70% of frames, up from
  99.14% (`model_ts_accuracy`).
- A proof at full size that the fp reader never loads a row over a busy
  row buffer, a proof that the correlator answers an fp row read only two
  cycles after its request, and a correlator assertion on the spacing of
  write-back rows (`a_wb_spacing`).
- In simulation both RAM wrappers poison their read data outside the cycle
  after a read, in the flop and the macro form, so a consumer that samples
  late fails in every test that builds it (`common_wrappers`,
  `common_ram_form`). Synthesis keeps the plain read path, which
  `common_wrappers_synth` simulates.
- CI runs the 30 sign-off mutants and every mutant of a unit whose RTL
  differs from the record of the last whole-table run, which `make mutants`
  writes, so that it finishes within an hour on two cores.
- Each RAM wrapper drives one held word from either form and has one
  poison instance. The flop limit, the macro tables and the choice of
  macro are kept in `rtl/include/mrm_ram_macros.vh`, and the two-port
  wrapper reports forwarded reads on its `forward` output. The event
  buffer takes its row depth and its collision flag from these instead of
  keeping its own copies.
- The correlator holds a write-back task until the previous write-back
  row is LANES / MRM_FP_PAR cycles old, the time the first-path unit takes
  for a row, so the spacing that fp needs holds for every event stream.
  Under a legal stream the hold never acts (`a_wb_hold_idle`) and the
  latency is unchanged. `mrm_corr_wb_space` proves the spacing with every
  input free, and `corr_wb_space` shows the hold on an overloaded stream.
- The top-level testbenches fail an unparsed program, replay or expected
  line, an empty expected file and any written word that no expected file
  names, and check the ready outputs in the first cycle after reset, the
  latency limit, CNT_SAT, CNT_FRAMES and mixed write responses. A listed
  test counts as its known issue only when it ends with its own failure
  verdict. The DMA checker holds the burst attributes and strobes of a
  stalled channel.
- The rate script counts an attacked frame when its first path is 1 m
  ahead of the unattacked twin's or of the true first path, gives every
  rate with its 95% interval, draws far paths, residual carrier errors and
  a delayed-copy attack, and `model_rates` became a regression check of
  the shipped checker. The span candidate (model only) gained tests before
  the first path, a sidelobe-free first-path test, a width test, a class
  tail, a limit that grows with coherent energy, validation rules and
  stated widths, and the verify build's host checks its own candidate for
  sidelobes.
- Job ends and bindings decided once. An abort or zeroize that meets a
  binding in flight ends the job as a bound job, the sequencer drops
  `seq_arm` a cycle before it ends an armed job unbound, and the MF and fp
  sets swap only for a job that bound. SAT_CNT and CNT_SAT count the same
  samples of a job that is ended early, and the checker starts no
  evaluation and reports no done or overrun in the job-end cycle. An
  ALIAS_DEPTH above 8 with SPAN_EN clear is ignored. Top-level sweeps of
  these ends in both builds (`top_abort_sat`, `top_abort_bind`,
  `top_abort_chk_done`, `top_abort_chk_eval`, `top_span_abort_alias`,
  `top_span_off_depth` and their zeroize and verify twins) and unit cases
  in the sequencer, ingress and checker testbenches.
- Port budgets of the unit layouts that compose across a boundary: half a
  cycle on each side plus 60 ps for the skew and wire between two units'
  trees, and for hold every output kept 20 ps past the edge while every
  input may change 20 ps before it.
- Hierarchical layout support (`make pnr-hier`) with block configurations
  for the correlator and the first-path unit.
