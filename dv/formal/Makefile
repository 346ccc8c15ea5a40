# Run every proof in this folder
#
# Each task of each <name>.sby runs as its own job, up to FORMAL_JOBS at a
# time, with its work folder in build/formal/<name> (build/formal/<name>_<task>
# for a file with tasks). A task passes only when sby exits 0 and its status
# file says PASS. Each task names its own work folder, so that it also keeps
# its own status database: tasks of one file that share a database can fail
# with a disk I/O error when they start together.

OUT := ../../build/formal
SBY_FILES := $(sort $(wildcard *.sby))
PROOFS ?= $(SBY_FILES:.sby=)
FORMAL_JOBS ?= $(shell nproc)

# List the tasks of a file, one <name>@<task> each, or <name> without tasks
tasks_of = $(shell awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $$1}' $(1).sby)
run_names = $(if $(call tasks_of,$(1)),$(addprefix $(1)@,$(call tasks_of,$(1))),$(1))
RUNS := $(foreach proof,$(PROOFS),$(call run_names,$(proof)))

.PHONY: all runs
all:
	@command -v sby >/dev/null || { echo "formal: FAIL, sby not found on PATH"; exit 2; }
	@command -v yosys >/dev/null || { echo "formal: FAIL, yosys not found on PATH"; exit 2; }
	@test -n "$(RUNS)" || { echo "formal: FAIL, no .sby file in dv/formal"; exit 1; }
	@mkdir -p $(OUT)
	@rm -f $(addprefix $(OUT)/,$(addsuffix .result,$(RUNS)))
	@echo "formal: $(words $(RUNS)) tasks, $(FORMAL_JOBS) at a time"
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) runs
	@failed=""; \
	for run in $(RUNS); do \
	  test -f $(OUT)/$$run.result || { failed="$$failed $$run"; continue; }; \
	  grep -q '^PASS' $(OUT)/$$run.result || failed="$$failed $$run"; \
	done; \
	echo "formal: results"; cat $(addprefix $(OUT)/,$(addsuffix .result,$(RUNS))) 2>/dev/null | \
	  sed 's/^/formal:   /'; \
	if [ -n "$$failed" ]; then echo "formal: FAIL:$$failed"; exit 1; fi; \
	echo "formal: PASS, $(words $(RUNS)) tasks of $(words $(PROOFS)) proofs"

runs: $(addprefix run-,$(RUNS))

# Run one task and write its one-line result
run-%:
	@run=$*; proof=$${run%%@*}; task=$$(echo $$run | sed -n 's/^[^@]*@//p'); \
	dir=$(OUT)/$$proof$${task:+_$$task}; log=$(OUT)/$$run.log; \
	rm -rf $$dir; \
	echo "formal: start $$run (log $$log)"; \
	start=$$(date +%s); \
	sby -f -d $$dir $$proof.sby $$task > $$log 2>&1; \
	code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk '{print $$1; exit}' $$dir/status 2>/dev/null); \
	if [ $$code -eq 0 ] && [ "$$status" = PASS ]; then \
	  echo "PASS $$run $${seconds} s" > $(OUT)/$$run.result; \
	else \
	  echo "FAIL $$run $${seconds} s, sby exit $$code, status '$$status'" > $(OUT)/$$run.result; \
	  grep -E "failed assertion|Assert failed|ERROR" $$log | head -5 | sed "s/^/formal:   $$run: /"; \
	fi; \
	echo "formal: $$(cat $(OUT)/$$run.result)"
