# ============================================================================
# formal.mk : equivalence proofs of surviving mutant table rows
# ============================================================================

SBY ?= sby
MUTANT_EQUIV_TIMEOUT ?= 600
MUTANT_EQUIV_DIR = $(BUILD)/formal_mutant_equiv

# ---------------------------------------------------------------- proofs
# Table row, unit copied and mutated, run file and negative control tasks
MUTANT_EQUIV_ROW_m49  := M49
MUTANT_EQUIV_UNIT_m49 := asl_chg_mod
MUTANT_EQUIV_SBY_m49  := dv/formal/mutant_equiv/m49_chg_mod.sby
MUTANT_EQUIV_NEG_m49  := neg_total neg_guard

MUTANT_EQUIV_ROW_m56  := M56
MUTANT_EQUIV_UNIT_m56 := asl_sel_tile
MUTANT_EQUIV_SBY_m56  := dv/formal/mutant_equiv/m56_sel_tile.sby
MUTANT_EQUIV_NEG_m56  := neg_guard

MUTANT_EQUIV_ROW_m59  := M59
MUTANT_EQUIV_UNIT_m59 := asl_csr
MUTANT_EQUIV_SBY_m59  := dv/formal/mutant_equiv/m59_csr.sby
MUTANT_EQUIV_NEG_m59  := neg_guard

# Each proof finished within 40 s with two jobs, so all of them are part of
# make formal.
MUTANT_EQUIV_PROOFS := m49 m56 m59
FORMAL_TARGETS += $(addprefix formal-mutant_,$(MUTANT_EQUIV_PROOFS))
.PHONY: $(addprefix formal-mutant_,$(MUTANT_EQUIV_PROOFS))

# ---------------------------------------------------------------- run
# The mutated copy is written with mutate.py apply from the table row itself
# and renamed with a _mut suffix, so no copy is kept in the tree. The target
# passes only when the prove task reports PASS and every negative control
# reports FAIL from an assertion. A row that does not apply to exactly one
# line, a task list that differs from the one above, an undecided task or a
# time-out fails the target.
$(addprefix formal-mutant_,$(MUTANT_EQUIV_PROOFS)): formal-mutant_%:
	@mkdir -p $(BUILD)/results $(MUTANT_EQUIV_DIR)/src_$*/rtl/units
	@rm -rf $(MUTANT_EQUIV_DIR)/$*_*
	@set -e; src=$(MUTANT_EQUIV_DIR)/src_$*; unit=$(MUTANT_EQUIV_UNIT_$*); \
	  [ -n "$$unit" ] || { echo "formal-mutant_$*: no such proof"; exit 1; }; \
	  cp rtl/units/$$unit.v $$src/rtl/units/$$unit.v; \
	  python3 dv/mutants/mutate.py apply $(MUTANT_EQUIV_ROW_$*) $$src; \
	  sed -E "s/^module $$unit \(/module $${unit}_mut (/" $$src/rtl/units/$$unit.v >$$src/$${unit}_mut.v; \
	  [ $$(diff rtl/units/$$unit.v $$src/$${unit}_mut.v | grep -c '^>') -eq 2 ] || \
	    { echo "formal-mutant_$*: $(MUTANT_EQUIV_ROW_$*) and the rename do not change two lines"; exit 1; }; \
	  [ "$$($(SBY) --dumptasks $(MUTANT_EQUIV_SBY_$*) | xargs)" = "prove $(MUTANT_EQUIV_NEG_$*)" ] || \
	    { echo "formal-mutant_$*: task list of $(MUTANT_EQUIV_SBY_$*) differs"; exit 1; }
	@MUTANT_EQUIV_SRC=$(abspath $(MUTANT_EQUIV_DIR)/src_$*) timeout $(MUTANT_EQUIV_TIMEOUT) \
	  $(SBY) -f -j $(JOBS) --prefix $(MUTANT_EQUIV_DIR)/$* $(MUTANT_EQUIV_SBY_$*) \
	  >$(BUILD)/results/formal_mutant_$*.log 2>&1; \
	  d=$(MUTANT_EQUIV_DIR)/$*; bad=""; \
	  [ -f $${d}_prove/PASS ] || bad=" prove"; \
	  for t in $(MUTANT_EQUIV_NEG_$*); do \
	    { [ -f $${d}_$$t/FAIL ] && grep -q "Assert failed" $${d}_$$t/logfile.txt; } || bad="$$bad $$t"; \
	  done; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_mutant_$*.result; \
	  printf '%-40s %s\n' formal_mutant_$* "$$(cat $(BUILD)/results/formal_mutant_$*.result)"; \
	  [ -z "$$bad" ]
