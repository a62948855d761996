NUM_CORES ?= 4

ORFS_MAKE = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/orfs LCC_ROOT=$(CURDIR) \
  NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr
synth:
	$(ORFS_MAKE) FLOW_VARIANT=full synth

pnr:
	$(ORFS_MAKE) FLOW_VARIANT=pnr finish
