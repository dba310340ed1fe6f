# ============================================================================
# formal.mk : remap walk proof with its negative controls
# ============================================================================

SBY ?= sby
# The three tasks take a few seconds together, so a run that reaches the
# time-out is stuck and fails.
WALK_FORMAL_TIMEOUT ?= 300
WALK_PROOF_DIR = $(BUILD)/formal_walk
WALK_SBY   := dv/formal/walk/walk.sby
WALK_TASKS := walk neg_lowest neg_superset

FORMAL_TARGETS += formal-walk
.PHONY: formal-walk

# Passes only when the walk task reports PASS from a k-induction proof and
# each negative control reports FAIL on its own assertion (neg_lowest on
# a_first, neg_superset on a_subset). A task list that differs, an
# undecided task or a time-out fails the target.
formal-walk:
	@mkdir -p $(BUILD)/results $(WALK_PROOF_DIR)
	@rm -rf $(WALK_PROOF_DIR)/walk_*
	@[ "$$($(SBY) --dumptasks $(WALK_SBY) | xargs)" = "$(WALK_TASKS)" ] || \
	  { echo "formal-walk: task list of $(WALK_SBY) differs"; exit 1; }
	@timeout $(WALK_FORMAL_TIMEOUT) $(SBY) -f -j $(JOBS) --prefix $(WALK_PROOF_DIR)/walk $(WALK_SBY) \
	  >$(BUILD)/results/formal_walk.log 2>&1; \
	  d=$(WALK_PROOF_DIR)/walk; bad=""; \
	  { [ -f $${d}_walk/PASS ] && grep -q "successful proof by k-induction" $${d}_walk/logfile.txt; } || \
	    bad="$$bad walk"; \
	  for c in neg_lowest:a_first neg_superset:a_subset; do \
	    t=$${c%%:*}; a=$${c#*:}; \
	    { [ -f $${d}_$$t/FAIL ] && \
	      grep -q "failed assertion asl_walk_formal\.$$a at" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_walk.result; \
	  printf '%-40s %s\n' formal_walk "$$(cat $(BUILD)/results/formal_walk.result)"; \
	  [ -z "$$bad" ]
