# Mutation check: one PASS (killed) or FAIL (survived or not run) line per mutant. The clean
# tree's results are taken from a make test of the same commit in this BUILD when it has them.
MUTANTS ?= *
MUTANT_TIMEOUT ?= 1800

.PHONY: mutants

mutants:
	@python3 dv/mutants/run.py --build $(BUILD)/mutants --only '$(MUTANTS)' \
	  --jobs $(or $(TEST_JOBS),$(shell nproc)) --timeout $(MUTANT_TIMEOUT) \
	  --baseline $(BUILD)/test/main/results.txt
