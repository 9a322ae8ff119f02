# Proofs with SymbiYosys. Each entry is FILE.TASK for dv/formal/FILE.sby, and
# run_check.sh prints one PASS or FAIL line for it. A bounded check names its
# depth on the line. Anything but a PASS from sby (a counterexample, an
# undecided proof, an error or a time-out) is a FAIL.

FORMAL_TIMEOUT ?= 1800
# Half of the cores, at least one, so that a target run beside it keeps the rest;
# .ci/run runs the proofs alone and gives them every core
FORMAL_JOBS ?= $(shell n=$$(nproc); j=$$((n / 2)); [ $$j -ge 1 ] || j=1; echo $$j)
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla
# Checks that end inside the CI time budget
FORMAL_CHECKS := \
  xbar.wait \
  xbar.route \
  xbar.fifo \
  xbar.switch \
  window.once \
  window.expected \
  release.records \
  release.timing_short \
  release.timing_dense \
  release.timebase \
  release.timing_due \
  roundtrip.d3 \
  roundtrip.d5_raw \
  roundtrip.d5_sparse \
  roundtrip.pair_d3 \
  coder.extract_l0 \
  coder.extract_l1 \
  coder.extract_l2 \
  coder.extract_l3 \
  coder.extract_l4 \
  coder.extract_l5 \
  coder.extract_l6 \
  coder.extract_l7 \
  coder.select \
  coder.select_pair \
  coder.size_d3 \
  coder.pack \
  coder.gate \
  coder.emit_d3 \
  decode.d3 \
  pack.queue \
  pack.inputs \
  pack.reservation \
  pack.records \
  pack.final \
  ref.store \
  commit.bounded \
  ingest.queue \
  ingest.words \
  ingest.version

# Checks that are open: undecided within hours, or decided only in a run
# longer than the CI budget. README.rst says why for each one. They run with
# `make formal-open` and are listed as known issues.
FORMAL_OPEN_CHECKS := \
  release.timing \
  release.timing_long \
  recon.d3 \
  recon.d5 \
  recon.d5_raw \
  recon.d5_sparse \
  recon.d5_rice \
  recon.coder_d5_raw \
  recon.coder_d5_sparse \
  recon.coder_d5_rice \
  recon.coder_d5_auto \
  recon.spec_d5 \
  roundtrip.d5_auto \
  roundtrip.d5_rice \
  roundtrip.pair_d5_none \
  roundtrip.pair_d5_sparse \
  roundtrip.pair_d5_rice2 \
  roundtrip.pair_d5_rice3 \
  roundtrip.pair_d5_inner \
  coder.size_d5_alone \
  coder.size_d5_pair \
  coder.emit_pair_d3 \
  coder.emit_d5 \
  coder.emit_pair_d5 \
  decode.d5_raw \
  decode.d5_sparse \
  decode.d5_rice \
  front.d3 \
  front.fit_d3 \
  front.d5 \
  front.fit_d5 \
  front.fit_d5_raw \
  front.fit_d5_sparse \
  front.fit_d5_rice \
  pair.d3 \
  pair.spec_d3 \
  pair.spec_d3_fair \
  commit.switch \
  commit.due \
  commit.hold \
  commit.pick

.PHONY: formal formal-open formal-mutants

# Planted faults, each in a copy of one stage, through that stage's check
# (dv/formal/mutants.tsv). Not part of CI; it runs one proof at a time.
FORMAL_MUTANTS ?= *

formal-mutants:
	@python3 dv/formal/mutants.py --build $(BUILD) --only '$(FORMAL_MUTANTS)' --timeout $(FORMAL_TIMEOUT)

formal-open:
	@$(MAKE) --no-print-directory formal FORMAL_CHECKS="$(FORMAL_OPEN_CHECKS)"

# Checks run FORMAL_JOBS at a time, each on one core
formal:
	@failed=0; \
	for tool in $(FORMAL_TOOLS); do \
	  if ! command -v $$tool > /dev/null 2>&1; then \
	    echo "FAIL formal:setup ($$tool not found)"; failed=1; \
	  fi; \
	done; \
	printf '%s\n' $(FORMAL_CHECKS) | \
	  xargs -P $(FORMAL_JOBS) -I CHECK sh dv/formal/run_check.sh $(BUILD) $(FORMAL_TIMEOUT) CHECK || \
	  failed=1; \
	exit $$failed
