# Each proof is NAME:SBY_FILE:TASK:KIND. A task name of - runs the file's
# only task. KIND is what a pass means and is printed with the result. A
# proof of KIND refuted is a claim of the specification that the design is
# known to break. It is reported as a known failure while the engine finds
# a counterexample, and fails once it does not, so that the entry is
# revisited when the design changes, as dv/known_fail.mk does for tests. A
# proof of KIND planted runs on a copy with a planted fault and passes only
# when the engine finds a counterexample.
FORMAL_DIR ?= build/formal
FORMAL_PROOFS := \
  store_forward:store_forward_small.sby:prove:unbounded \
  store_forward_mixed:store_forward_mixed.sby:bmc:bounded_20 \
  skid:skid.sby:-:unbounded \
  fifo:fifo.sby:-:unbounded \
  fifo_depth3:fifo_depth3.sby:-:unbounded \
  out:out.sby:-:unbounded \
  calendar:calendar.sby:steady:bounded_64 \
  timer_wheel:timer_wheel.sby:steady:bounded_120 \
  store_timeout_stale:store_timeout.sby:stale:unbounded \
  calendar_lost:calendar.sby:lost:bounded_100 \
  calendar_planted:calendar.sby:lost_planted:planted \
  store_issue:store_issue.sby:maintenance:bounded_30 \
  store_issue_command:store_issue.sby:issue:unbounded \
  store_issue_feedback:store_issue.sby:feedback:unbounded \
  store_issue_feedback_16:store_issue.sby:feedback_16:unbounded \
  store_issue_grant:store_issue.sby:grant:bounded_30 \
  store_issue_latency:store_issue.sby:latency:bounded_30 \
  store_issue_16:store_issue.sby:maintenance_16:bounded_30 \
  store_issue_command_16:store_issue.sby:issue_16:bounded_30 \
  store_issue_grant_16:store_issue.sby:grant_16:bounded_30

# Proofs that take longer than the processor time CI gives make formal run
# only in make formal-long.
FORMAL_LONG_PROOFS := \
  calendar_turn:calendar.sby:turn:bounded_115 \
  timer_wheel_turn:timer_wheel.sby:turn:bounded_115 \
  calendar_bound:calendar.sby:bound:bounded_88

# lcc_timer_wheel keeps its slot count in a localparam, so its proofs read a
# copy with 16 slots, which formal/reduce_timer_wheel.py writes and checks.
# The sby file names the copy at this fixed place.
FORMAL_REDUCED_WHEEL := build/formal/src/lcc_timer_wheel.v
FORMAL_PREREQ.timer_wheel := $(FORMAL_REDUCED_WHEEL)
FORMAL_PREREQ.timer_wheel_turn := $(FORMAL_REDUCED_WHEEL)
FORMAL_PREREQ.store_timeout_stale := $(FORMAL_REDUCED_WHEEL)

.PHONY: $(FORMAL_REDUCED_WHEEL)
$(FORMAL_REDUCED_WHEEL):
	@mkdir -p $(dir $@)
	@python3 formal/reduce_timer_wheel.py rtl/lcc_timer_wheel.v $@ 16

# The planted proof reads a copy of the drain that drops the second direct
# sub-list of a slot, which formal/plant_drain.py writes and checks.
FORMAL_PLANTED_DRAIN := build/formal/planted/lcc_cal_drain.v
# Every calendar task copies it, so every calendar proof needs it.
$(foreach name,calendar calendar_bound calendar_lost calendar_planted calendar_turn,$(eval FORMAL_PREREQ.$(name) := $(FORMAL_PLANTED_DRAIN)))

.PHONY: $(FORMAL_PLANTED_DRAIN)
$(FORMAL_PLANTED_DRAIN):
	@mkdir -p $(dir $@)
	@python3 formal/plant_drain.py rtl/lcc_cal_drain.v $@

# Each proof is a target of its own, so that a parallel make runs the proofs
# side by side. A proof writes its line to FORMAL_DIR/NAME.result and leaves
# the verdict to formal-summary, which prints every line in the listed order
# and fails if any proof did not pass.
proof_names = $(foreach proof,$(1),$(firstword $(subst :, ,$(proof))))
FORMAL_NAMES := $(call proof_names,$(FORMAL_PROOFS))
FORMAL_LONG_NAMES := $(call proof_names,$(FORMAL_LONG_PROOFS))
FORMAL_ORDER := calendar calendar_lost calendar_planted timer_wheel store_timeout_stale store_forward out \
  store_issue store_issue_command store_issue_feedback store_issue_feedback_16 store_issue_grant store_issue_latency \
  store_issue_16 store_issue_command_16 store_issue_grant_16 \
  store_forward_mixed fifo fifo_depth3 skid
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(filter $(FORMAL_NAMES),$(FORMAL_ORDER)) \
  $(filter-out $(FORMAL_ORDER),$(FORMAL_NAMES))))
