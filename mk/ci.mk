# The CI run in one make, so that the tests, the proofs and the planted
# faults share one set of job slots (.ci/run gives -k and -j). ci-jobs lists
# every job, longest first, so that make starts them in that order. The
# summaries of test, formal and mutant-rows then print once every job is
# done.
CI_LONG_TESTS := $(foreach test,$(LCC_LONG_TESTS) system_throughput_timers store_long \
  fbmath_recip_exhaustive,$(filter $(test),$(LCC_TESTS)))
CI_LONG_MUTANTS = $(if $(MUTANTS),,$(shell dv/mutants/run.sh --ids long))
ci_results = $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(1)))
ci_verdicts = $(addprefix $(MUTANT_DIR)/,$(addsuffix .verdict,$(1)))

.PHONY: ci ci-jobs
ci-jobs: lint elab $(call ci_results,$(CI_LONG_TESTS)) $(call ci_verdicts,$(CI_LONG_MUTANTS)) \
  $(FORMAL_RESULTS) $(call ci_results,$(filter system_%,$(filter-out $(CI_LONG_TESTS),$(LCC_TESTS)))) \
  $(call ci_verdicts,$(filter-out $(CI_LONG_MUTANTS),$(MUTANT_IDS))) \
  $(call ci_results,$(filter-out $(CI_LONG_TESTS) system_%,$(LCC_TESTS)))

ci: ci-jobs test formal mutant-rows
