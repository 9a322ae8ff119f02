# Kagu-SCL checks. Every target prints one PASS or FAIL line per check and
# writes only under $(BUILD).

include tools/tools.mk
include tools/flow.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk

# Run every requested target even when an earlier one fails
MAKEFLAGS += --keep-going

BUILD ?= build
CHECK_TIMEOUT ?= 600
TESTS ?=
CASE_ARGS ?=
TIMEOUT_SCALE ?= 1
TEST_JOBS ?= $(shell nproc)
# Cores per simulator build, a quarter of the jobs; each build holds that many job slots
TEST_BUILD_JOBS ?= $(shell echo $$(( $(TEST_JOBS) > 7 ? $(TEST_JOBS) / 4 : 1 )))

# Shipped builds: file list, top and parameters
BUILDS := tx rx
tx_FILES := rtl/tx.f
tx_TOP := ksc_tx_top
tx_PARAMS :=
rx_FILES := rtl/rx.f
rx_TOP := ksc_rx_top
rx_PARAMS := -GNUM_LINKS=8 -GNUM_PORTS=8

MODELS := $(sort $(wildcard dv/murphi/*.m))

# $(call check,NAME,LOG,COMMAND) runs one check under a time limit
define check
mkdir -p $(dir $(2)); \
if timeout $(CHECK_TIMEOUT) $(3) > $(2) 2>&1; then \
  echo "PASS $(1)"; \
else \
  status=$$?; failed=1; \
  if [ $$status -eq 124 ]; then reason="timed out"; else reason="exit status $$status"; fi; \
  echo "FAIL $(1) ($$reason; log: $(2))"; \
fi;
endef

.PHONY: all lint test elab model accept sweep latency pairstats seeds pair-full clean

all: lint test elab

lint:
	@failed=0; \
	$(foreach b,$(BUILDS), \
	  $(call check,lint:verilator:$(b),$(BUILD)/lint/verilator-$(b).log, \
	    $(call LINT_VERILATOR_CMD,$($(b)_FILES),$($(b)_TOP),$($(b)_PARAMS))) \
	  $(call check,lint:slang:$(b),$(BUILD)/lint/slang-$(b).log, \
	    $(call LINT_SLANG_CMD,$($(b)_FILES),$($(b)_TOP),$($(b)_PARAMS)))) \
	exit $$failed

elab:
	@failed=0; \
	$(foreach b,$(BUILDS), \
	  $(call check,elab:$(b),$(BUILD)/elab/$(b).log, \
	    $(call ELAB_CMD,$($(b)_FILES),$($(b)_TOP),$($(b)_PARAMS)))) \
	exit $$failed

test:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RANDOM_INIT_COMPILE='$(TEST_$(SIM)_RANDOM_INIT_COMPILE)' \
	TEST_RANDOM_INIT_RUN='$(TEST_$(SIM)_RANDOM_INIT_RUN)' \
	TEST_PLAIN_INIT_RUN='$(TEST_$(SIM)_PLAIN_INIT_RUN)' \
	TEST_QUICK_BUILD='$(TEST_$(SIM)_QUICK_BUILD)' \
	TEST_CASE_BUILD='$(TEST_$(SIM)_CASE_BUILD)' \
	python3 dv/run_tests.py --build $(BUILD)/test/$(SIM) --jobs $(TEST_JOBS) --build-jobs $(TEST_BUILD_JOBS) \
	  $(if $(TESTS),--only '$(TESTS)') $(if $(CASE_ARGS),--case-args '$(CASE_ARGS)') \
	  --timeout-scale $(TIMEOUT_SCALE)

# The longer pair-coding tests, outside CI, from their own list
pair-full:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RANDOM_INIT_COMPILE='$(TEST_$(SIM)_RANDOM_INIT_COMPILE)' \
	TEST_RANDOM_INIT_RUN='$(TEST_$(SIM)_RANDOM_INIT_RUN)' \
	TEST_PLAIN_INIT_RUN='$(TEST_$(SIM)_PLAIN_INIT_RUN)' \
	TEST_QUICK_BUILD='$(TEST_$(SIM)_QUICK_BUILD)' \
	TEST_CASE_BUILD='$(TEST_$(SIM)_CASE_BUILD)' \
	python3 dv/run_tests.py --build $(BUILD)/pair-full/$(SIM) --jobs $(TEST_JOBS) --build-jobs $(TEST_BUILD_JOBS) \
	  --list dv/tb/pair_full.list $(if $(TESTS),--only '$(TESTS)') --timeout-scale $(TIMEOUT_SCALE)

# Acceptance runs of use cases 1 and 4, outside CI: each prints its figures on lines of its own
ACCEPT_JOBS ?= $(shell nproc)
accept:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RANDOM_INIT_COMPILE='$(TEST_$(SIM)_RANDOM_INIT_COMPILE)' \
	TEST_RANDOM_INIT_RUN='$(TEST_$(SIM)_RANDOM_INIT_RUN)' \
	TEST_RESTART_NOTE='$(TEST_$(SIM)_RESTART_NOTE)' \
	python3 dv/tb/sweep.py accept --build $(BUILD)/accept/$(SIM) --jobs $(ACCEPT_JOBS) \
	  $(if $(TESTS),--only '$(TESTS)') $(PAIR_ARGS)

# Full-width density sweep and latency run, outside CI; the sweep runs nproc points at once
SWEEP_JOBS ?= $(shell nproc)
SWEEP_ROUNDS ?= 2000
SWEEP_ARGS ?=
# PAIR=auto reruns sweep, latency and accept with pair coding on and PAIR_SHARE of the events
# from measurement errors
PAIR ?=
PAIR_SHARE ?= 0.5
PAIR_ARGS = $(if $(PAIR),--pair $(PAIR) --share $(PAIR_SHARE))

sweep:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RESTART_NOTE='$(TEST_$(SIM)_RESTART_NOTE)' \
	python3 dv/tb/sweep.py density --build $(BUILD)/sweep/$(SIM) --jobs $(SWEEP_JOBS) \
	  --rounds $(SWEEP_ROUNDS) $(SWEEP_ARGS) $(PAIR_ARGS)

latency:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RESTART_NOTE='$(TEST_$(SIM)_RESTART_NOTE)' \
	python3 dv/tb/sweep.py latency --build $(BUILD)/sweep/$(SIM) --rounds $(SWEEP_ROUNDS) $(PAIR_ARGS)

# Payload, PAIR share and highest density with pair coding off and AUTO, outside CI
pairstats:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RESTART_NOTE='$(TEST_$(SIM)_RESTART_NOTE)' \
	python3 dv/tb/sweep.py pairstats --build $(BUILD)/pairstats/$(SIM) --jobs $(SWEEP_JOBS) \
	  --rounds $(SWEEP_ROUNDS) --share $(PAIR_SHARE) $(SWEEP_ARGS)

# Every test again on SEEDS seeds after its own, outside CI; SEED_ARGS passes --first or --leave-out
SEEDS ?= 10
SEED_ARGS ?=

seeds:
	@TEST_BUILD_CMD='$(TEST_$(SIM)_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_$(SIM)_RUN_CMD)' \
	TEST_RANDOM_INIT_COMPILE='$(TEST_$(SIM)_RANDOM_INIT_COMPILE)' \
	TEST_RANDOM_INIT_RUN='$(TEST_$(SIM)_RANDOM_INIT_RUN)' \
	TEST_PLAIN_INIT_RUN='$(TEST_$(SIM)_PLAIN_INIT_RUN)' \
	TEST_QUICK_BUILD='$(TEST_$(SIM)_QUICK_BUILD)' \
	TEST_CASE_BUILD='$(TEST_$(SIM)_CASE_BUILD)' \
	python3 dv/seed_sweep.py --build $(BUILD)/seeds/$(SIM) --jobs $(TEST_JOBS) --build-jobs $(TEST_BUILD_JOBS) \
	  --seeds $(SEEDS) $(if $(TESTS),--only '$(TESTS)') --timeout-scale $(TIMEOUT_SCALE) $(SEED_ARGS)

# Protocol models run outside CI; a missing model checker is a failure
model:
	@failed=0; \
	$(if $(MODELS),,echo "FAIL model:setup (no dv/murphi/*.m files)"; failed=1;) \
	$(foreach m,$(MODELS), \
	  $(call check,model:$(basename $(notdir $(m))),$(BUILD)/model/$(basename $(notdir $(m))).log, \
	    sh -c '$(call MODEL_GEN_CMD,$(m),$(BUILD)/model/$(basename $(notdir $(m))).c) && \
	    $(call MODEL_CC_CMD,$(BUILD)/model/$(basename $(notdir $(m))).c,$(BUILD)/model/$(basename $(notdir $(m)))) && \
	    timeout $(MODEL_TIMEOUT) $(BUILD)/model/$(basename $(notdir $(m)))')) \
	exit $$failed

# Register tables, packed layouts and the tests, targets and proofs that the documents name
.PHONY: docs
docs:
	@failed=0; \
	$(call check,docs,$(BUILD)/docs/check_docs.log,python3 dv/docs/check_docs.py) \
	exit $$failed

clean:
	rm -rf $(BUILD)
