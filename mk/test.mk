# Register a simulation test.
#   $(eval $(call lcc_test,NAME,TOP_MODULE,FILES,PLUSARGS,DEFINES[,EXPECTED_ERROR]))
# NAME is unique over the tree. FILES are paths from the repository root.
# PLUSARGS go to the simulator and DEFINES (NAME or NAME=VALUE) to Verilator.
# With EXPECTED_ERROR set the test passes only when the simulation fails and
# its log holds that text; this is how checkers are shown to fire.
# Results and builds go under TEST_DIR, build/test unless set.
define lcc_test
LCC_TESTS += $(1)
.PHONY: $(TEST_DIR)/$(1)/result
$(TEST_DIR)/$(1)/result:
	@LCC_TOP='$(strip $(2))' LCC_FILES='$(strip $(3))' LCC_PLUSARGS='$(strip $(4))' \
	  LCC_DEFINES='$(strip $(5))' LCC_EXPECT='$(strip $(6))' mk/run_test '$(strip $(1))'
endef
