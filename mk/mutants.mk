# Planted faults of dv/mutants/table.tsv, each applied to a copy of the tree
# and run against its tests. MUTANTS selects rows (default: every row).
# Each row is a target of its own. Run alone, the rows take MUTANT_JOBS job
# slots; under a parallel make they share its slots with the other targets.
#
# make mutants runs every row against its unit tests, and make mutants-top
# runs the same rows against the top-level tests that reach their units
# (the table's last column). CI runs only the thirty rows of MUTANT_CI_ROWS
# against their unit tests (mk/ci.mk), at least one in each of the 26 files
# that the table's first forty rows reach. The other rows and the top-level
# runs are left out of CI for its time, among them M19, M22, M23, M25, M28,
# M30, M35, M37, M39 and M41, a second row of a file already in CI. M39 and
# M41 build the store's timer bench or the whole harness, and M35 the harness.
MUTANTS ?=
MUTANT_JOBS ?= 4
MUTANT_DIR := build/mutants
MUTANT_CI_ROWS := M01 M02 M03 M04 M05 M06 M07 M08 M09 M11 M13 M15 M16 M17 M18 M20 M21 M24 \
  M26 M27 M29 M31 M33 M34 M36 M38 M40 M42 M43 M44
MUTANT_IDS := $(if $(MUTANTS),$(MUTANTS),$(shell dv/mutants/run.sh --ids))
MUTANT_VERDICTS := $(addprefix $(MUTANT_DIR)/,$(addsuffix .verdict,$(MUTANT_IDS)))
MUTANT_TOP_VERDICTS := $(addprefix $(MUTANT_DIR)/top/,$(addsuffix .verdict,$(MUTANT_IDS)))
# each waived row's equivalence proof, run with the rows but not in CI
MUTANT_WAIVED := $(filter $(shell dv/mutants/run.sh --waived),$(MUTANT_IDS))
MUTANT_PROOFS := $(addprefix $(MUTANT_DIR)/proof/,$(addsuffix .verdict,$(MUTANT_WAIVED)))

.PHONY: mutants mutant-rows mutant-summary mutants-top mutant-top-rows mutant-top-summary
mutants:
	+@$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(MUTANT_JOBS)) mutant-rows

mutant-rows: $(MUTANT_VERDICTS) $(MUTANT_PROOFS)
	@dv/mutants/run.sh --summary $(MUTANT_IDS)

mutant-summary:
	@dv/mutants/run.sh --summary $(MUTANT_IDS)

mutants-top:
	+@$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(MUTANT_JOBS)) mutant-top-rows

mutant-top-rows: $(MUTANT_TOP_VERDICTS) $(MUTANT_PROOFS)
	@dv/mutants/run.sh --top --summary $(MUTANT_IDS)

mutant-top-summary:
	@dv/mutants/run.sh --top --summary $(MUTANT_IDS)

define mutant_row
.PHONY: $(MUTANT_DIR)/$(1).verdict $(MUTANT_DIR)/top/$(1).verdict $(MUTANT_DIR)/proof/$(1).verdict
$(MUTANT_DIR)/$(1).verdict:
	@mkdir -p $(MUTANT_DIR)
	@rm -f $$@
	@dv/mutants/run.sh --one $(1) >$$@.part && mv $$@.part $$@
$(MUTANT_DIR)/top/$(1).verdict:
	@mkdir -p $(MUTANT_DIR)/top
	@rm -f $$@
	@dv/mutants/run.sh --top --one $(1) >$$@.part && mv $$@.part $$@
$(MUTANT_DIR)/proof/$(1).verdict:
	@mkdir -p $(MUTANT_DIR)/proof
	@rm -f $$@
	@dv/mutants/run.sh --prove $(1) >$$@.part && mv $$@.part $$@
endef
$(foreach id,$(sort $(MUTANT_IDS) $(MUTANT_CI_ROWS)),$(eval $(call mutant_row,$(id))))
