# Planted faults of dv/mutants/table.tsv, each applied to a copy of the tree
# and run against its tests. MUTANTS selects rows (default: every row).
MUTANTS ?=
.PHONY: mutants
mutants:
	@JOBS=$(or $(MUTANT_JOBS),4) dv/mutants/run.sh $(MUTANTS)
