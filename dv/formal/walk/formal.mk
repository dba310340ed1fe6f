# ============================================================================
# formal.mk : remap walk proof with its negative controls
# ============================================================================

SBY ?= sby
WALK_FORMAL_TIMEOUT ?= 3600
WALK_PROOF_DIR = $(BUILD)/formal_walk
WALK_SBY   := dv/formal/walk/walk.sby
WALK_TASKS := prove neg_live neg_divide

FORMAL_TARGETS += formal-walk
.PHONY: formal-walk

# Passes only when the prove task reports PASS from a k-induction proof and
# both negative controls report FAIL from an assertion. A task list that
# differs, an undecided task or a time-out fails the target.
formal-walk:
	@mkdir -p $(BUILD)/results $(WALK_PROOF_DIR)
	@rm -rf $(WALK_PROOF_DIR)/walk_*
	@[ "$$($(SBY) --dumptasks $(WALK_SBY) | xargs)" = "$(WALK_TASKS)" ] || \
	  { echo "formal-walk: task list of $(WALK_SBY) differs"; exit 1; }
	@timeout $(WALK_FORMAL_TIMEOUT) $(SBY) -f -j $(JOBS) --prefix $(WALK_PROOF_DIR)/walk $(WALK_SBY) \
	  >$(BUILD)/results/formal_walk.log 2>&1; \
	  d=$(WALK_PROOF_DIR)/walk; bad=""; \
	  { [ -f $${d}_prove/PASS ] && grep -q "successful proof by k-induction" $${d}_prove/logfile.txt; } || \
	    bad="$$bad prove"; \
	  for t in neg_live neg_divide; do \
	    { [ -f $${d}_$$t/FAIL ] && grep -q "Assert failed" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_walk.result; \
	  printf '%-40s %s\n' formal_walk "$$(cat $(BUILD)/results/formal_walk.result)"; \
	  [ -z "$$bad" ]
