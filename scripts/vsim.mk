# Verilator build and run of one testbench
#
# make -f scripts/vsim.mk NAME=<test> TOP=<tb top> FILES="<files or -f lists>"
#      [ARGS="<plusargs>"] [SEED=<n>] [COVERAGE=1] [QUICK=1] [BUILD_DIR=<folder>]
#      [VERILATOR_OPTIONS="<options>"]

NAME ?=
TOP ?=
FILES ?=
ARGS ?=
SEED ?= 1
COVERAGE ?= 0
QUICK ?= 0
VERILATOR_OPTIONS ?=

VERILATOR ?= verilator
SIM_DIR := build/sim/$(NAME)
# Tests of one binary name the first test's folder, which holds the build
BUILD_DIR := $(SIM_DIR)
MACRO_MODELS := -f rtl/common/macros_sim/macros_sim.f
CHECKERS := $(filter-out dv/checkers/mrm_binds.sv,$(sort $(wildcard dv/checkers/*.sv))) \
	dv/checkers/mrm_binds.sv

VERILATOR_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-initial unique --x-assign unique \
	-Wno-fatal -Irtl/include -j 2 --top-module $(TOP) -Mdir $(BUILD_DIR)/obj \
	-o $(TOP) $(VERILATOR_OPTIONS)

# Share compiled objects between testbenches through ccache where present.
# The cache sits in build/, so make clean removes it, and is capped because
# mostly Verilator's own run-time objects are found in it again.
OBJECT_CACHE := $(shell command -v ccache)
ifneq ($(OBJECT_CACHE),)
  export CCACHE_DIR ?= $(CURDIR)/build/ccache
  export CCACHE_MAXSIZE ?= 256M
endif

# Mutant runs, unit tests and the line coverage builds of the top-level
# testbenches (QUICK=1) simulate for far less time than an optimized build
# takes, so they compile without optimization
ifneq ($(MRM_QUICK_BUILD)$(filter 1,$(QUICK)),)
  BUILD_OPT := OPT_FAST=-O0 OPT_GLOBAL=-O0
endif

# Compile a unit test's model as one file. This takes less CPU time than the
# split build and leaves no precompiled headers, which take about 150 MB. A
# mutant build keeps the split, so that its copy recompiles only the file
# that the fault changes and takes the others from the cache.
ifeq ($(MRM_QUICK_BUILD)$(QUICK),1)
  BUILD_OPT += VM_PARALLEL_BUILDS=0
endif
VERILATOR_FLAGS += -MAKEFLAGS "$(BUILD_OPT) OBJCACHE=$(OBJECT_CACHE)"
ifeq ($(COVERAGE),1)
  VERILATOR_FLAGS += --coverage-line --coverage-user
  RUN_COVERAGE := +verilator+coverage+file+$(SIM_DIR)/coverage.dat
endif

.PHONY: all build run
all: run

build:
	@test -n "$(NAME)" -a -n "$(TOP)" -a -n "$(FILES)" || \
	  { echo "vsim: NAME, TOP and FILES are required"; exit 2; }
	@command -v $(VERILATOR) >/dev/null || { echo "vsim: $(VERILATOR) not found"; exit 2; }
	@command -v flock >/dev/null || { echo "vsim: flock not found"; exit 2; }
	@mkdir -p $(SIM_DIR) $(BUILD_DIR)
	@echo "vsim: building $(NAME) in $(BUILD_DIR) (top $(TOP), coverage $(COVERAGE))"
	@# Lock the build folder, because tests that share it may start together.
	@# Verilator skips a build whose sources and options are unchanged.
	flock $(BUILD_DIR)/.build.lock \
	  $(VERILATOR) $(VERILATOR_FLAGS) $(MACRO_MODELS) $(CHECKERS) $(FILES)
	@echo "vsim: build of $(NAME) done"

run: build
	@echo "vsim: running $(NAME) with seed $(SEED)"
	@rm -f $(SIM_DIR)/coverage.dat
	$(BUILD_DIR)/obj/$(TOP) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(RUN_COVERAGE) $(ARGS)
