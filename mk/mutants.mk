# Planted faults of dv/mutants/table.tsv, each applied to a copy of the tree
# and run against its tests. MUTANTS selects rows (default: every row).
# Each row is a target of its own. Run alone, the rows take MUTANT_JOBS job
# slots; under a parallel make they share its slots with the other targets.
MUTANTS ?=
MUTANT_JOBS ?= 4
MUTANT_DIR := build/mutants
MUTANT_IDS := $(if $(MUTANTS),$(MUTANTS),$(shell dv/mutants/run.sh --ids))
MUTANT_VERDICTS := $(addprefix $(MUTANT_DIR)/,$(addsuffix .verdict,$(MUTANT_IDS)))

.PHONY: mutants mutant-rows mutant-summary
mutants:
	+@$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(MUTANT_JOBS)) mutant-rows

mutant-rows: $(MUTANT_VERDICTS)
	@dv/mutants/run.sh --summary $(MUTANT_IDS)

mutant-summary:
	@dv/mutants/run.sh --summary $(MUTANT_IDS)

define mutant_row
.PHONY: $(MUTANT_DIR)/$(1).verdict
$(MUTANT_DIR)/$(1).verdict:
	@mkdir -p $(MUTANT_DIR)
	@rm -f $$@
	@dv/mutants/run.sh --one $(1) >$$@.part && mv $$@.part $$@
endef
$(foreach id,$(MUTANT_IDS),$(eval $(call mutant_row,$(id))))
