# Marmande-UWB checks and flows
#
#   make ci        every test of dv/tests.txt, deleting builds once unused
#   make lint      Verilator -Wall and slang on each build
#   make elab      Yosys elaboration of each build, no latch, loop or bad net
#   make test      every test of dv/tests.txt (lint and elab are the first two)
#   make coverage  tests with coverage, line and branch per unit, covergroup bins
#   make formal    every proof in dv/formal
#   make mutants   every row of dv/mutants/mutants.tsv against its test, and
#                  the record of that run in dv/mutants/last_run.tsv
#   make synth     full-size synthesis and slow-corner timing of mrm_inline
#   make pnr       OpenROAD flow on one top (PNR_PARAMS for reduced sizes)
#   make pnr-units OpenROAD flow on each unit (UNITS=...) and the layout table
#   make pnr-table table of the unit and hierarchical layouts already run
#   make pnr-hier  OpenROAD flow on a unit's hard blocks and then the unit
#                  with the blocks as macros (UNIT=..., PNR_PARAMS=...)
#   make gls       unit testbench and reset from X on a routed unit (UNIT=...)
#   make rates     rates of both builds on 2,000 frames of each kind at up to
#                  1,024 pulses, outside CI
#   make rates-full  the same at up to 16,384 pulses, outside CI
#   make ts-full   timestamp accuracy at up to 16,384 pulses, outside CI
#   make fp-error  first-path error against the true delay, outside CI

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
PYTHON ?= python3
# Parallel runs, half the cores each, because the mutant run and the
# model's rate runs start their own workers beside the test runner
HALF_CORES := $(shell n=$$(nproc); echo $$(( n > 3 ? n / 2 : 2 )))
JOBS ?= $(HALF_CORES)
MUTANT_JOBS ?= $(HALF_CORES)
TEST_TIMEOUT ?= 600
TESTS ?=
# REMOVE_BUILDS=1 deletes each test's build folder once no test needs it.
# make ci sets it, and make test keeps the builds for debugging.
REMOVE_BUILDS ?= 0
# Object cache of the mutant run, which holds the baseline build of every
# testbench that a row names
MUTANT_CACHE_SIZE ?= 1G
# MUTANT_CI=1 runs the sign-off rows and the rows of every unit whose RTL
# differs from dv/mutants/last_run.tsv. A run of the whole table writes that
# record, and only from a committed tree unless MUTANT_RECORD=force is set
# (MUTANT_RECORD=0 writes none).
MUTANT_CI ?= 0
MUTANT_RECORD ?=

# Verilator line coverage counts statement blocks and branch coverage counts
# if, else and case arms. Both must reach this percentage.
COVERAGE_GOAL ?= 90
# Test build folders that hold coverage files. Mutants and proofs are left
# out of the coverage run, because a mutant is a changed copy of the RTL.
COVERAGE_DIRS := build/sim build/model build/verify build/chk build/stsgen
# Tests that simulate no RTL, left out of the coverage run
COVERAGE_EXCLUDE := lint elab mutants formal model_* regs_header
# Per-test limit of the coverage run only. The instrumented top-level tests
# run several times slower than in CI, so TEST_TIMEOUT is too short for them.
COVERAGE_TIMEOUT ?= 5400
COVERAGE_JOBS ?= $(JOBS)
# COVERAGE_MODE=functional runs the top-level tests with covergroups only,
# at nearly the plain speed, and reports their bins alone
COVERAGE_MODE ?= full
COVERAGE_TESTS := $(if $(TESTS),$(TESTS),$(if $(filter functional,$(COVERAGE_MODE)),top_*))

# Shipped builds as <file list>:<top>, each only once its list exists
BUILD_LISTS ?= $(strip $(if $(wildcard rtl/inline.f),rtl/inline.f:mrm_inline) \
	$(if $(wildcard rtl/verify.f),rtl/verify.f:mrm_verify))
MACRO_MODELS := -f rtl/common/macros_sim/macros_sim.f

# Waived slang warnings as -Wno-<name>, each with its reason above it
SLANG_WAIVERS :=

