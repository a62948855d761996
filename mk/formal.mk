# Each proof is NAME:SBY_FILE:TASK:KIND. A task name of - runs the file's
# only task. KIND is what a pass means and is printed with the result.
FORMAL_DIR ?= build/formal
FORMAL_PROOFS := \
  store_forward:store_forward_small.sby:prove:unbounded \
  store_forward_mixed:store_forward_mixed.sby:bmc:bounded_20 \
  skid:skid.sby:-:unbounded \
  fifo:fifo.sby:-:unbounded \
  fifo_depth3:fifo_depth3.sby:-:unbounded \
  out:out.sby:-:unbounded \
  calendar:calendar.sby:steady:bounded_58 \
  calendar_jump:calendar.sby:jump:bounded_58

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  IFS=: read -r name file task kind <<<"$$proof"; \
	  [ "$$task" = - ] && task=; \
	  dir=$(CURDIR)/$(FORMAL_DIR)/$$name; start=$$SECONDS; \
	  (cd formal && timeout 600 sby -f -d $$dir $$file $$task) >$(FORMAL_DIR)/$$name.log 2>&1; \
	  rc=$$?; seconds=$$((SECONDS - start)); \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$$name.log; then \
	    case $$kind in \
	      unbounded) echo "formal $$name: proven ($$seconds s)";; \
	      bounded_*) echo "formal $$name: no failure to depth $${kind#bounded_}, bounded ($$seconds s)";; \
	    esac; \
	  else \
	    result=$$(grep -oE 'DONE \([A-Z]+' $(FORMAL_DIR)/$$name.log | tail -n 1 | cut -c7-); \
	    [ $$rc -eq 124 ] && result="TIMEOUT"; \
	    echo "formal $$name: $${result:-ERROR} ($$seconds s), see $(FORMAL_DIR)/$$name.log"; \
	    grep -E 'failed assertion|ERROR' $(FORMAL_DIR)/$$name.log | head -n 3; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