FORMAL_LONG_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_LONG_NAMES)))

# A proof is stopped after ten minutes, a long one after an hour.
$(foreach name,$(FORMAL_NAMES),$(eval FORMAL_TIMEOUT.$(name) := 600))
$(foreach name,$(FORMAL_LONG_NAMES),$(eval FORMAL_TIMEOUT.$(name) := 3600))

define formal_proof
.PHONY: $(FORMAL_DIR)/$(1).result
$(FORMAL_DIR)/$(1).result: $(FORMAL_PREREQ.$(1))
	@mkdir -p $(FORMAL_DIR)
	@IFS=: read -r name file task kind <<<'$(2)'; \
	[ "$$$$task" = - ] && task=; \
	dir=$(CURDIR)/$(FORMAL_DIR)/$$$$name; log=$(FORMAL_DIR)/$$$$name.log; start=$$$$SECONDS; \
	rm -f $$@; \
	(cd formal && timeout $(FORMAL_TIMEOUT.$(1)) sby -f -d $$$$dir $$$$file $$$$task) >$$$$log 2>&1; \
	rc=$$$$?; seconds=$$$$((SECONDS - start)); \
	if [ "$$$$kind" = planted ]; then \
	  step=$$$$(grep -oE 'failed assertion .* step [0-9]+' $$$$log | head -n 1 | grep -oE '[0-9]+$$$$'); \
	  if grep -q 'DONE (FAIL' $$$$log && [ -n "$$$$step" ]; then \
	    echo "PASS formal $$$$name: planted fault caught at step $$$$step ($$$$seconds s)"; \
	  else \
	    echo "FAIL formal $$$$name: planted fault not caught ($$$$seconds s), see $$$$log"; \
	  fi >$$@; \
	elif [ "$$$$kind" = refuted ]; then \
	  step=$$$$(grep -oE 'failed assertion .* step [0-9]+' $$$$log | head -n 1 | grep -oE '[0-9]+$$$$'); \
	  if grep -q 'DONE (FAIL' $$$$log && [ -n "$$$$step" ]; then \
	    echo "KNOWN formal $$$$name: refuted, counterexample at step $$$$step ($$$$seconds s), see $$$$log"; \
	  else \
	    echo "FAIL formal $$$$name: no counterexample to a claim known to fail ($$$$seconds s), see $$$$log"; \
	  fi >$$@; \
	elif [ $$$$rc -eq 0 ] && grep -q 'DONE (PASS' $$$$log; then \
	  case $$$$kind in \
	    unbounded) echo "PASS formal $$$$name: proven ($$$$seconds s)";; \
	    bounded_*) echo "PASS formal $$$$name: no failure to depth $$$${kind#bounded_}, bounded ($$$$seconds s)";; \
	    *) echo "FAIL formal $$$$name: unknown kind $$$$kind";; \
	  esac >$$@; \
	else \
	  result=$$$$(grep -oE 'DONE \([A-Z]+' $$$$log | tail -n 1 | cut -c7-); \
	  [ $$$$rc -eq 124 ] && result="TIMEOUT"; \
	  { echo "FAIL formal $$$$name: $$$${result:-ERROR} ($$$$seconds s), see $$$$log"; \
	    grep -E 'failed assertion|ERROR' $$$$log | head -n 3; } >$$@; \
	fi
endef
$(foreach proof,$(FORMAL_PROOFS) $(FORMAL_LONG_PROOFS),$(eval $(call formal_proof,$(firstword $(subst :, ,$(proof))),$(proof))))

.PHONY: formal formal-long formal-summary
formal: $(FORMAL_RESULTS)
	+@$(MAKE) --no-print-directory formal-summary

formal-long: $(FORMAL_LONG_RESULTS)
	+@$(MAKE) --no-print-directory formal-summary FORMAL_NAMES='$(FORMAL_LONG_NAMES)'

formal-summary:
	@status=0; \
	for name in $(FORMAL_NAMES); do \
	  result=$(FORMAL_DIR)/$$name.result; \
	  if [ ! -f $$result ]; then echo "formal $$name: no result"; status=1; continue; fi; \
	  sed '1s/^[A-Z]* //' $$result; \
	  head -n 1 $$result | grep -qE '^(PASS|KNOWN) ' || status=1; \
	done; \
	exit $$status
