# Synthesis (make synth) and layout (make pnr) with gatesyn, laypnr under
# OpenROAD-flow-scripts, and eqcheck. The top-level Makefile includes this
# file and provides BUILD, BUILDS, <build>_FILES, _TOP and _PARAMS and check.

FLOW_HOME ?= /opt/orfs/flow
FLOW_THREADS ?= 4
# The receive build at 8 links and 8 ports took 21 minutes with the machine
# lightly shared, and over twice that with every core busy
SYNTH_TIMEOUT ?= 5400
# The receive layout at two links and two ports took over two hours to reach
# global routing on a loaded machine
PNR_TIMEOUT ?= 14400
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

.PHONY: synth pnr pnr-gate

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

# Netlist runs: the kit's cell models, specify blocks off, the macro's simulation model
CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) $(CELL_MODEL_DIR)/empty.v
GATE_SIM = poppy sim --timescale 1ns/1ps -nospecify --seed 1
GATE_ROUNDS ?= 30
GATE_CASE ?= dv/tests/cases/gate_2x2_raw.json
GATE_PAIR_CASE ?= dv/tests/cases/gate_2x2_pair.json
tx_GATE_DEFINES :=
rx_GATE_DEFINES := +define+KSC_GATE_RX

# The testbench sets NUM_LINKS and NUM_PORTS on the receive build, so the copy
# of each netlist gets them as unused parameters, at the layout size.
# $(call GATE_NETLIST,NAME)
GATE_NETLIST = $(call LAYOUT_DIR,$(1))/gate/netlist.v
GATE_NETLIST_CMD = sh -c 'mkdir -p $(call LAYOUT_DIR,$(1))/gate && \
  sed "s/^module $(2)(/module $(2) \#(parameter int unsigned NUM_LINKS = 2, parameter int unsigned NUM_PORTS = 2) (/" \
  $(call LAYOUT_DIR,$(1))/synth/netlist.v > $(call GATE_NETLIST,$(1)) && \
  grep -q "^module $(2) \#" $(call GATE_NETLIST,$(1))'

# $(call GATE_CASE_CMD,NAME,CASE,FOLDER): one back-to-back case, the other build from RTL
GATE_CASE_CMD = python3 dv/tb/run_case.py --rounds $(GATE_ROUNDS) $(2) $(call LAYOUT_DIR,$(1))/gate/$(3) -- \
  $(GATE_SIM) -f dv/gate/tb_$(1)_netlist.f $(call GATE_NETLIST,$(1)) $(CELL_MODELS) \
  --top tb_ksc_top -GNUM_LINKS=2 -GNUM_PORTS=2

# $(call GATE_RESET_CMD,NAME): reset from X, control outputs known afterwards
GATE_RESET_OUT = $(call LAYOUT_DIR,$(1))/gate/reset.out
GATE_RESET_CMD = sh -c '$(GATE_SIM) $($(1)_GATE_DEFINES) -f dv/gate/tb_reset.f $(call GATE_NETLIST,$(1)) \
  $(CELL_MODELS) --top tb_ksc_gate_reset > $(GATE_RESET_OUT) 2>&1; status=$$?; cat $(GATE_RESET_OUT); \
  [ $$status -eq 0 ] && grep -qx "TEST PASSED" $(GATE_RESET_OUT)'

# $(call GATE_CHECKS,NAME) on the synthesized netlist of a layout
define GATE_CHECKS
$(call check,pnr:$(1):gate:netlist,$(call LAYOUT_DIR,$(1))/gate/netlist.log,$(call GATE_NETLIST_CMD,$(1),$($(1)_TOP))) \
$(call check,pnr:$(1):gate:case,$(call LAYOUT_DIR,$(1))/gate/case.log,$(call GATE_CASE_CMD,$(1),$(GATE_CASE),case)) \
$(call check,pnr:$(1):gate:pair,$(call LAYOUT_DIR,$(1))/gate/pair.log,$(call GATE_CASE_CMD,$(1),$(GATE_PAIR_CASE),pair)) \
$(call check,pnr:$(1):gate:reset,$(call LAYOUT_DIR,$(1))/gate/reset.log,$(call GATE_RESET_CMD,$(1)))
endef

# $(call SIGNOFF_LINES,NAME): the sign-off script's verdicts and size, a missing verdict fails
SIGNOFF_CHECKS = routed drc ports setup:WC hold:WC setup:BC hold:BC
define SIGNOFF_LINES
grep '^Layout: ' $(call LAYOUT_DIR,$(1))/signoff.log; \
for name in $(SIGNOFF_CHECKS); do \
  line=$$(grep -E "^(PASS|FAIL) $$name " $(call LAYOUT_DIR,$(1))/signoff.log 2>/dev/null | head -n 1); \
  if [ -z "$$line" ]; then echo "FAIL pnr:$(1):$$name (no verdict in $(call LAYOUT_DIR,$(1))/signoff.log)"; failed=1; \
  else echo "$$line" | sed 's/^\([A-Z]*\) /\1 pnr:$(1):/'; case "$$line" in FAIL*) failed=1;; esac; fi; \
done;
endef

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
	  $(call GATE_CHECKS,$(b)) \
	  $(call check,pnr:$(b):flow,$(call LAYOUT_DIR,$(b))/flow.log,$(call LAYOUT_CMD,$(b),finish)) \
	  $(call check,pnr:$(b):signoff,$(call LAYOUT_DIR,$(b))/signoff.log, \
	    $(call LAYOUT_CMD,$(b),run RUN_SCRIPT=$(abspath syn/signoff.tcl))) \
	  $(call SIGNOFF_LINES,$(b)) \
	  $(call check,pnr:$(b):equiv,$(call LAYOUT_DIR,$(b))/equiv.log,$(call EQUIV_CMD,$(b),$($(b)_TOP))) ) \
	exit $$failed

# Netlist runs alone, on the netlists that make pnr synthesized last
pnr-gate: CHECK_TIMEOUT = $(PNR_TIMEOUT)
pnr-gate:
	@failed=0; \
	$(foreach b,$(LAYOUT_BUILDS),$(call GATE_CHECKS,$(b))) \
	exit $$failed
