# ============================================================================
# formal.mk : weighted remap select and modulo proofs
# ============================================================================

SBY ?= sby
# With two jobs the eighteen tasks took 30 minutes in one run on a machine
# with a load of about 12 on 8 cores. Tasks m13 to m15 were the slowest, at
# up to ten minutes each, so the tasks run four at a time.
CHG_FORMAL_JOBS    ?= 4
CHG_FORMAL_TIMEOUT ?= 2400
CHG_PROOF_DIR = $(BUILD)/formal_chg

FORMAL_TARGETS += formal-chg_select
.PHONY: formal-chg_select

# Passes only when every task reports PASS from a k-induction proof; a
# failed, undecided or timed-out task fails the target, and so does an empty
# task list.
formal-chg_select:
	@mkdir -p $(BUILD)/results $(CHG_PROOF_DIR)
	@rm -rf $(CHG_PROOF_DIR)/select_*
	@timeout $(CHG_FORMAL_TIMEOUT) $(SBY) -f -j $(CHG_FORMAL_JOBS) --prefix $(CHG_PROOF_DIR)/select \
	  dv/formal/chg/asl_chg_select.sby >$(BUILD)/results/formal_chg_select.log 2>&1; \
	  tasks=$$($(SBY) --dumptasks dv/formal/chg/asl_chg_select.sby); \
	  bad=""; [ -n "$$tasks" ] || bad=" no tasks listed"; \
	  for t in $$tasks; do \
	    [ -f $(CHG_PROOF_DIR)/select_$$t/PASS ] && \
	      grep -q "successful proof by k-induction" $(CHG_PROOF_DIR)/select_$$t/logfile.txt || \
	      bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not passed:$$bad"; fi \
	  >$(BUILD)/results/formal_chg_select.result; \
	  printf '%-40s %s\n' formal_chg_select "$$(cat $(BUILD)/results/formal_chg_select.result)"; \
	  [ -z "$$bad" ]
