# Proofs with SymbiYosys. Each entry is FILE.TASK for dv/formal/FILE.sby, and
# each prints one PASS or FAIL line. A bounded check names its depth on the
# line. Anything but a PASS from sby (a counterexample, an undecided proof, an
# error or a time-out) is a FAIL.

FORMAL_TIMEOUT ?= 1800
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2
# Checks that end inside the CI time budget
FORMAL_CHECKS := \
  xbar.wait \
  xbar.route \
  xbar.fifo_bounded \
  xbar.switch \
  window.once \
  window.expected \
  recon.d3

# Checks that are open: undecided within hours, or a property that states a
# rule the replay protocol no longer has. README.rst says why for each one.
# They run with `make formal-open` and are listed as known issues.
FORMAL_OPEN_CHECKS := \
  xbar.fifo \
  release.word \
  release.word_bounded \
  recon.d5 \
  recon.d5_raw \
  recon.d5_sparse \
  recon.d5_rice

.PHONY: formal formal-open

formal-open:
	@$(MAKE) --no-print-directory formal FORMAL_CHECKS="$(FORMAL_OPEN_CHECKS)"

# Yosys's abc hangs when TMPDIR is long, so every run uses /tmp
formal:
	@failed=0; \
	for tool in $(FORMAL_TOOLS); do \
	  if ! command -v $$tool > /dev/null 2>&1; then \
	    echo "FAIL formal:setup ($$tool not found)"; failed=1; \
	  fi; \
	done; \
	for check in $(FORMAL_CHECKS); do \
	  file=$${check%%.*}; task=$${check#*.}; \
	  dir=$(BUILD)/formal/$$file-$$task; \
	  mode=$$(sed -n -e "s/^$$task: mode \([a-z]*\)/\1/p" -e "s/^mode \([a-z]*\)/\1/p" \
	    dv/formal/$$file.sby 2> /dev/null | head -n 1); \
	  depth=$$(sed -n -e "s/^$$task: depth \([0-9]*\)/\1/p" -e "s/^depth \([0-9]*\)/\1/p" \
	    dv/formal/$$file.sby 2> /dev/null | head -n 1); \
	  if [ "$$mode" = bmc ]; then kind="bounded, depth $$depth"; else kind=unbounded; fi; \
	  mkdir -p $(BUILD)/formal; rm -rf $$dir; \
	  if [ ! -f dv/formal/$$file.sby ]; then \
	    echo "FAIL formal:$$file-$$task (no dv/formal/$$file.sby)"; failed=1; \
	  elif TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f dv/formal/$$file.sby $$task -d $$dir \
	      > $(BUILD)/formal/$$file-$$task.log 2>&1 && \
	      grep -q 'DONE (PASS, rc=0)' $$dir/logfile.txt; then \
	    echo "PASS formal:$$file-$$task ($$kind)"; \
	  else \
	    status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$dir/logfile.txt 2>/dev/null | tail -n 1); \
	    echo "FAIL formal:$$file-$$task ($${status:-no result}; log: $(BUILD)/formal/$$file-$$task.log)"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