# Synthesis and layout
DESIGN ?= mrm_inline
DESIGN_LIST ?= rtl/inline.f
SYNTH_DIR ?= build/synth
PNR_DIR ?= build/pnr
# Parameter overrides of the top for the reduced-size layout, as "NAME value ..."
PNR_PARAMS ?=
NUM_CORES ?= $(shell nproc)

# Unit layouts, smallest first. Every unit runs at its full size except the
# correlator, which runs at the size of its corr_sweep test, because at full
# size (about 310,000 cells with 152 macros) it cannot route in the memory
# of one machine.
PNR_UNITS := mrm_ingress mrm_derot mrm_regs mrm_sched mrm_dma mrm_seq mrm_stsgen mrm_mf \
	mrm_fp mrm_chk mrm_corr
UNITS ?= $(PNR_UNITS)
PNR_PARAMS_mrm_corr ?= LANES 8 WMAX 32 SWIN 32 OPEN 16
# PNR_UTIL_<unit> sets another core utilization for one unit (35% otherwise).
# PNR_HOLD_MARGIN_<unit> sets another hold repair margin in ps (40 otherwise).
# The sequencer (about 5,000) and the DMA (about 650) take input bits
# straight into flops, and with 40 ps the hold buffers on them pass the
# resizer's buffer limit in CTS.
PNR_HOLD_MARGIN_mrm_seq ?= 10
PNR_HOLD_MARGIN_mrm_dma ?= 10
PNR_UNITS_DIR ?= build/pnr
RTL_COMMIT ?= $(shell git rev-parse --short HEAD 2>/dev/null)$(shell \
	test -z "$$(git status --porcelain rtl 2>/dev/null)" || echo +changes)

need = for tool in $(1); do command -v $$tool >/dev/null || \
	{ echo "$@: FAIL, $$tool not found on PATH"; exit 2; }; done
need_builds = test -n "$(BUILD_LISTS)" || { echo "$@: FAIL, no build file list exists \
	(rtl/inline.f with top mrm_inline, rtl/verify.f with top mrm_verify)"; exit 1; }
