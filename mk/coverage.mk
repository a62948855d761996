# Line and toggle coverage of the top-level tests, every test on the tb_top
# harness. Each test runs on a coverage build under COVERAGE_DIR and writes
# its own coverage file. verilator_coverage merges them, annotates the
# sources and feeds the table of line and toggle coverage by RTL file.
COVERAGE_DIR := build/coverage
COVERAGE_TESTS = $(foreach test,$(LCC_TESTS),$(if $(filter tb_top|%,$(firstword $(LCC_CONFIG.$(test)))),$(test)))
export LCC_COVERAGE

.PHONY: coverage
coverage:
	+@$(MAKE) --no-print-directory test T="$(strip $(COVERAGE_TESTS))" TEST_DIR=$(COVERAGE_DIR) \
	  LCC_COVERAGE=1; \
	status=$$?; \
	missing=; files=; \
	for test in $(COVERAGE_TESTS); do \
	  if [ -s $(COVERAGE_DIR)/$$test/coverage.dat ]; then \
	    files="$$files $(COVERAGE_DIR)/$$test/coverage.dat"; \
	  else \
	    missing="$$missing $$test"; \
	  fi; \
	done; \
	if [ -z "$$files" ]; then echo "coverage: no test wrote coverage data"; exit 1; fi; \
	rm -rf $(COVERAGE_DIR)/annotated; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$files && \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat >/dev/null && \
	mk/coverage_table $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/by_file.txt || exit 1; \
	echo "coverage: $$(echo $$files | wc -w) tests merged into $(COVERAGE_DIR)/merged.dat, table in $(COVERAGE_DIR)/by_file.txt"; \
	if [ -n "$$missing" ]; then echo "coverage: no coverage data from$$missing"; exit 1; fi; \
	exit $$status
