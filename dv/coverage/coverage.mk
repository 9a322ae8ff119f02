# Line and branch coverage of the shipped RTL, merged over every test
COVERAGE_BUILD = $(BUILD)/coverage

# The back-to-back testbench is built at two links and two ports for coverage, and the
# instrumented builds get three times the tests' own time limits
COVERAGE_CASE_ARGS = -GNUM_LINKS=2 -GNUM_PORTS=2
COVERAGE_TIMEOUT_SCALE = 3

.PHONY: coverage

# The test binaries are removed after the report because the top-level ones are large
coverage:
	@rm -rf $(COVERAGE_BUILD)
	@status=0; started=$$(date +%s); \
	$(MAKE) --no-print-directory test SIM=verilator VERILATOR_EXTRA='--coverage-line --coverage-user' \
	  BUILD=$(COVERAGE_BUILD) CASE_ARGS='$(COVERAGE_CASE_ARGS)' \
	  TIMEOUT_SCALE=$(COVERAGE_TIMEOUT_SCALE) || status=1; \
	python3 dv/coverage/report.py --data $(COVERAGE_BUILD)/test/verilator --out $(COVERAGE_BUILD) || status=1; \
	rm -rf $(COVERAGE_BUILD)/test/verilator-builds; \
	echo "coverage: $$(( $$(date +%s) - started )) s"; \
	exit $$status
