# ============================================================================
# formal.mk : timebase unit equivalence with its reference revision
# ============================================================================

SBY ?= sby
AGE_EQUIV_JOBS ?= $(JOBS)
AGE_EQUIV_TIMEOUT ?= 1200
AGE_EQUIV_DIR = $(BUILD)/formal_age_equiv
AGE_EQUIV_SBY := dv/formal/age_equiv/age_equiv.sby

# The reference is asl_age at this commit, read from git and renamed with a
# _ref suffix, so no second copy is kept in the tree.
AGE_EQUIV_REF := b2a2a9c

# One deliberate change for the negative control, as a sed expression. The
# window tick count restarts at 0, so every window is one tick longer.
AGE_EQUIV_NEG := s/AGE_WIN_FIRST = 1;/AGE_WIN_FIRST = 0;/

# All three tasks finished in 7 s with three jobs, so the run is part of
# make formal.
FORMAL_TARGETS += formal-age_equiv
.PHONY: formal-age_equiv

# Passes only when prove and prove_any report PASS and the negative control
# reports FAIL from an assertion. A missing reference, a change that does
# not apply to exactly one line, a task list that differs, an undecided task
# or a time-out fails the target.
formal-age_equiv:
	@mkdir -p $(BUILD)/results $(AGE_EQUIV_DIR)/src
	@rm -rf $(AGE_EQUIV_DIR)/age_equiv_*
	@set -e; src=$(AGE_EQUIV_DIR)/src; \
	  git show $(AGE_EQUIV_REF):rtl/units/asl_age.v \
	    | sed -E 's/\<asl_age\>/&_ref/g' >$$src/asl_age_ref.v; \
	  grep -q '^module asl_age_ref ' $$src/asl_age_ref.v || \
	    { echo "formal-age_equiv: no reference module"; exit 1; }; \
	  sed '$(AGE_EQUIV_NEG)' rtl/units/asl_age.v >$$src/asl_age_neg.v; \
	  [ $$(diff rtl/units/asl_age.v $$src/asl_age_neg.v | grep -c '^>') -eq 1 ] || \
	    { echo "formal-age_equiv: change does not apply to one line"; exit 1; }; \
	  [ "$$($(SBY) --dumptasks $(AGE_EQUIV_SBY) | xargs)" = "prove prove_any neg" ] || \
	    { echo "formal-age_equiv: task list of $(AGE_EQUIV_SBY) differs"; exit 1; }
	@AGE_EQUIV_SRC=$(abspath $(AGE_EQUIV_DIR)/src) timeout $(AGE_EQUIV_TIMEOUT) \
	  $(SBY) -f -j $(AGE_EQUIV_JOBS) --prefix $(AGE_EQUIV_DIR)/age_equiv $(AGE_EQUIV_SBY) \
	  >$(BUILD)/results/formal_age_equiv.log 2>&1; \
	  d=$(AGE_EQUIV_DIR)/age_equiv; bad=""; \
	  for t in prove prove_any; do [ -f $${d}_$$t/PASS ] || bad="$$bad $$t"; done; \
	  { [ -f $${d}_neg/FAIL ] && grep -q "Assert failed" $${d}_neg/logfile.txt; } || bad="$$bad neg"; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_age_equiv.result; \
	  printf '%-40s %s\n' formal_age_equiv "$$(cat $(BUILD)/results/formal_age_equiv.result)"; \
	  [ -z "$$bad" ]
