# Register a simulation test.
#   $(eval $(call lcc_test,NAME,TOP_MODULE,FILES,PLUSARGS,DEFINES[,EXPECTED_ERROR]))
# NAME is unique over the tree. FILES are paths from the repository root.
# PLUSARGS go to the simulator and DEFINES (NAME or NAME=VALUE) to Verilator.
# With EXPECTED_ERROR set the test passes only when the simulation fails and
# its log holds that text; this is how checkers are shown to fire.
# Results and builds go under TEST_DIR, build/test unless set.
#
# Tests with the same top, files and defines share one model, which is a
# target of its own. A parallel make therefore builds the models side by
# side before their tests, instead of filling its job slots with tests that
# wait for one build. With LCC_PREBUILT set the tests do not wait for their
# model targets, and each test reuses or builds its model itself.
LCC_MODEL_IDS :=

define lcc_test
LCC_TESTS += $(1)
LCC_CONFIG.$(1) := $(strip $(2))|$(strip $(3))|$(strip $(5))
LCC_EXPECT.$(1) := $(strip $(6))
LCC_MODEL.$(1) := $$(call lcc_model_of,$$(LCC_CONFIG.$(1)))
ifeq ($$(LCC_MODEL.$(1)),)
LCC_MODEL.$(1) := model$$(words $$(LCC_MODEL_IDS) x)
LCC_MODEL_IDS += $$(LCC_MODEL.$(1))
LCC_MODEL_CONFIG.$$(LCC_MODEL.$(1)) := $$(LCC_CONFIG.$(1))
.PHONY: $(TEST_DIR)/$$(LCC_MODEL.$(1))
$(TEST_DIR)/$$(LCC_MODEL.$(1)):
	@LCC_TOP='$(strip $(2))' LCC_FILES='$(strip $(3))' LCC_DEFINES='$(strip $(5))' \
	  mk/run_test --build
endif
.PHONY: $(TEST_DIR)/$(1)/result
$(TEST_DIR)/$(1)/result: $(if $(LCC_PREBUILT),,$(TEST_DIR)/$$(LCC_MODEL.$(1)))
	@LCC_TOP='$(strip $(2))' LCC_FILES='$(strip $(3))' LCC_PLUSARGS='$(strip $(4))' \
	  LCC_DEFINES='$(strip $(5))' LCC_EXPECT='$(strip $(6))' mk/run_test '$(strip $(1))'
endef

# the model already registered with this configuration, if any
lcc_same = $(if $(subst x$(1),,x$(2))$(subst x$(2),,x$(1)),,same)
lcc_model_of = $(firstword $(foreach id,$(LCC_MODEL_IDS),$(if $(call lcc_same,$(LCC_MODEL_CONFIG.$(id)),$(1)),$(id))))

# The top-level harness. Every test class is compiled into it, so that the
# top-level tests of one build configuration share one model.
LCC_HARNESS_FILES = $(sort $(wildcard rtl/*.v)) $(sort $(wildcard dv/checkers/*.sv)) \
  dv/tb/lcc_tb_pkg.sv dv/tb/lcc_tests_directed.sv dv/tb/lcc_plant.sv dv/tb/lcc_tests_system.sv \
  dv/tb/lcc_tests_order.sv dv/tb/lcc_tests_timeout.sv dv/tb/lcc_tests_contention.sv dv/tb/tb_top.sv
LCC_HARNESS_DEFINES := LCC_SYSTEM_TESTS LCC_ORDER_TESTS LCC_TIMEOUT_TESTS LCC_CONTENTION_TESTS

# $(call lcc_harness_test,NAME,TEST_CLASS,PLUSARGS,DEFINES)
define lcc_harness_test
$(call lcc_test,$(1),tb_top,$(LCC_HARNESS_FILES),+TEST=$(2) $(3),$(LCC_HARNESS_DEFINES) $(4))
endef
