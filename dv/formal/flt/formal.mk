# ============================================================================
# formal.mk : flowlet store forwarding proof, all tasks
# ============================================================================

SBY ?= sby
FLT_JOBS ?= $(JOBS)
# The proof is unbounded: every task is a k-induction proof at depth 1.
# With the slot pin counts in group w, the 25 tasks took 9 min 40 s of
# wall-clock time at two jobs on a shared machine. The wall-clock guard
# stays at an hour for a loaded machine.
FLT_TIMEOUT ?= 3600
FLT_PROOF_DIR = $(BUILD)/formal_flt2

FORMAL_TARGETS += formal-flt
.PHONY: formal-flt

# Passes only when every task reports PASS; a failed, undecided or timed-out
# task fails the target, and so does a task list that comes back empty.
formal-flt:
	@mkdir -p $(BUILD)/results $(FLT_PROOF_DIR)
	@rm -rf $(FLT_PROOF_DIR)/flt_*
	@timeout $(FLT_TIMEOUT) $(SBY) -f -j $(FLT_JOBS) --prefix $(FLT_PROOF_DIR)/flt \
	  dv/formal/flt/flt.sby >$(BUILD)/results/formal_flt.log 2>&1; \
	  tasks=$$($(SBY) --dumptasks dv/formal/flt/flt.sby); \
	  bad=""; [ -n "$$tasks" ] || bad=" no tasks listed"; \
	  for t in $$tasks; do \
	    [ -f $(FLT_PROOF_DIR)/flt_$$t/PASS ] || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not passed:$$bad"; fi \
	  >$(BUILD)/results/formal_flt.result; \
	  printf '%-40s %s\n' formal_flt "$$(cat $(BUILD)/results/formal_flt.result)"; \
	  [ -z "$$bad" ]
