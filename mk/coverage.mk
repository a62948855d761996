# Coverage of the top-level tests, every test on the tb_top harness. The
# coverage build counts the RTL's line and branch points and the cover
# properties of the bound checkers, and each test writes its own coverage
# file. coverage-summary merges the files of the selected tests, applies
# the exclusions and fails below COVERAGE_MIN percent of line or of branch
# points, on a stale exclusion or on a cover point that no test hit.
COVERAGE_DIR := build/coverage
COVERAGE_MIN := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_REPORT = $(TEST_DIR)/coverage_report
COVERAGE_TESTS := $(filter-out $(COVERAGE_SKIP),$(foreach test,$(LCC_TESTS),$(if $(filter tb_top|%,$(firstword $(LCC_CONFIG.$(test)))),$(test))))

COVERAGE_MODELS := $(foreach id,$(LCC_MODEL_IDS),$(if $(filter tb_top|%,$(firstword $(LCC_MODEL_CONFIG.$(id)))),$(id)))
COVERAGE_SELECTED = $(filter $(LCC_SELECTED),$(COVERAGE_TESTS))
# A test that passes on an expected error stops before the simulator writes
# its coverage file. It shows that a check fires and is left out of the sum.
# So is a test of KNOWN_FAIL that stops on an assertion, which the summary
# names. Both are judged when coverage-summary runs, after the tests.
coverage_written = $(shell test -s $(TEST_DIR)/$(1)/coverage.dat && echo yes)
COVERAGE_EXPECTED_ERROR = $(foreach test,$(COVERAGE_SELECTED),$(if $(LCC_EXPECT.$(test)),$(test)))
COVERAGE_KNOWN_LEFT_OUT = $(foreach test,$(filter $(KNOWN_FAIL),$(filter-out $(COVERAGE_EXPECTED_ERROR),$(COVERAGE_SELECTED))),$(if $(call coverage_written,$(test)),,$(test)))
COVERAGE_CHECKED = $(filter-out $(COVERAGE_EXPECTED_ERROR) $(COVERAGE_KNOWN_LEFT_OUT),$(COVERAGE_SELECTED))

# The harness models and their tests use the coverage build only under the
# goals below, so that the tests of make test and of the planted faults'
# copies keep the plain build.
ifneq ($(filter ci-models ci-jobs coverage-models coverage-results,$(MAKECMDGOALS)),)
$(addprefix $(TEST_DIR)/,$(COVERAGE_MODELS) $(addsuffix /result,$(COVERAGE_TESTS))): export LCC_COVERAGE := 1
endif

.PHONY: coverage coverage-models coverage-results coverage-summary
coverage:
	+@$(MAKE) --no-print-directory TEST_DIR=$(COVERAGE_DIR) coverage-models
	+@status=0; \
	$(MAKE) --no-print-directory TEST_DIR=$(COVERAGE_DIR) LCC_PREBUILT=1 coverage-results || status=1; \
	$(MAKE) --no-print-directory TEST_DIR=$(COVERAGE_DIR) T="$(COVERAGE_SELECTED)" test-summary || status=1; \
	$(MAKE) --no-print-directory TEST_DIR=$(COVERAGE_DIR) coverage-summary || status=1; \
	exit $$status

coverage-models: $(addprefix $(TEST_DIR)/,$(call lcc_unique,$(foreach test,$(filter $(COVERAGE_TESTS),$(LCC_ORDERED)),$(LCC_MODEL.$(test)))))
	@:

coverage-results: $(addprefix $(TEST_DIR)/,$(addsuffix /result,$(filter $(COVERAGE_TESTS),$(LCC_ORDERED))))
	@:

coverage-summary:
	@files=; missing=; status=0; \
	for test in $(COVERAGE_KNOWN_LEFT_OUT); do \
	  echo "coverage: no coverage data from $$test, a known failure, left out"; \
	done; \
	for test in $(COVERAGE_CHECKED); do \
	  if [ -s $(TEST_DIR)/$$test/coverage.dat ]; then \
	    files="$$files $(TEST_DIR)/$$test/coverage.dat"; \
	  else \
	    missing="$$missing $$test"; \
	  fi; \
	done; \
	if [ -z "$$files" ]; then echo "coverage: no test wrote coverage data"; exit 1; fi; \
	rm -rf $(COVERAGE_REPORT); mkdir -p $(COVERAGE_REPORT); \
	verilator_coverage --write $(COVERAGE_REPORT)/merged.dat $$files || exit 1; \
	verilator_coverage --annotate $(COVERAGE_REPORT)/annotated $(COVERAGE_REPORT)/merged.dat >/dev/null || exit 1; \
	mk/coverage_table --minimum $(COVERAGE_MIN) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --missed $(COVERAGE_REPORT)/missed.txt \
	  $(COVERAGE_REPORT)/merged.dat $(COVERAGE_REPORT)/summary.txt || status=1; \
	echo "coverage: $$(echo $$files | wc -w) tests merged into $(COVERAGE_REPORT)/merged.dat"; \
	if [ -n "$$missing" ]; then echo "coverage: no coverage data from$$missing"; status=1; fi; \
	exit $$status
