# Synthesis (make synth) and layout (make pnr) with gatesyn, laypnr under
# OpenROAD-flow-scripts, and eqcheck. The top-level Makefile includes this
# file and provides BUILD, BUILDS, <build>_FILES, _TOP and _PARAMS and check.

FLOW_HOME ?= /opt/orfs/flow
FLOW_THREADS ?= 4
# The receive build at 8 links and 8 ports took 21 minutes with the machine
# lightly shared, and over twice that with every core busy
SYNTH_TIMEOUT ?= 5400
PNR_TIMEOUT ?= 7200
SDC := syn/constraints.sdc
LAYOUT_CONFIG := syn/config.mk

# Layout sizes
LAYOUT_BUILDS := tx rx
tx_LAYOUT_PARAMS :=
rx_LAYOUT_PARAMS := NUM_LINKS=2 NUM_PORTS=2

# $(call SYNTH_CMD,NAME,FILELIST,TOP,OUTDIR,PARAMETERS)
SYNTH_CMD = env THREADS=$(FLOW_THREADS) FLOW_HOME=$(FLOW_HOME) \
  gatesyn tools/synth.tcl $(1) $(3) $(2) $(SDC) $(4) $(5)

# $(call SETUP_CHECK,NAME,SUMMARY): the layout estimate of the slow corner must not be negative
define SETUP_CHECK
slack=$$(sed -n 's/.*worst setup slack \([-0-9.]*\) ps by the layout estimate.*/\1/p' $(2) 2>/dev/null); \
if [ -z "$$slack" ]; then \
  echo "FAIL $(1) (no slack in $(2))"; failed=1; \
elif awk "BEGIN { exit !($$slack < 0) }"; then \
  echo "FAIL $(1) (worst setup slack $$slack ps)"; failed=1; \
else \
  echo "PASS $(1) (worst setup slack $$slack ps)"; \
fi;
endef

.PHONY: synth pnr

# $(call SYNTH_RUN,NAME,OUTDIR,COMMAND): one synthesis under the time limit,
# then one PASS or FAIL line from its summary
define SYNTH_RUN
mkdir -p $(2); rm -f $(2)/summary.txt; start=$$(date +%s); \
if timeout $(SYNTH_TIMEOUT) $(3) > $(2)/synth.log 2>&1; then status=0; else status=$$?; fi; \
cat $(2)/summary.txt 2>/dev/null; \
sh tools/synth_verdict.sh $(1) $(2)/summary.txt $$status $$(( $$(date +%s) - start )) \
  $(2)/synth.log || failed=1;
endef

synth:
	@failed=0; \
	$(foreach b,$(BUILDS), \
	  $(call SYNTH_RUN,synth:$(b),$(BUILD)/synth/$(b), \
	    $(call SYNTH_CMD,$(b),$($(b)_FILES),$($(b)_TOP),$(BUILD)/synth/$(b),$(patsubst -G%,%,$($(b)_PARAMS))))) \
	exit $$failed

# Layout: netlist, the stock flow to GDS, sign-off checks, equivalence
LAYOUT_DIR = $(abspath $(BUILD))/pnr/$(1)
LAYOUT_RESULTS = $(call LAYOUT_DIR,$(1))/results/asap7/$(1)/base
LAYOUT_REPORTS = $(call LAYOUT_DIR,$(1))/reports/asap7/$(1)/base
LAYOUT_LOGS = $(call LAYOUT_DIR,$(1))/logs/asap7/$(1)/base

# $(call LAYOUT_CMD,NAME,TARGETS)
LAYOUT_CMD = $(MAKE) --no-print-directory -C $(call LAYOUT_DIR,$(1)) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) LAYOUT_BUILD=$(1) FLOW_HOME=$(FLOW_HOME) \
  WORK_HOME=$(call LAYOUT_DIR,$(1)) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(FLOW_THREADS) \
  SYNTH_NETLIST_FILES=$(call LAYOUT_DIR,$(1))/synth/netlist.v $(2)

# $(call EQUIV_CMD,NAME,TOP)
EQUIV_CMD = env EQUIV_DIR=$(call LAYOUT_DIR,$(1))/equiv SYNTH_DIR=$(call LAYOUT_DIR,$(1))/synth \
  NETLIST=$(call LAYOUT_RESULTS,$(1))/6_final.v FLOW_HOME=$(FLOW_HOME) THREADS=$(FLOW_THREADS) \
  sh tools/equiv.sh $(2)

pnr: CHECK_TIMEOUT = $(PNR_TIMEOUT)
pnr:
	@failed=0; \
	$(foreach b,$(LAYOUT_BUILDS), \
	  mkdir -p $(call LAYOUT_DIR,$(b)); \
	  rm -f $(call LAYOUT_DIR,$(b))/synth/summary.txt; \
	  $(call check,pnr:$(b):synth,$(call LAYOUT_DIR,$(b))/synth/synth.log, \
	    $(call SYNTH_CMD,$(b),$($(b)_FILES),$($(b)_TOP),$(call LAYOUT_DIR,$(b))/synth,$($(b)_LAYOUT_PARAMS))) \
	  $(call SETUP_CHECK,pnr:$(b):synth:setup,$(call LAYOUT_DIR,$(b))/synth/summary.txt) \
	  $(call check,pnr:$(b):flow,$(call LAYOUT_DIR,$(b))/flow.log,$(call LAYOUT_CMD,$(b),finish)) \
	  $(call check,pnr:$(b):signoff,$(call LAYOUT_DIR,$(b))/signoff.log, \
	    $(call LAYOUT_CMD,$(b),run RUN_SCRIPT=$(abspath syn/signoff.tcl))) \
	  grep -E '^(PASS|FAIL) ' $(call LAYOUT_DIR,$(b))/signoff.log | sed 's/^\([A-Z]*\) /\1 pnr:$(b):/'; \
	  $(call check,pnr:$(b):equiv,$(call LAYOUT_DIR,$(b))/equiv.log,$(call EQUIV_CMD,$(b),$($(b)_TOP))) ) \
	exit $$failed
