LCC_SELECTED := $(if $(T),$(T),$(LCC_TESTS))
LCC_UNKNOWN := $(filter-out $(LCC_TESTS),$(LCC_SELECTED))

.PHONY: test test-list
test: $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(if $(LCC_UNKNOWN),,$(LCC_SELECTED))))
ifneq ($(LCC_UNKNOWN),)
	@echo "unknown test: $(LCC_UNKNOWN)"
	@exit 1
endif
	@KNOWN_FAIL='$(strip $(KNOWN_FAIL))' mk/test_summary $(LCC_SELECTED)

test-list:
	@printf '%s\n' $(LCC_TESTS)
