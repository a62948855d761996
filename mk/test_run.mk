LCC_SELECTED := $(if $(T),$(T),$(LCC_TESTS))
LCC_UNKNOWN := $(filter-out $(LCC_TESTS),$(LCC_SELECTED))

# The longest tests start first, so that a parallel run does not end on them.
LCC_LONG_TESTS := system_noisy top_release_beyond_horizon top_idle_stored_times
LCC_ORDERED := $(foreach test,$(LCC_LONG_TESTS),$(filter $(test),$(LCC_SELECTED))) \
  $(filter system_%,$(filter-out $(LCC_LONG_TESTS),$(LCC_SELECTED))) \
  $(filter-out $(LCC_LONG_TESTS) system_%,$(LCC_SELECTED))

.PHONY: test test-list
test: $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(if $(LCC_UNKNOWN),,$(LCC_ORDERED))))
ifneq ($(LCC_UNKNOWN),)
	@echo "unknown test: $(LCC_UNKNOWN)"
	@exit 1
endif
	@KNOWN_FAIL='$(strip $(KNOWN_FAIL))' mk/test_summary $(LCC_SELECTED)

test-list:
	@printf '%s\n' $(LCC_TESTS)
