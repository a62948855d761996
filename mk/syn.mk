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

ORFS_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/orfs LCC_ROOT=$(CURDIR) \
  NUM_CORES=$(NUM_CORES)
ORFS_MAKE = $(ORFS_FLOW) DESIGN_NAME=$(SYNTH_TOP)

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
	! grep -E '^WNS -' $(SYNTH_TIMING)

# Layout. The whole block is laid out at 1,024 connections and 8 paths; a
# unit other than lcc_top at its default parameters, the full size, under
# the flow variant of its own name, so it shares the synthesis of
# make synth SYNTH_TOP=<module>. The report is printed whether or not the
# flow got through. It fails on a stage not reached or a figure missing, and
# on negative slack, DRC violations, global route overflow or unrouted nets
# in the last stage reached.
PNR_TOP ?= lcc_top
ifeq ($(PNR_TOP),lcc_top)
PNR_FLOW_VARIANT = pnr
else
PNR_FLOW_VARIANT = $(PNR_TOP)
endif
PNR_WORK ?= build/orfs
PNR_REPORT = $(PNR_WORK)/reports/asap7/lcc/$(PNR_FLOW_VARIANT)/lcc_pnr.rpt
PNR_REPORT_CMD = python3 syn/pnr_report.py --work $(PNR_WORK) --variant $(PNR_FLOW_VARIANT) \
  --top $(PNR_TOP)

.PHONY: pnr_report
pnr:
	$(ORFS_FLOW) DESIGN_NAME=$(PNR_TOP) FLOW_VARIANT=$(PNR_FLOW_VARIANT) finish \
	  || { $(PNR_REPORT_CMD) --out $(PNR_REPORT); exit 1; }
	$(PNR_REPORT_CMD) --out $(PNR_REPORT)

pnr_report:
	$(PNR_REPORT_CMD)

# Gate-level reset check: the netlist of make synth SYNTH_TOP=$(GATE_TOP),
# simulated in Icarus Verilog with the platform's RVT cell models from a
# start in which every flop is X, leaves reset with every output of
# GATE_CONTROL known.
GATE_TOP ?= lcc_store_feedback
GATE_CONTROL ?= stage_event count_increment pace_valid insert_push insert_cancel window_valid
GATE_NETLIST = build/orfs/results/asap7/lcc/$(GATE_TOP)/1_2_yosys.v
GATE_DIR = build/gate/$(GATE_TOP)
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate_reset
gate_reset:
	@test -f $(GATE_NETLIST) || { echo "no $(GATE_NETLIST): run make synth SYNTH_TOP=$(GATE_TOP) first"; exit 1; }
	mkdir -p $(GATE_DIR)
	python3 syn/gate_reset.py --netlist $(GATE_NETLIST) --top $(GATE_TOP) \
	  --control $(GATE_CONTROL) --out $(GATE_DIR)/tb.v
	$(IVERILOG) -o $(GATE_DIR)/sim -s tb $(GATE_DIR)/tb.v $(GATE_NETLIST) $(GATE_CELLS)
	$(VVP) -n $(GATE_DIR)/sim | tee $(GATE_DIR)/sim.log
	grep -q '^PASS' $(GATE_DIR)/sim.log
