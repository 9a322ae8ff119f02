# Line and branch coverage of the shipped RTL, merged over every test
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_JOBS ?= $(TEST_JOBS)

# The back-to-back testbench is built at two links and two ports for coverage, and the
# instrumented builds get three times the tests' own time limits
COVERAGE_CASE_ARGS = -GNUM_LINKS=2 -GNUM_PORTS=2
COVERAGE_TIMEOUT_SCALE = 3

# The 8 x 8 builds of the receive-top unit tests did not finish compiling in Verilator within
# 79 minutes, so coverage takes their 2 x 2 twins only; make test still runs both sizes
COVERAGE_LEAVE_OUT = rx_top_reset_8x8 regs_header_8x8

.PHONY: coverage

coverage: VERILATOR_EXTRA = --coverage-line --coverage-user
coverage: TEST_BUILD_JOBS = $(shell echo $$(( $(COVERAGE_JOBS) > 7 ? $(COVERAGE_JOBS) / 4 : 1 )))

# Result lines are labelled coverage:test, so that they are not taken for those of make test.
# The builds' own make calls must not join the job server of a make -j that runs this target
# beside another. The test binaries are removed after the report because the top-level ones
# are large.
coverage:
	@rm -rf $(COVERAGE_BUILD)
	@status=0; started=$$(date +%s); \
	TEST_BUILD_CMD='$(TEST_verilator_BUILD_CMD)' \
	TEST_RUN_CMD='$(TEST_verilator_RUN_CMD)' \
	TEST_RANDOM_INIT_COMPILE='$(TEST_verilator_RANDOM_INIT_COMPILE)' \
	TEST_RANDOM_INIT_RUN='$(TEST_verilator_RANDOM_INIT_RUN)' \
	TEST_PLAIN_INIT_RUN='$(TEST_verilator_PLAIN_INIT_RUN)' \
	TEST_QUICK_BUILD='$(TEST_verilator_QUICK_BUILD)' \
	env -u MAKEFLAGS -u MFLAGS python3 dv/run_tests.py --build $(COVERAGE_BUILD)/test/verilator \
	  --jobs $(COVERAGE_JOBS) --build-jobs $(TEST_BUILD_JOBS) \
	  $(if $(TESTS),--only '$(TESTS)') --case-args '$(COVERAGE_CASE_ARGS)' \
	  --timeout-scale $(COVERAGE_TIMEOUT_SCALE) --leave-out '$(COVERAGE_LEAVE_OUT)' --label coverage:test || status=1; \
	python3 dv/coverage/report.py --data $(COVERAGE_BUILD)/test/verilator --out $(COVERAGE_BUILD) --contributions || status=1; \
	rm -rf $(COVERAGE_BUILD)/test/verilator-builds; \
	echo "coverage: $$(( $$(date +%s) - started )) s"; \
	exit $$status
