# ============================================================================
# formal.mk : skew result pending-bit proof, bounded at 16 cycles (depth in
# dv/formal/pend/pend.sby), all tasks
# ============================================================================

SBY ?= sby
PEND_TIMEOUT ?= 3600
PEND_PROOF_DIR = $(BUILD)/formal_pend

FORMAL_TARGETS += formal-pend
.PHONY: formal-pend

# Passes only when every task reports PASS; a failed, undecided or timed-out
# task fails the target.
formal-pend:
	@mkdir -p $(BUILD)/results $(PEND_PROOF_DIR)
	@rm -rf $(PEND_PROOF_DIR)/pend_*
	@timeout $(PEND_TIMEOUT) $(SBY) -f --prefix $(PEND_PROOF_DIR)/pend \
	  dv/formal/pend/pend.sby >$(BUILD)/results/formal_pend.log 2>&1; \
	  bad=""; \
	  for t in $$($(SBY) --dumptasks dv/formal/pend/pend.sby); do \
	    [ -f $(PEND_PROOF_DIR)/pend_$$t/PASS ] || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not passed:$$bad"; fi \
	  >$(BUILD)/results/formal_pend.result; \
	  printf '%-40s %s\n' formal_pend "$$(cat $(BUILD)/results/formal_pend.result)"; \
	  [ -z "$$bad" ]