need_flow = test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	{ echo "$@: FAIL, FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 2; }

.PHONY: help ci lint elab test coverage formal mutants synth pnr pnr-units pnr-table pnr-hier gls clean
help:
	@sed -n '3,21p' Makefile

ci:
	@$(MAKE) --no-print-directory test REMOVE_BUILDS=1

lint:
	@$(call need,verilator slang)
	@$(need_builds)
	@for build in $(BUILD_LISTS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "lint: verilator -Wall on $$list (top $$top)"; \
	  verilator --lint-only -Wall -Irtl/include --top-module $$top rtl/lint_waivers.vlt \
	    $(MACRO_MODELS) -f $$list || { echo "lint: FAIL, verilator on $$list"; exit 1; }; \
	  echo "lint: slang on $$list (top $$top)"; \
	  slang --std 1364-2005 -Wextra -Werror $(SLANG_WAIVERS) --top $$top -Irtl/include \
	    $(MACRO_MODELS) -f $$list || { echo "lint: FAIL, slang on $$list"; exit 1; }; \
	done
	@echo "lint: PASS"

elab:
	@$(call need,yosys)
	@$(need_builds)
	@for build in $(BUILD_LISTS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  scripts/elab.sh $$list $$top build/elab/$$top; \
	done
	@echo "elab: PASS"

test:
	@$(call need,$(PYTHON))
	$(PYTHON) scripts/run_tests.py -j $(JOBS) --timeout $(TEST_TIMEOUT) \
	  $(if $(filter 1,$(REMOVE_BUILDS)),--remove-builds) $(TESTS)

coverage:
	@$(call need,$(PYTHON) verilator_coverage)
	@mkdir -p build/coverage
	@# A run of named tests keeps the coverage files of the other tests
	@if [ -z "$(COVERAGE_TESTS)" ]; then \
	  rm -rf build/coverage/* && mkdir -p build/coverage; \
	  find $(COVERAGE_DIRS) -name coverage.dat -delete 2>/dev/null || true; \
	fi
	@# Keep going after a failed test, so its name reaches the report
	COVERAGE=$(if $(filter functional,$(COVERAGE_MODE)),functional,1) \
	  $(PYTHON) scripts/run_tests.py -j $(COVERAGE_JOBS) --timeout $(COVERAGE_TIMEOUT) \
	  $(foreach test,$(COVERAGE_EXCLUDE),--exclude '$(test)') \
	  --log-dir build/coverage/logs $(foreach test,$(COVERAGE_TESTS),'$(test)') 2>&1 \
	  | tee build/coverage/tests.log || true
	@files=$$(find $(wildcard $(COVERAGE_DIRS)) -name coverage.dat | sort); \
	test -n "$$files" || { echo "coverage: FAIL, no coverage.dat written"; exit 1; }; \
	echo "coverage: merging $$(echo $$files | wc -w) files"; \
	verilator_coverage --write build/coverage/merged.dat $$files
	verilator_coverage --annotate build/coverage/annotated build/coverage/merged.dat
	$(PYTHON) scripts/coverage.py build/coverage/merged.dat --goal $(COVERAGE_GOAL) \
	  $(if $(filter functional,$(COVERAGE_MODE)),--functional-only) \
	  --tests-log build/coverage/tests.log --misses build/coverage/misses.txt \
	  --missed-bins build/coverage/missed_bins.txt

formal:
	@$(MAKE) --no-print-directory -C dv/formal

mutants:
	@$(call need,$(PYTHON) verilator)
	$(PYTHON) scripts/mutants.py -j $(MUTANT_JOBS) --timeout $(TEST_TIMEOUT) \
	  --cache-size $(MUTANT_CACHE_SIZE) $(if $(filter 1,$(MUTANT_CI)),--ci) \
	  $(if $(filter 0,$(MUTANT_RECORD)),--no-record) \
	  $(if $(filter force,$(MUTANT_RECORD)),--force-record) $(MUTANT_IDS)

synth:
	@$(call need,yosys sta)
	@$(need_flow)
	@test -f $(DESIGN_LIST) || { echo "synth: FAIL, $(DESIGN_LIST) does not exist"; exit 1; }
	@echo "synth: $(DESIGN) at full size, log in $(SYNTH_DIR)"
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(SYNTH_DIR) DESIGN_NAME=$(DESIGN) DESIGN_LIST=$(CURDIR)/$(DESIGN_LIST) \
	  SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 NUM_CORES=$(NUM_CORES) synth
	@echo "synth: cells per unit"
	@awk '/=== design hierarchy ===/ {on = 1} on && /^ *[0-9]/ {seen = 1} \
	  on && seen && /^ *$$/ {exit} on' \
	  $(SYNTH_DIR)/reports/asap7/$(DESIGN)/base/synth_stat.txt
	@echo "synth: timing at the slow corner, report in $(SYNTH_DIR)/sta.log"
	RESULTS=$(CURDIR)/$(SYNTH_DIR) DESIGN=$(DESIGN) sta -no_init -exit syn/sta.tcl 2>&1 \
	  | grep -v "^Warning 1212" > $(SYNTH_DIR)/sta.log
	@grep -E "^(tns|wns|timing:)" $(SYNTH_DIR)/sta.log
	@echo "synth: slack of each unit, report in $(SYNTH_DIR)/units.log"
	RESULTS=$(CURDIR)/$(SYNTH_DIR) DESIGN=$(DESIGN) sta -no_init -exit syn/units.tcl 2>&1 \
	  | grep -v "^Warning 1212" > $(SYNTH_DIR)/units.log
	@grep -E "^(unit:|units: (PASS|FAIL))" $(SYNTH_DIR)/units.log || \
	  { echo "synth: FAIL, no per-unit report"; exit 1; }
	@grep -q "^timing: PASS" $(SYNTH_DIR)/sta.log || { echo "synth: FAIL, negative slack"; exit 1; }
	@grep -q "^units: PASS" $(SYNTH_DIR)/units.log || { echo "synth: FAIL, negative slack in a unit"; exit 1; }
	@echo "synth: PASS"

pnr:
	@$(call need,openroad yosys)
	@$(need_flow)
	@test -f $(DESIGN_LIST) || { echo "pnr: FAIL, $(DESIGN_LIST) does not exist"; exit 1; }
	@echo "pnr: $(DESIGN) with parameters '$(PNR_PARAMS)', log in $(PNR_DIR)"
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) DESIGN_NAME=$(DESIGN) DESIGN_LIST=$(CURDIR)/$(DESIGN_LIST) \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" NUM_CORES=$(NUM_CORES) \
	  RULES_JSON=$(CURDIR)/syn/pnr/rules.json metadata
	@echo "pnr: PASS, routed with no DRC error and no negative setup or hold slack"

# Each unit gets its own work folder, log and metadata check. A failing unit
# does not stop the others, and the table decides the result. A unit that is
# routed but fails a rule still gets its corner report, so that the table
# gives its slacks and corners.log its worst paths.
pnr-units:
	@$(call need,openroad yosys $(PYTHON))
	@$(need_flow)
	@failed=""; \
	for unit in $(UNITS); do \
	  work=$(abspath $(PNR_UNITS_DIR))/$$unit; \
	  params='$(foreach unit,$(UNITS),$(unit)=$(PNR_PARAMS_$(unit));)'; \
	  params=$$(echo "$$params" | tr ';' '\n' | sed -n "s/^ *$$unit=//p"); \
	  util='$(foreach unit,$(UNITS),$(unit)=$(PNR_UTIL_$(unit));)'; \
	  util=$$(echo "$$util" | tr ';' '\n' | sed -n "s/^ *$$unit=//p"); \
	  hold='$(foreach unit,$(UNITS),$(unit)=$(PNR_HOLD_MARGIN_$(unit));)'; \
	  hold=$$(echo "$$hold" | tr ';' '\n' | sed -n "s/^ *$$unit=//p"); \
	  mkdir -p $$work; \
	  echo "$(RTL_COMMIT)" > $$work/rtl_commit.txt; \
	  echo "$$params" > $$work/params.txt; \
	  echo "pnr-units: $$unit with parameters '$$params' on $(NUM_CORES) cores, log in $$work/flow.log"; \
	  flow="$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$$work DESIGN_NAME=$$unit \
	    DESIGN_LIST=$(CURDIR)/rtl/inline.f NUM_CORES=$(NUM_CORES) \
	    $${util:+CORE_UTILIZATION=$$util} $${hold:+HOLD_SLACK_MARGIN=$$hold}"; \
	  $$flow VERILOG_TOP_PARAMS="$$params" RULES_JSON=$(CURDIR)/syn/pnr/rules.json \
	    metadata > $$work/flow.log 2>&1 \
	    || { echo "pnr-units: $$unit stopped or failed a rule, see $$work/flow.log"; \
	      failed="$$failed $$unit"; }; \
	  if [ $$work/results/asap7/$$unit/base/6_final.odb -nt $$work/params.txt ]; then \
	    $$flow VERILOG_TOP_PARAMS="$$params" RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl \
	      RUN_LOG_NAME_STEM=corners run > $$work/corners.log 2>&1 \
	      || { echo "pnr-units: $$unit corner report failed, see $$work/corners.log"; \
	        failed="$$failed $$unit"; }; \
	  fi; \
	  echo "pnr-units: $$unit done"; \
	done; \
	$(PYTHON) scripts/pnr_table.py --dir $(PNR_UNITS_DIR) $(UNITS) || failed="$$failed table"; \
	test -z "$$failed" || { echo "pnr-units: FAIL,$$failed"; exit 1; }
	@echo "pnr-units: PASS"

# The table of the unit layouts, then one of each hierarchical layout
PNR_HIER_UNITS ?= mrm_corr mrm_mf

pnr-table:
	@$(call need,$(PYTHON))
	@failed=""; \
	$(PYTHON) scripts/pnr_table.py --dir $(PNR_UNITS_DIR) $(UNITS) || failed="$$failed units"; \
	for unit in $(PNR_HIER_UNITS); do \
	  blocks=$$(sed -n 's/^export BLOCKS *= *//p' syn/pnr/hier/$$unit/config.mk); \
	  echo "pnr-table: $$unit with blocks $$blocks as macros, from $(PNR_HIER_DIR)/$$unit"; \
	  $(PYTHON) scripts/pnr_table.py --dir $(PNR_HIER_DIR) --hier $$unit $$blocks || \
	    failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr-table: FAIL,$$failed"; exit 1; }
	@echo "pnr-table: PASS"

# A unit laid out with hard blocks has a config.mk in syn/pnr/hier/<unit>
# that names its BLOCKS, and one in syn/pnr/hier/<unit>/<block> for each
# block. Every block is routed and abstracted first, and then the unit with
# the blocks as macros, all in one work folder as the flow's BLOCKS rule
# expects. PNR_BLOCK_JOBS runs that many blocks at once, each on
# NUM_CORES / PNR_BLOCK_JOBS cores. A block that is routed but fails a rule
# is still abstracted and the unit still runs, so that its table row gives
# the slacks. The abstract has one timing model per corner, and the slow one
# is copied to the _typ model that the unit's synthesis reads. PNR_BLOCKS
# runs only the named blocks, whose folders need not be in BLOCKS, and not
# the unit. PNR_UNIT_ONLY=1 runs only the unit, on the abstracts that the
# blocks already have, and a block that failed a rule keeps its mark. The
# unit's synthesis reads syn/pnr/hier/unit_glue.py's netlist of its own
# logic, with the parameters applied and none on the block instances, and
# that script stops the run if an instance's parameters differ from its
# block's layout. Each design's <name>.rtl_commit.txt gives the commit that
# its last synthesis read. A run with the parameters of the folder's last
# run resumes it, and one with other parameters needs an empty folder,
# because the flow does not see a parameter change.
PNR_HIER_DIR ?= build/pnr-hier
PNR_BLOCK_JOBS ?= 1
PNR_BLOCKS ?=
PNR_UNIT_ONLY ?= 0
UNIT ?= mrm_derot

pnr-hier:
	@$(call need,openroad yosys $(PYTHON))
	@$(need_flow)
	@test -f syn/pnr/hier/$(UNIT)/config.mk || \
	  { echo "pnr-hier: FAIL, syn/pnr/hier/$(UNIT)/config.mk does not exist"; exit 1; }
	@work=$(abspath $(PNR_HIER_DIR))/$(UNIT); \
	config=$(CURDIR)/syn/pnr/hier/$(UNIT); \
	blocks="$(PNR_BLOCKS)"; \
	if [ -z "$$blocks" ]; then blocks=$$(sed -n 's/^export BLOCKS *= *//p' $$config/config.mk); fi; \
	test -n "$$blocks" || { echo "pnr-hier: FAIL, no BLOCKS in $$config/config.mk"; exit 1; }; \
	block_cores=$$(( $(NUM_CORES) / $(PNR_BLOCK_JOBS) > 0 ? $(NUM_CORES) / $(PNR_BLOCK_JOBS) : 1 )); \
	mkdir -p $$work; \
	if [ ! -f $$work/params.txt ] || [ "$$(cat $$work/params.txt)" != "$(PNR_PARAMS)" ]; then \
	  echo "$(RTL_COMMIT)" > $$work/rtl_commit.txt; \
	  echo "$(PNR_PARAMS)" > $$work/params.txt; \
	fi; \
	flow="$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile WORK_HOME=$$work \
	  DESIGN_LIST=$(CURDIR)/rtl/inline.f RULES_JSON=$(CURDIR)/syn/pnr/rules.json"; \
	run_block() { \
	  block=$$1; \
	  results=$$work/results/asap7/$(UNIT)_$$block/base; \
	  step() { $$flow DESIGN_CONFIG=$$config/$$block/config.mk UNIT_PARAMS="$(PNR_PARAMS)" \
	    NUM_CORES=$$block_cores "$$@"; }; \
	  echo "pnr-hier: block $$block on $$block_cores cores, log in $$work/$$block.log"; \
	  step metadata > $$work/$$block.log 2>&1 || \
	    { echo "pnr-hier: block $$block stopped or failed a rule, see $$work/$$block.log"; \
	      touch $$work/$$block.failed; }; \
	  if [ -f $$results/1_2_yosys.v -a ! $$work/$$block.rtl_commit.txt -nt $$results/1_2_yosys.v ]; then \
	    echo "$(RTL_COMMIT)" > $$work/$$block.rtl_commit.txt; \
	  fi; \
	  if [ ! $$results/6_final.odb -nt $$work/params.txt ]; then return 0; fi; \
	  step RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=corners run \
	    > $$work/$$block.corners.log 2>&1 || \
	    { echo "pnr-hier: block $$block corner report failed, see $$work/$$block.corners.log"; \
	      touch $$work/$$block.failed; }; \
	  step generate_abstract >> $$work/$$block.log 2>&1 && \
	    test -f $$results/$${block}_WC.lib -a -f $$results/$${block}_BC.lib -a -f $$results/$$block.lef && \
	    cp -p $$results/$${block}_WC.lib $$results/$${block}_typ.lib || \
	    { echo "pnr-hier: block $$block has no abstract, see $$work/$$block.log"; \
	      touch $$work/$$block.failed; return 0; }; \
	  echo "pnr-hier: block $$block done"; \
	}; \
	failed=""; running=0; \
	if [ "$(PNR_UNIT_ONLY)" = 1 ]; then \
	  echo "pnr-hier: blocks not run, PNR_UNIT_ONLY=1 takes their abstracts as they are"; \
	else \
	  for block in $$blocks; do \
	    rm -f $$work/$$block.failed $$work/results/asap7/$(UNIT)_$$block/base/$${block}_typ.lib; \
	  done; \
	  for block in $$blocks; do \
	    if [ $(PNR_BLOCK_JOBS) -gt 1 ]; then \
	      run_block $$block & \
	      running=$$((running + 1)); \
	      if [ $$running -ge $(PNR_BLOCK_JOBS) ]; then wait -n || true; running=$$((running - 1)); fi; \
	    else \
	      run_block $$block; \
	    fi; \
	  done; \
	  wait; \
	fi; \
	missing=""; \
	for block in $$blocks; do \
	  if [ -f $$work/$$block.failed ]; then failed="$$failed $$block"; fi; \
	  if [ ! -f $$work/results/asap7/$(UNIT)_$$block/base/$${block}_typ.lib ]; then \
	    missing="$$missing $$block"; \
	  fi; \
	done; \
	if [ -n "$(PNR_BLOCKS)" ]; then \
	  echo "pnr-hier: $(UNIT) not run, because PNR_BLOCKS names the blocks to run alone"; \
	elif [ -z "$$missing" ]; then \
	  glue=(); \
	  for block in $$blocks; do \
	    params=$$($$flow DESIGN_CONFIG=$$config/$$block/config.mk UNIT_PARAMS="$(PNR_PARAMS)" \
	      print-VERILOG_TOP_PARAMS | sed -n 's/^VERILOG_TOP_PARAMS: *//p'); \
	    glue+=(--block $$block "$$params"); \
	  done; \
	  echo "pnr-hier: $(UNIT) netlist with bare block instances, log in $$work/$(UNIT).glue.log"; \
	  if ! $(PYTHON) syn/pnr/hier/unit_glue.py --top $(UNIT) --list rtl/inline.f \
	      --params "$(PNR_PARAMS)" "$${glue[@]}" --out $$work/glue/$(UNIT).v \
	      > $$work/$(UNIT).glue.log 2>&1; then \
	    echo "pnr-hier: $(UNIT) netlist failed, see $$work/$(UNIT).glue.log"; \
	    failed="$$failed $(UNIT)"; \
	  else \
	    echo "pnr-hier: $(UNIT) with blocks $$blocks on $(NUM_CORES) cores, log in $$work/$(UNIT).log"; \
	    top() { $$flow DESIGN_CONFIG=$$config/config.mk NUM_CORES=$(NUM_CORES) "$$@"; }; \
	    top metadata > $$work/$(UNIT).log 2>&1 || \
	      { echo "pnr-hier: $(UNIT) stopped or failed a rule, see $$work/$(UNIT).log"; failed="$$failed $(UNIT)"; }; \
	    synth=$$work/results/asap7/$(UNIT)/base/1_2_yosys.v; \
	    if [ -f $$synth -a ! $$work/$(UNIT).rtl_commit.txt -nt $$synth ]; then \
	      echo "$(RTL_COMMIT)" > $$work/$(UNIT).rtl_commit.txt; \
	    fi; \
	    if [ $$work/results/asap7/$(UNIT)/base/6_final.odb -nt $$work/params.txt ]; then \
	      top RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=corners run \
	        > $$work/$(UNIT).corners.log 2>&1 || \
	        { echo "pnr-hier: $(UNIT) corner report failed, see $$work/$(UNIT).corners.log"; \
	          failed="$$failed $(UNIT)"; }; \
	    fi; \
	  fi; \
	else \
	  echo "pnr-hier: $(UNIT) not run, because blocks$$missing have no abstract"; \
	  failed="$$failed $(UNIT)"; \
	fi; \
	$(PYTHON) scripts/pnr_table.py --dir $(PNR_HIER_DIR) --hier $(UNIT) \
	  $(if $(PNR_BLOCKS),--blocks-only) $$blocks || failed="$$failed table"; \
	test -z "$$failed" || { echo "pnr-hier: FAIL,$$failed"; exit 1; }
	@echo "pnr-hier: PASS"

gls:
	@$(need_flow)
	scripts/gls.sh $(UNIT) $(PNR_UNITS_DIR) build/gls/$(UNIT)

# Rate runs on 2,000 frames and rate and timestamp runs at up to 16,384
# pulses, too long for CI
FULL_PULSES ?= 16384
FULL_FRAMES ?= 2000
FULL_JOBS ?= $(shell nproc)
# Counted frames of the delayed-copy attack, which has no target
EXTRA_FRAMES ?= $(FULL_FRAMES)
# Seed set of the rate runs; the thresholds were chosen on seed set 11
RATES_SEED ?= 12

.PHONY: rates rates-full ts-full fp-error
rates:
	@$(call need,$(PYTHON))
	@mkdir -p build/rates
	$(PYTHON) -m dv.model.rates --frames $(FULL_FRAMES) --extra-frames $(EXTRA_FRAMES) \
	  --seed $(RATES_SEED) --jobs $(FULL_JOBS) --save build/rates/rates.pkl 2>&1 | \
	  tee build/rates/rates.log

rates-full:
	@$(call need,$(PYTHON))
	@mkdir -p build/rates
	$(PYTHON) -m dv.model.rates --frames $(FULL_FRAMES) --max-pulses $(FULL_PULSES) \
	  --extra-frames $(EXTRA_FRAMES) --seed $(RATES_SEED) --jobs $(FULL_JOBS) \
	  --save build/rates/full.pkl 2>&1 | tee build/rates/full.log

ts-full:
	@$(call need,$(PYTHON))
	@mkdir -p build/rates
	$(PYTHON) -m dv.model.ts_accuracy --frames $(FULL_FRAMES) --max-pulses $(FULL_PULSES) \
	  --jobs $(FULL_JOBS) 2>&1 | tee build/rates/ts_full.log

fp-error:
	@$(call need,$(PYTHON))
	@mkdir -p build/rates
	$(PYTHON) -m dv.model.fp_error --frames $(FULL_FRAMES) --max-pulses $(FULL_PULSES) \
	  --jobs $(FULL_JOBS) 2>&1 | tee build/rates/fp_error.log

clean:
	rm -rf build/sim build/test build/elab build/coverage build/formal build/mutants \
	  build/synth build/pnr build/gls build/ccache
