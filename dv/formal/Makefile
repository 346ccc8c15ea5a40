# Run every proof in this folder
#
# Each <name>.sby runs here with its work folder in build/formal/<name>
# (build/formal/<name>_<task> for a file with tasks). A proof passes only
# when sby exits 0 and every status file it wrote says PASS.

OUT := ../../build/formal
SBY_FILES := $(sort $(wildcard *.sby))
PROOFS ?= $(SBY_FILES:.sby=)

.PHONY: all
all:
	@command -v sby >/dev/null || { echo "formal: FAIL, sby not found on PATH"; exit 2; }
	@command -v yosys >/dev/null || { echo "formal: FAIL, yosys not found on PATH"; exit 2; }
	@test -n "$(PROOFS)" || { echo "formal: FAIL, no .sby file in dv/formal"; exit 1; }
	@mkdir -p $(OUT)
	@failed=""; \
	for proof in $(PROOFS); do \
	  echo "formal: $$proof (log $(OUT)/$$proof.log)"; \
	  rm -rf $(OUT)/$$proof $(OUT)/$$proof\_*; \
	  sby -f --prefix $(OUT)/$$proof $$proof.sby > $(OUT)/$$proof.log 2>&1; \
	  code=$$?; \
	  statuses=$$(cat $(OUT)/$$proof/status $(OUT)/$$proof\_*/status 2>/dev/null | awk '{print $$1}'); \
	  grep "summary:\|DONE" $(OUT)/$$proof.log | sed 's/^/formal:   /'; \
	  if [ $$code -ne 0 ] || [ -z "$$statuses" ] || echo "$$statuses" | grep -qv '^PASS$$'; then \
	    echo "formal: FAIL $$proof (sby exit $$code, status $$(echo $$statuses))"; \
	    failed="$$failed $$proof"; \
	  else \
	    echo "formal: PASS $$proof"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: FAIL:$$failed"; exit 1; fi; \
	echo "formal: PASS, $(words $(PROOFS)) proofs"
