# ============================================================================
# formal.mk : to-leaf change-bit proof, bounded, all tasks
# ============================================================================

SBY ?= sby
PICK_TIMEOUT ?= 3600
PICK_PROOF_DIR = $(BUILD)/formal_pick

FORMAL_TARGETS += formal-pick
.PHONY: formal-pick

# Passes only when every task reports PASS; a failed, undecided or timed-out
# task fails the target.
formal-pick:
	@mkdir -p $(BUILD)/results $(PICK_PROOF_DIR)
	@rm -rf $(PICK_PROOF_DIR)/pick_*
	@timeout $(PICK_TIMEOUT) $(SBY) -f --prefix $(PICK_PROOF_DIR)/pick \
	  dv/formal/pick/pick.sby >$(BUILD)/results/formal_pick.log 2>&1; \
	  bad=""; \
	  for t in $$($(SBY) --dumptasks dv/formal/pick/pick.sby); do \
	    [ -f $(PICK_PROOF_DIR)/pick_$$t/PASS ] || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not passed:$$bad"; fi \
	  >$(BUILD)/results/formal_pick.result; \
	  printf '%-40s %s\n' formal_pick "$$(cat $(BUILD)/results/formal_pick.result)"; \
	  [ -z "$$bad" ]
