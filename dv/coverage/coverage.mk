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

# Runs whose lines, arms and cover points the other runs all hit as well, measured on a complete
# run (dv/coverage/README.rst); make test still runs every one of them
COVERAGE_LEAVE_OUT += \
  cell_store_random_init cell_store_release cell_store_voq coder_long coder_random coder_random_2 \
  coder_random_init control_8x8 control_8x8_random_init counters_8x8 formal_recon_d3 \
  formal_recon_d5 formal_release formal_release_dense formal_release_seed2 formal_release_short \
  formal_switch formal_switch_seed2 formal_window_once recon_decode_4 recon_decode_4_random_init \
  recon_decode_4_rate recon_decode_4_rice2_dense recon_decode_4_rice2_pace recon_decode_4_stall \
  recon_pace_erasures recon_pace_raw recon_pace_sparse16 recon_pace_sparse8 regs_header_2x2 \
  rxlink_return_lane rxlink_return_lane_2 top_auto_2lane top_config_change top_copies_1l_020 \
  top_copies_2l_040 top_decoder_stall top_density_2l_010 top_failover_2l_040 \
  top_final_replay_in_time top_final_replay_late top_forced_modes top_hdr_crc7_old_seq \
  top_hdr_last_segment top_hdr_proactive_copy top_lane0_loss_mid top_lane1_loss_mid \
  top_one_patch_full top_one_patch_full_16 top_outage_64 top_raw_d25 top_raw_d3 top_raw_d5 \
  top_raw_mixed top_recon_distance top_recon_rice2_above top_recon_short top_recon_voq_cap \
  top_recon_voq_store top_rx_reset top_stall_long_bitmap top_wrap txlink_top_density xbar_n2 \
  xbar_n4 xbar_n8_random_init xbar_n8_seed2

# Three more found by the coverage tool's ranking of the complete run of the test command on
# commit db77090 (every point they reach is reached by runs ranked before them); they took
# 246 s of that run's 1,899 s
COVERAGE_LEAVE_OUT += top_lane_loss top_pair_auto_010_2l top_relock_skew_00

# xbar_n8 stays in, although the complete run found nothing that it alone reaches. A run without
# the top-level tests otherwise takes no enqueue, grant or return arm of the VOQ, and the
# crossbar's 8 x 8 arbitration is counted from it

# Pair-coding tests left out for the time they take, not because they were measured to add
# nothing; the ones that stay reach PAIR decoding, REFERENCE, the older slot and NAK_REPORTs
# at the top level, and make test runs every one of them
COVERAGE_LEAVE_OUT += \
  top_pair_auto_020_1l top_pair_auto_040_2l top_pair_d25_back_to_back top_pair_none_small_d \
  top_pair_nak_after_next top_pair_retx_then_pair top_pair_report_lost top_pair_long_delay \
  top_pair_round_write top_pair_failover_040

# Runs of 2^15 rounds or more, left out for their time in the coverage simulator, not because
# they were measured to add nothing (release_pause took 679 s and release_pause_unused 1,355 s
# there without coverage, txlink_long_run over 10 minutes, and txlink_silent_after_switch and
# txlink_silent_before_switch past their 900 s limit); make test runs every one of them. What
# they alone reach in coverage was not measured
COVERAGE_LEAVE_OUT += \
  release_pause release_pause_unused top_commit_long_run top_port_pause txlink_long_run \
  txlink_long_run_wrap txlink_silent_after_switch txlink_silent_before_switch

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
	TEST_CASE_BUILD='$(TEST_verilator_CASE_BUILD)' \
	env -u MAKEFLAGS -u MFLAGS python3 dv/run_tests.py --build $(COVERAGE_BUILD)/test/verilator \
	  --jobs $(COVERAGE_JOBS) --build-jobs $(TEST_BUILD_JOBS) \
	  $(if $(TESTS),--only '$(TESTS)') --case-args '$(COVERAGE_CASE_ARGS)' \
	  --timeout-scale $(COVERAGE_TIMEOUT_SCALE) --leave-out '$(COVERAGE_LEAVE_OUT)' --label coverage:test || status=1; \
	python3 dv/coverage/report.py --data $(COVERAGE_BUILD)/test/verilator --out $(COVERAGE_BUILD) --contributions || status=1; \
	rm -rf $(COVERAGE_BUILD)/test/verilator-builds; \
	echo "coverage: $$(( $$(date +%s) - started )) s"; \
	exit $$status
