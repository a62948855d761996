LCC_SELECTED := $(if $(T),$(T),$(LCC_TESTS))
LCC_UNKNOWN := $(filter-out $(LCC_TESTS),$(LCC_SELECTED))

# The longest tests start first, so that a parallel run does not end on them.
LCC_LONG_TESTS := system_noisy top_timer_lossless_rates top_release_beyond_horizon top_idle_stored_times

# CI leaves these out for its processor-time budget, and make test-long runs
# them. The first two need about 8.4 million cycles each to follow a forward
# time step, the full-size throughput runs build a harness of their own, and
# the others take two to seven minutes each on the coverage build.
LCC_CI_LEFT_OUT := top_release_beyond_horizon top_idle_stored_times system_throughput_full_size \
  system_throughput_banks system_throughput_skew system_throughput_one_bank \
  system_throughput_timers top_timer_lossless_rates system_noisy store_long
LCC_ORDERED := $(foreach test,$(LCC_LONG_TESTS),$(filter $(test),$(LCC_SELECTED))) \
  $(filter system_%,$(filter-out $(LCC_LONG_TESTS),$(LCC_SELECTED))) \
  $(filter-out $(LCC_LONG_TESTS) system_%,$(LCC_SELECTED))
LCC_ORDERED_MODELS := $(foreach test,$(if $(LCC_UNKNOWN),,$(LCC_ORDERED)),$(LCC_MODEL.$(test)))

# The models are built before the tests start. A parallel make passes over a
# test whose model is still building and comes back to it only at the end of
# its list, so a long test would otherwise start last.
.PHONY: test test-models test-results test-summary test-list test-long
test:
	+@$(MAKE) --no-print-directory test-models
	+@$(MAKE) --no-print-directory LCC_PREBUILT=1 test-results

lcc_unique = $(if $(1),$(firstword $(1)) $(call lcc_unique,$(filter-out $(firstword $(1)),$(1))))
test-models: $(addprefix $(TEST_DIR)/,$(call lcc_unique,$(LCC_ORDERED_MODELS)))
	@:

test-results: $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(if $(LCC_UNKNOWN),,$(LCC_ORDERED))))
	+@$(MAKE) --no-print-directory test-summary

test-summary:
ifneq ($(LCC_UNKNOWN),)
	@echo "unknown test: $(LCC_UNKNOWN)"
	@exit 1
endif
	@KNOWN_FAIL='$(strip $(KNOWN_FAIL))' mk/test_summary $(LCC_SELECTED)

test-list:
	@printf '%s\n' $(LCC_TESTS)

test-long:
	+@$(MAKE) --no-print-directory T="$(LCC_CI_LEFT_OUT)" test
