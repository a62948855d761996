SHELL := /bin/bash
.DEFAULT_GOAL := all

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
FLOW_HOME ?= /opt/orfs/flow
SEED ?= 1
TEST_TIMEOUT ?= 900
TEST_DIR ?= build/test

export VERILATOR SEED TEST_TIMEOUT TEST_DIR

# one compiler cache for the tree and the planted faults' copies (mk/run_test)
CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_DIR

include mk/test.mk
include dv/known_fail.mk
include $(sort $(wildcard dv/unit/*/test.mk))
include $(sort $(wildcard dv/tests/*.mk))
include mk/test_run.mk
include mk/lint.mk
include mk/syn.mk
include mk/formal.mk
include mk/mutants.mk
include mk/coverage.mk
include mk/ci.mk

.PHONY: all clean
all: lint elab test

clean:
	rm -rf $(TEST_DIR) build/lint build/elab build/orfs build/coverage build/ccache
