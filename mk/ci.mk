# The CI run in one make, so that the tests, the proofs and the planted
# faults share one set of job slots (.ci/run gives -k and -j). ci-jobs lists
# every job, longest first, so that make starts them in that order. The
# top-level tests run once, on the coverage build (mk/coverage.mk). The tests
# of LCC_CI_LEFT_OUT do not run (mk/test_run.mk). The summaries of the
# tests, the coverage, the proofs and the planted faults print once every
# job is done. Of the planted faults CI runs only the rows of MUTANT_CI_ROWS
# against their unit tests (mk/mutants.mk).
CI_TESTS := $(filter-out $(LCC_CI_LEFT_OUT),$(LCC_TESTS))
CI_LONG_TESTS := $(foreach test,$(LCC_LONG_TESTS) system_throughput_timers store_long \
  fbmath_recip_exhaustive,$(filter $(test),$(CI_TESTS)))
CI_MUTANTS = $(if $(MUTANTS),$(MUTANTS),$(MUTANT_CI_ROWS))
CI_LONG_MUTANTS = $(if $(MUTANTS),,$(filter $(MUTANT_CI_ROWS),$(shell dv/mutants/run.sh --ids long)))
ci_results = $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(1)))
ci_verdicts = $(addprefix $(MUTANT_DIR)/,$(addsuffix .verdict,$(1)))

# Every model is built before the jobs start. A parallel make passes over a
# test whose model is still building and comes back to it only at the end of
# the list, so a long test would otherwise start last.
.PHONY: ci ci-models ci-jobs
ci:
	+@$(MAKE) --no-print-directory COVERAGE_SKIP='$(LCC_CI_LEFT_OUT)' ci-models
	+@status=0; \
	$(MAKE) --no-print-directory COVERAGE_SKIP='$(LCC_CI_LEFT_OUT)' LCC_PREBUILT=1 ci-jobs || status=1; \
	$(MAKE) --no-print-directory T='$(CI_TESTS)' test-summary || status=1; \
	$(MAKE) --no-print-directory COVERAGE_SKIP='$(LCC_CI_LEFT_OUT)' coverage-summary || status=1; \
	$(MAKE) --no-print-directory formal-summary || status=1; \
	$(MAKE) --no-print-directory MUTANTS='$(CI_MUTANTS)' mutant-summary || status=1; \
	exit $$status

# the harness models first, since they take longest to build
CI_MODEL_IDS = $(call lcc_unique,$(foreach test,$(CI_TESTS),$(LCC_MODEL.$(test))))
CI_HARNESS_MODELS = $(foreach id,$(CI_MODEL_IDS),$(if $(filter tb_top|%,$(firstword $(LCC_MODEL_CONFIG.$(id)))),$(id)))
ci-models: $(addprefix $(TEST_DIR)/,$(CI_HARNESS_MODELS) $(filter-out $(CI_HARNESS_MODELS),$(CI_MODEL_IDS)))
	@:

ci-jobs: $(call ci_results,$(CI_LONG_TESTS)) $(call ci_verdicts,$(CI_LONG_MUTANTS)) \
  $(FORMAL_RESULTS) lint elab \
  $(call ci_results,$(filter system_%,$(filter-out $(CI_LONG_TESTS),$(CI_TESTS)))) \
  $(call ci_verdicts,$(filter-out $(CI_LONG_MUTANTS),$(CI_MUTANTS))) \
  $(call ci_results,$(filter-out $(CI_LONG_TESTS) system_%,$(CI_TESTS)))
