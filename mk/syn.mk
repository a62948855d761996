NUM_CORES ?= 4
SYNTH_VARIANT ?= full
SYNTH_TOP ?= lcc_top

# A unit other than lcc_top is built at its default parameters, the full
# size, under a flow variant of its own name.
ifeq ($(SYNTH_TOP),lcc_top)
SYNTH_FLOW_VARIANT = $(SYNTH_VARIANT)
else
SYNTH_FLOW_VARIANT = $(SYNTH_TOP)
endif

ORFS_MAKE = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/orfs LCC_ROOT=$(CURDIR) \
  NUM_CORES=$(NUM_CORES) DESIGN_NAME=$(SYNTH_TOP)

SYNTH_RESULTS = build/orfs/results/asap7/lcc/$(SYNTH_FLOW_VARIANT)
SYNTH_REPORTS = build/orfs/reports/asap7/lcc/$(SYNTH_FLOW_VARIANT)
SYNTH_TIMING = $(SYNTH_REPORTS)/lcc_timing.rpt

.PHONY: synth pnr
synth:
	$(ORFS_MAKE) FLOW_VARIANT=$(SYNTH_FLOW_VARIANT) synth
	LCC_LIBS="$$($(ORFS_MAKE) FLOW_VARIANT=$(SYNTH_FLOW_VARIANT) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  LCC_TOP=$(SYNTH_TOP) LCC_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v LCC_SDC=$(SYNTH_RESULTS)/1_synth.sdc \
	  sta -no_init -no_splash -exit syn/synth_timing.tcl > $(SYNTH_TIMING)
	grep -Eq '^WNS -?[0-9.]+ ps$$' $(SYNTH_TIMING)
	grep -Eq '^TNS -?[0-9.]+ ps$$' $(SYNTH_TIMING)
	test $$(grep -Ec '^ +-?[0-9.]+ +[0-9]+ +\S+ -> \S+$$' $(SYNTH_TIMING)) -eq 10
	grep -Eq '^$(SYNTH_TOP) +[0-9.]+ +[0-9]+ +[0-9]+ +[0-9]+$$' $(SYNTH_TIMING)
	grep -Eq '^RAM wrappers [0-9]+, in macros [0-9]+$$' $(SYNTH_TIMING)
	sed -n '/^WNS/,/^Startpoint/p' $(SYNTH_TIMING) | sed '$$d'

pnr:
	$(ORFS_MAKE) FLOW_VARIANT=pnr finish
