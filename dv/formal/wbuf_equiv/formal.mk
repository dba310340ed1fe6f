# ============================================================================
# formal.mk : write buffer equivalence with its reference revision
# ============================================================================

SBY ?= sby
WBUF_EQUIV_JOBS ?= $(JOBS)
WBUF_EQUIV_TIMEOUT ?= 1200
WBUF_EQUIV_DIR = $(BUILD)/formal_wbuf_equiv
WBUF_EQUIV_SBY := dv/formal/wbuf_equiv/wbuf_equiv.sby

# The reference is asl_flt_wbuf at this commit, read from git and renamed
# with a _ref suffix, so no second copy is kept in the tree.
WBUF_EQUIV_REF := a593679

# One deliberate change for the negative control, as a sed expression. The
# low idle pick keeps the pushed entry when there is a push and skips it
# when there is none.
WBUF_EQUIV_NEG := s/wb_pick_idle_lo = push_v ?/wb_pick_idle_lo = ~push_v ?/

# All three tasks finished in 67 s with two jobs, so the run is part of
# make formal.
FORMAL_TARGETS += formal-wbuf_equiv
.PHONY: formal-wbuf_equiv

# Passes only when prove and prove_any report PASS and the negative control
# reports FAIL from an assertion. A missing reference, a change that does
# not apply to exactly one line, a task list that differs, an undecided task
# or a time-out fails the target.
formal-wbuf_equiv:
	@mkdir -p $(BUILD)/results $(WBUF_EQUIV_DIR)/src
	@rm -rf $(WBUF_EQUIV_DIR)/wbuf_equiv_*
	@set -e; src=$(WBUF_EQUIV_DIR)/src; \
	  git show $(WBUF_EQUIV_REF):rtl/units/asl_flt_wbuf.v \
	    | sed -E 's/\<asl_flt_wbuf\>/&_ref/g' >$$src/asl_flt_wbuf_ref.v; \
	  grep -q '^module asl_flt_wbuf_ref ' $$src/asl_flt_wbuf_ref.v || \
	    { echo "formal-wbuf_equiv: no reference module"; exit 1; }; \
	  sed '$(WBUF_EQUIV_NEG)' rtl/units/asl_flt_wbuf.v >$$src/asl_flt_wbuf_neg.v; \
	  [ $$(diff rtl/units/asl_flt_wbuf.v $$src/asl_flt_wbuf_neg.v | grep -c '^>') -eq 1 ] || \
	    { echo "formal-wbuf_equiv: change does not apply to one line"; exit 1; }; \
	  [ "$$($(SBY) --dumptasks $(WBUF_EQUIV_SBY) | xargs)" = "prove prove_any neg" ] || \
	    { echo "formal-wbuf_equiv: task list of $(WBUF_EQUIV_SBY) differs"; exit 1; }
	@WBUF_EQUIV_SRC=$(abspath $(WBUF_EQUIV_DIR)/src) timeout $(WBUF_EQUIV_TIMEOUT) \
	  $(SBY) -f -j $(WBUF_EQUIV_JOBS) --prefix $(WBUF_EQUIV_DIR)/wbuf_equiv $(WBUF_EQUIV_SBY) \
	  >$(BUILD)/results/formal_wbuf_equiv.log 2>&1; \
	  d=$(WBUF_EQUIV_DIR)/wbuf_equiv; bad=""; \
	  for t in prove prove_any; do [ -f $${d}_$$t/PASS ] || bad="$$bad $$t"; done; \
	  { [ -f $${d}_neg/FAIL ] && grep -q "Assert failed" $${d}_neg/logfile.txt; } || bad="$$bad neg"; \
	  if [ -z "$$bad" ]; then echo PASS; else echo "FAIL not as expected:$$bad"; fi \
	  >$(BUILD)/results/formal_wbuf_equiv.result; \
	  printf '%-40s %s\n' formal_wbuf_equiv "$$(cat $(BUILD)/results/formal_wbuf_equiv.result)"; \
	  [ -z "$$bad" ]
